dv/chk/lnd_fifo_chk.sv
dv/chk/lnd_arb_rr_chk.sv
dv/chk/lnd_port_chk.sv
dv/chk/lnd_xbar_chk.sv
dv/chk/lnd_xbar_in_queue_chk.sv
dv/chk/lnd_xbar_rsp_queue_chk.sv
dv/chk/lnd_data_array_chk.sv
dv/chk/lnd_evict_chk.sv
dv/chk/lnd_slice_chk.sv
dv/chk/lnd_tag_pipe_chk.sv
dv/chk/lnd_mshr_chk.sv
dv/chk/lnd_mshr_entry_chk.sv
dv/chk/lnd_part_ctrl_chk.sv
dv/chk/lnd_stash_chk.sv
dv/chk/lnd_part_count_chk.sv
dv/chk/lnd_maint_chk.sv
dv/chk/lnd_maint_walk_chk.sv
dv/chk/lnd_common_bind.sv
dv/chk/lnd_port_bind.sv
dv/chk/lnd_mem_bind.sv
dv/chk/lnd_slice_bind.sv
dv/chk/lnd_maint_bind.sv
dv/chk/lnd_top_bind.sv
dv/chk/lnd_stash_bind.sv
