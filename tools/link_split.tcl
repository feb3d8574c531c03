# Paths over the links between units, in the whole block with the unit borders kept

# Arguments
if {[llength $argv] < 3} {
  puts stderr "usage: gatesyn tools/link_split.tcl FILE_LIST SDC THREADS \[NAME=VALUE ..\]"
  exit 2
}
lassign $argv file_list sdc threads
set parameters [lrange $argv 3 end]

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

puts "link split: reading the libraries"
read_liberty {*}$cell_libs {*}$macro_libs
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_design_rules -same_polarity
set_thread_count $threads

# Keep the borders of the units where they stand, so that cells carry their unit's name
set_keep_hierarchy -in_place lnd_port lnd_xbar lnd_slice lnd_part_ctrl lnd_maint lnd_stash

puts "link split: reading lnd_llc from $file_list with $parameters"
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $handle
set read_options [list -top lnd_llc -ignore_assertions]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources
read_sdc $sdc

puts "link split: building the netlist"
synthesize
report_results

# Worst endpoints through the nets of each link, named at the port of one unit on it
set links {
  u_xbar port_xbar_req_valid port_xbar_req_slice port_xbar_req_flit
  u_xbar xbar_port_req_ready xbar_port_rsp_valid xbar_port_rsp_beat xbar_port_wack_valid
  u_xbar xbar_port_wack xbar_slice_req_valid xbar_slice_req xbar_slice_rsp_credit
  u_xbar slice_xbar_req_issue slice_xbar_req_commit slice_xbar_req_rewind slice_xbar_rsp_valid
  u_xbar slice_xbar_rsp_beat slice_xbar_wack_valid slice_xbar_wack
  u_part_ctrl slice_ctrl_wb_err_valid slice_ctrl_wb_err slice_ctrl_hit_valid slice_ctrl_hit_part
  u_part_ctrl slice_ctrl_occ slice_ctrl_ecc_err_valid slice_ctrl_ecc_err slice_ctrl_ecc_corr_valid
  u_part_ctrl ctrl_port_masks ctrl_clear_done
  u_maint maint_slice_start maint_slice_cmd slice_maint_done
  u_stash stash_slice_pf_valid stash_slice_pf slice_stash_pf_ready slice_stash_pf_done_valid
  u_stash slice_stash_pf_done_err
}
set instance ""
foreach word $links {
  if {[string match u_* $word]} {
    set instance $word
    continue
  }
  set nets [get_nets $instance/$word*]
  puts "link $word: [llength $nets] nets"
  report_checks -through $nets -path_count 400
}
puts "link split: done"
