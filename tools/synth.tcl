# Synthesis script

# Arguments
if {[llength $argv] < 5} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS \[NAME=VALUE ..\]"
  exit 2
}
lassign $argv top file_list sdc out_dir threads
set parameters [lrange $argv 5 end]
file mkdir $out_dir

# Read the file list, one source a line
proc read_file_list {path} {
  set sources {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-*" $line] || [string match "+*" $line]} {
      error "$path: option '$line' is not taken, list sources only"
    }
    lappend sources $line
  }
  close $handle
  return $sources
}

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

puts "synth: reading the libraries"
read_liberty {*}$cell_libs {*}$macro_libs
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs

# Cells the platform bars: fractional drives, scan flip-flops and clock gates
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# Registers keep their polarity, so that the equivalence check pairs them
set_design_rules -same_polarity
set_thread_count $threads

puts "synth: reading $top from $file_list with $parameters"
set read_options [list -top $top -ignore_assertions]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}[read_file_list $file_list]
read_sdc $sdc

puts "synth: building the netlist"
synthesize
write_netlist $out_dir/$top.v

# Reports
puts "synth: writing the reports to $out_dir"
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 10 > $out_dir/setup_paths.rpt
report_checks -path_count 200 -format end > $out_dir/setup_ends.rpt
report_worst_slack -max > $out_dir/worst_slack.rpt
report_tns -max > $out_dir/tns.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/limits.rpt

# Worst paths into the registers of each clock, for blocks with more than one clock
foreach clock_name {clk aclk core_clk} {
  if {[llength [get_clocks -quiet $clock_name]] == 0} {
    continue
  }
  set clock_regs [all_registers -clock $clock_name -data_pins]
  report_checks -path_count 1 -to $clock_regs > $out_dir/setup_paths_$clock_name.rpt
  report_checks -path_count 200 -format end -to $clock_regs > $out_dir/setup_ends_$clock_name.rpt
}

# Paths between two clocks, each way, and into the Gray pointers' first synchronizer flops
if {[llength [get_clocks -quiet aclk]] && [llength [get_clocks -quiet core_clk]]} {
  foreach {from to} {aclk core_clk core_clk aclk} {
    set report $out_dir/crossing_${from}_to_${to}.rpt
    report_checks -path_count 1 -from [get_clocks $from] -to [get_clocks $to] > $report
    report_checks -path_count 200 -format end -from [get_clocks $from] -to [get_clocks $to] \
      >> $report
  }
  set gray_flops [get_cells -hierarchical -quiet *_gray_sync*sync_meta_q*]
  puts "synth: [llength $gray_flops] Gray pointer synchronizer flops"
  report_checks -path_count 1000 -format end -to $gray_flops > $out_dir/crossing_gray.rpt
}

report_results
report_checks -path_count 1
puts "synth: done"
