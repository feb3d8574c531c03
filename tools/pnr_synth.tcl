# Synthesis for the layout and its equivalence proof

# Arguments
if {[llength $argv] < 5} {
  puts stderr "usage: gatesyn tools/pnr_synth.tcl TOP SOURCES SDC OUT_DIR THREADS \[NAME=VALUE ..\]"
  exit 2
}
lassign $argv top sources sdc out_dir threads
set parameters [lrange $argv 5 end]
file mkdir $out_dir

# ASAP7 slow corner, RVT cells; macros last, as the first library sets the time unit
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set macro_libs [lsort [concat \
  [glob $lib_dir/fakeram7_*.lib] \
  [glob $lib_dir/fakeregfile_*.lib]]]
set macro_lefs [lsort [concat \
  [glob $platform/lef/fakeram7_*.lef] \
  [glob $platform/lef/fakeregfile_*.lef]]]

puts "pnr synth: reading the libraries"
read_liberty {*}$cell_libs {*}$macro_libs
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs

# Cells the platform bars: fractional drives, scan flip-flops and clock gates
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# Keep register polarity so that the equivalence check pairs registers
set_design_rules -same_polarity
set_thread_count $threads

puts "pnr synth: reading $top with $parameters"
set read_options [list -top $top -ignore_assertions]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources
read_sdc $sdc

# Build the netlist and keep the inner stages for the proof
puts "pnr synth: building the netlist"
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Reference of the RTL for the equivalence checker, with the same parameters
write_reference -findings $out_dir/ref.findings $out_dir/ref.v

# Reports
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_results
puts "pnr synth: done"
