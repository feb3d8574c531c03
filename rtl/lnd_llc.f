rtl/common/lnd_pkg.sv
rtl/port/lnd_port_pkg.sv
rtl/slice/lnd_slice_pkg.sv
rtl/common/lnd_fifo.sv
rtl/common/lnd_arb_rr.sv
rtl/common/lnd_ram_sp.sv
rtl/common/lnd_ram_1r1w.sv
rtl/common/lnd_rst_sync.sv
rtl/port/lnd_port_skid.sv
rtl/port/lnd_port_order.sv
rtl/port/lnd_port_rsplit.sv
rtl/port/lnd_port_wsplit.sv
rtl/port/lnd_port_wtrack.sv
rtl/port/lnd_port_rob.sv
rtl/port/lnd_port.sv
rtl/xbar/lnd_xbar_req_link.sv
rtl/xbar/lnd_xbar_in_queue.sv
rtl/xbar/lnd_xbar_rsp_queue.sv
rtl/xbar/lnd_xbar.sv
rtl/slice/lnd_secded_enc.sv
rtl/slice/lnd_secded_dec.sv
rtl/slice/lnd_data_array.sv
rtl/slice/lnd_evict_wdata.sv
rtl/slice/lnd_evict.sv
rtl/slice/lnd_mshr_entry.sv
rtl/slice/lnd_mshr.sv
rtl/slice/lnd_tag_pipe_flow.sv
rtl/slice/lnd_tag_pipe_issue.sv
rtl/slice/lnd_tag_pipe_lookup.sv
rtl/slice/lnd_tag_pipe_report.sv
rtl/slice/lnd_tag_pipe_arb.sv
rtl/slice/lnd_tag_pipe_victim.sv
rtl/slice/lnd_tag_pipe_decide.sv
rtl/slice/lnd_tag_pipe_data.sv
rtl/slice/lnd_tag_pipe_readout.sv
rtl/slice/lnd_tag_pipe.sv
rtl/slice/lnd_maint_walk.sv
rtl/slice/lnd_part_count.sv
rtl/slice/lnd_slice.sv
rtl/ctrl/lnd_part_err_log.sv
rtl/ctrl/lnd_part_stats.sv
rtl/ctrl/lnd_part_ctrl.sv
rtl/ctrl/lnd_maint.sv
rtl/ctrl/lnd_stash.sv
rtl/top/lnd_llc.sv
