#!/bin/sh
# Synthesis, layout, figures and equivalence proof of one unit
#
# Usage: tools/pnr_unit.sh UNIT OUT_DIR THREADS [NAME=VALUE ..], from the repository root.
# Runs every step even after a failure, and exits 1 if any step failed.

unit=$1
out=$2
threads=$3
shift 3
root=$(pwd)
out=$root/$out
status=0

# Sources of the block and the wrapper of partition control with its engines
sources="$(sed "/^\s*$/d; s#^#$root/#" rtl/lnd_llc.f | tr '\n' ' ') $root/syn/pnr/lnd_ctrl_unit.sv"

# Synthesize with the inner stages and write the RTL reference
echo "pnr $unit: synthesis with $*"
rm -rf "$out"
mkdir -p "$out/synth"
(cd "$out" && DESIGN_NAME=$unit gatesyn "$root/tools/pnr_synth.tcl" "$unit" "$sources" \
  "$root/syn/pnr/constraint.sdc" synth "$threads" "$@") > "$out/synth.log" 2>&1 || {
  echo "pnr $unit: synthesis failed, see $out/synth.log"
  exit 1
}
grep -E '^(cells|registers|area|worst slack) ' "$out/synth.log" | sed "s/^/pnr $unit: synthesis /"

# Place and route under the stock flow with the router
echo "pnr $unit: layout with $threads cores, log in $out/flow.log"
start=$(date +%s)
make --no-print-directory -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/pnr/config.mk" \
  DESIGN_NAME="$unit" \
  SYNTH_NETLIST_FILES="$out/synth/$unit.v" \
  WORK_HOME="$out/flow" \
  OPENROAD_EXE="$(command -v laypnr)" \
  NUM_CORES="$threads" > "$out/flow.log" 2>&1 || {
  echo "pnr $unit: layout failed, see $out/flow.log"
  status=1
}
echo "pnr $unit: layout wall time $((($(date +%s) - start) / 60)) min"

# Figures of the layout
python3 "$root/syn/pnr/report.py" "$out/flow" "$unit" || status=1

# Prove the routed netlist equal to the RTL, with macros compared at their pins
routed=$out/flow/results/asap7/$unit/base/6_final.v
if [ -f "$routed" ]; then
  mkdir -p "$out/eq/in"
  cp "$out/synth/ref.v" "$out/synth/ref.v.boxes" "$out/eq/in/"
  cp "$routed" "$out/eq/in/net.v"
  cp -r "$out/synth/stages" "$out/eq/in/stages"
  libs=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib* \
    "$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeram7_*.lib \
    "$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeregfile_*.lib | sed "s/.*/'&'/" | paste -sd, -)
  cat > "$out/eq/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
ignored_cells: ['TAPCELL_*', 'FILLER*', 'DECAP*']
budget_wall_s: ${PNR_EQ_WALL:-3600}
threads: $threads
report_json: 'report.json'
log_file: 'eq.log'
JOB
  echo "pnr $unit: equivalence of the routed netlist and the RTL"
  start=$(date +%s)
  (cd "$out/eq" && eqcheck --config job.yaml) > "$out/eq/eq.out" 2>&1
  code=$?
  tail -3 "$out/eq/eq.out" | sed "s/^/pnr $unit: /"
  if [ $code -eq 0 ]; then
    echo "pnr $unit: equivalence proved in $(($(date +%s) - start)) s"
  else
    echo "pnr $unit: equivalence not proved (exit $code) after $(($(date +%s) - start)) s"
    status=1
  fi
else
  echo "pnr $unit: no routed netlist, equivalence not run"
  status=1
fi

exit $status
