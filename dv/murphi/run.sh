#!/bin/sh
# Protocol model runs

set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
out=${MODEL_BUILD_DIR:-$root/build/murphi}
threads=${MODEL_THREADS:-0}
only=${MODEL_ONLY:-*}
cc=${CC:-cc}
failed=0
passed=0

if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL: rumur not found (Debian package rumur)"
  exit 1
fi
mkdir -p "$out" || exit 1

# Build and run one model. A switch set to false must produce the expected error.
# Further arguments NAME=VALUE set constants of the model for this run.
run() {
  name=$1
  model=$2
  switch=$3
  expect=$4
  shift 4
  case $name in
    $only) ;;
    *) return ;;
  esac

  if [ "$switch" = "-" ]; then
    cp "$here/$model.m" "$out/$name.m"
  else
    if ! grep -q "^  $switch : true;" "$here/$model.m"; then
      echo "FAIL $name: switch $switch not in $model.m"
      failed=$((failed + 1))
      return
    fi
    sed "s/^  $switch : true;/  $switch : false;/" "$here/$model.m" > "$out/$name.m"
  fi

  # set constants for this run
  for setting in "$@"; do
    const=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $const : [^;]*;" "$out/$name.m"; then
      echo "FAIL $name: constant $const not in $model.m"
      failed=$((failed + 1))
      return
    fi
    sed -i "s/^  $const : [^;]*;/  $const : $value;/" "$out/$name.m"
  done

  printf '%-34s ' "$name"
  if ! rumur --quiet --deadlock-detection stuck --threads "$threads" \
       --output "$out/$name.c" "$out/$name.m" > "$out/$name.gen.log" 2>&1; then
    echo "FAIL (rumur, see $out/$name.gen.log)"
    failed=$((failed + 1))
    return
  fi
  if ! $cc -std=gnu11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread \
       > "$out/$name.cc.log" 2>&1; then
    echo "FAIL (compile, see $out/$name.cc.log)"
    failed=$((failed + 1))
    return
  fi

  start=$(date +%s)
  "$out/$name" > "$out/$name.log" 2>&1
  status=$?
  secs=$(( $(date +%s) - start ))
  states=$(grep -a -o '[0-9]* states, [0-9]* rules fired' "$out/$name.log" | tail -n 1 | cut -d' ' -f1)
  states=${states:-?}

  if [ "$expect" = "-" ]; then
    # the verifier also fails on a cover point that is never reached
    if [ $status -eq 0 ] && grep -a -q 'No error found' "$out/$name.log"; then
      echo "PASS  $states states, ${secs} s"
      passed=$((passed + 1))
    else
      echo "FAIL  $states states, ${secs} s"
      grep -a -A2 'error trace for' "$out/$name.log" | sed -n 3p
      grep -a 'cover ".*" not hit' "$out/$name.log"
      failed=$((failed + 1))
    fi
  else
    if [ $status -ne 0 ] && grep -a -q "$expect" "$out/$name.log"; then
      echo "PASS  counterexample found, $states states, ${secs} s"
      passed=$((passed + 1))
      grep -a -E '^(Rule|Startstate) ' "$out/$name.log" | sed -e 's/^Rule //' -e 's/^/    /' -e 's/ fired\.$//'
      grep -a -A2 'error trace for' "$out/$name.log" | sed -n 3p \
        | sed -e 's/^[[:space:]]*/    -> /' -e 's/[^ ]*[.]m:[0-9.-]*: //'
      grep -a 'liveness property ".*" violated' "$out/$name.log" | head -n 1 \
        | sed -e 's/^[[:space:]]*/    -> /'
    else
      echo "FAIL  expected counterexample \"$expect\" not found"
      failed=$((failed + 1))
    fi
  fi
}

# Violation classes; with several threads the first trace found can differ
ownership='one MSHR per line\|one line per way\|reserved way has exactly one MSHR\|fetching MSHR holds an empty way'
data='latest ordered write\|holds the latest write\|clean line matches memory\|uncached line is in the line buffer or in memory'
walk='of the scope left at done\|of the scope still cached after\|of the scope not in DRAM at done\|not the latest in DRAM at done'
order='older than the latest write of its line\|out of order'
scope='outside its scope'
lane='install into a way still to be read out'

# Full models; the walk model runs once for each partition command and once
# for range commands and the reclaim
run msg lnd_msg - -
run pipe lnd_pipe - -
run walk_clean lnd_walk - - FIRST_CMD=0 LAST_CMD=0
run walk_inval lnd_walk - - FIRST_CMD=1 LAST_CMD=1
run walk_range lnd_walk - - FIRST_CMD=2 LAST_CMD=4

# Each rule switched off
run msg_no_victim_guard lnd_msg FIX_VICTIM_GUARD "livelock"
run msg_no_replay_block lnd_msg FIX_REPLAY_BLOCK "same-ID reads observe a write in reverse"
run msg_no_rearm lnd_msg FIX_REARM "deadlock"
run msg_no_aw_order lnd_msg FIX_AW_ORDER "$data"
run msg_no_b_order lnd_msg FIX_B_ORDER "$data"
run pipe_no_set_gap lnd_pipe FIX_SET_GAP "$ownership"
run pipe_no_forward lnd_pipe FIX_FORWARD "$ownership"
run pipe_no_install_reject lnd_pipe FIX_INSTALL_REJECT "$data"
run pipe_no_retire_forward lnd_pipe FIX_RETIRE_FORWARD "used after it retired"
run pipe_no_victim_guard lnd_pipe FIX_VICTIM_GUARD "livelock"
run pipe_no_replay_block lnd_pipe FIX_REPLAY_BLOCK "same-ID reads observe a write in reverse"
run pipe_no_late_reserve lnd_pipe FIX_LATE_RESERVE "hit held back"
run pipe_no_wake_window lnd_pipe FIX_WAKE_WINDOW "deadlock"
run walk_no_writeback lnd_walk FIX_WALK_WRITEBACK "$data" FIRST_CMD=0 LAST_CMD=1
run walk_no_left lnd_walk FIX_WALK_LEFT "$walk" FIRST_CMD=0 LAST_CMD=1
run walk_no_recheck_dirty lnd_walk FIX_RECHECK_DIRTY "$order\\|$data" FIRST_CMD=0 LAST_CMD=1
run walk_no_recheck_match lnd_walk FIX_RECHECK_MATCH "$scope" FIRST_CMD=2 LAST_CMD=3
run walk_no_reserved lnd_walk FIX_WALK_RESERVED "$walk" FIRST_CMD=0 LAST_CMD=1
run walk_no_keep_resv lnd_walk FIX_WALK_KEEP_RESV "$ownership" FIRST_CMD=0 LAST_CMD=1
run walk_no_drain_all lnd_walk FIX_DRAIN_ALL "$walk" FIRST_CMD=0 LAST_CMD=1
run walk_no_drain_retire lnd_walk FIX_DRAIN_RETIRE "deadlock\\|walk completes" FIRST_CMD=0 LAST_CMD=1
run walk_no_out_drain lnd_walk FIX_OUT_DRAIN "$walk" FIRST_CMD=0 LAST_CMD=1
run walk_no_lane_victim lnd_walk FIX_LANE_VICTIM "$order\\|$data\\|$lane" FIRST_CMD=0 LAST_CMD=1
run walk_no_lane_match lnd_walk FIX_LANE_MATCH "$order\\|$data\\|$lane" FIRST_CMD=0 LAST_CMD=1
run walk_no_lane_load lnd_walk FIX_LANE_LOAD "$order\\|$data\\|$lane" FIRST_CMD=0 LAST_CMD=1
run walk_no_lane_live lnd_walk FIX_LANE_LIVE "$order\\|$data" FIRST_CMD=0 LAST_CMD=1
run walk_no_replay_window lnd_walk FIX_REPLAY_WINDOW "deadlock\\|walk completes" FIRST_CMD=1 LAST_CMD=1

# DRAM controller models
dmc_data='last write accepted before it\|reach DRAM out of order\|DRAM holds the last accepted write'
dmc_order='same-ID reads return out of order\|B out of write order'
dmc_progress='every request completes\|deadlock'
device='command \|REF all banks with\|MRW with\|SRE with\|SRX outside\|ZQCAL LATCH without\|clock changed\|operating set point\|without VRCG'
seq_progress='every operation ends\|deadlock\|not acknowledged within the limit'

run dmc_pipe lnd_dmc_pipe - -
run dmc_pipe_one_line lnd_dmc_pipe - - RETURN_LINES=1
run dmc_seq lnd_dmc_seq - -

run dmc_pipe_no_read_hazard lnd_dmc_pipe FIX_READ_HAZARD "$dmc_data"
run dmc_pipe_no_write_hazard lnd_dmc_pipe FIX_WRITE_HAZARD "$dmc_data"
run dmc_pipe_no_write_order lnd_dmc_pipe FIX_WRITE_ORDER "$dmc_data"
run dmc_pipe_no_merge_ban lnd_dmc_pipe FIX_NO_MERGE "$dmc_data"
run dmc_pipe_no_pick_clear lnd_dmc_pipe FIX_PICK_CLEAR "$dmc_progress"
run dmc_pipe_no_early_b lnd_dmc_pipe FIX_EARLY_B "$dmc_order"
run dmc_pipe_no_force lnd_dmc_pipe FIX_FORCE_DIRECTION "$dmc_progress"
run dmc_pipe_no_force_ready lnd_dmc_pipe FIX_FORCE_READY "$dmc_progress"
run dmc_pipe_no_id_order lnd_dmc_pipe FIX_SAME_ID_ORDER "$dmc_order"
run dmc_pipe_no_id_hold lnd_dmc_pipe FIX_ID_CHANNEL_HOLD "$dmc_order"
run dmc_pipe_no_count_at_r lnd_dmc_pipe FIX_COUNT_AT_R "$dmc_order"
run dmc_pipe_no_return_line lnd_dmc_pipe FIX_RETURN_LINE "return line"
run dmc_pipe_no_dispatch_reserve lnd_dmc_pipe FIX_DISPATCH_RESERVE "$dmc_progress" RETURN_LINES=1
run dmc_pipe_no_purge lnd_dmc_pipe FIX_PURGE "accepted before the port reset"

run dmc_seq_no_fsp_before_clock lnd_dmc_seq FIX_FSP_BEFORE_CLOCK "$device"
run dmc_seq_no_vrcg lnd_dmc_seq FIX_VRCG "$device"
run dmc_seq_no_fsp_wr lnd_dmc_seq FIX_FSP_WR "$device"
run dmc_seq_no_paydown lnd_dmc_seq FIX_SWITCH_PAYDOWN "refresh debt"
run dmc_seq_no_fc_wait lnd_dmc_seq FIX_FC_WAIT "$device"
run dmc_seq_no_reselect lnd_dmc_seq FIX_ABANDON_RESELECT "$device"
run dmc_seq_no_init_timeout lnd_dmc_seq FIX_INIT_TIMEOUT "$seq_progress"
run dmc_seq_no_update_any_state lnd_dmc_seq FIX_UPDATE_ANY_STATE "$seq_progress"
run dmc_seq_no_init_update lnd_dmc_seq FIX_NO_INIT_DURING_UPDATE "while a PHY update is open"
run dmc_seq_no_pd_wake lnd_dmc_seq FIX_PD_REFRESH_WAKE "refresh debt"
run dmc_seq_no_refuse lnd_dmc_seq FIX_REFUSE_BUSY "$device"
run dmc_seq_no_mrr_state lnd_dmc_seq FIX_MRR_STATE "$device"
run dmc_seq_no_update_paydown lnd_dmc_seq FIX_UPDATE_PAYDOWN "refresh debt"
run dmc_seq_long_tail lnd_dmc_seq - "refresh debt" TAIL_TICKS=2

echo "$passed passed, $failed failed"
if [ $failed -ne 0 ]; then
  echo "FAIL"
  exit 1
fi
echo "PASS"
