-f rtl/macros.f
+incdir+dv/slice
rtl/common/lnd_pkg.sv
rtl/slice/lnd_slice_pkg.sv
-y rtl/common
-y rtl/slice
+libext+.sv
dv/chk/lnd_fifo_chk.sv
dv/chk/lnd_arb_rr_chk.sv
dv/chk/lnd_data_array_chk.sv
dv/chk/lnd_evict_chk.sv
dv/chk/lnd_slice_chk.sv
dv/chk/lnd_tag_pipe_chk.sv
dv/chk/lnd_mshr_chk.sv
dv/chk/lnd_mshr_entry_chk.sv
dv/chk/lnd_part_count_chk.sv
dv/chk/lnd_maint_walk_chk.sv
dv/chk/lnd_common_bind.sv
dv/chk/lnd_mem_bind.sv
dv/chk/lnd_slice_bind.sv
dv/chk/lnd_maint_bind.sv
dv/model/lnd_ref_model_pkg.sv
dv/bfm/lnd_axi_mem_bfm.sv
dv/slice/tb_slice_env.sv
dv/slice/tb_slice.sv
