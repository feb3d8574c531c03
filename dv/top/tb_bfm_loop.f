rtl/common/lnd_pkg.sv
dv/model/lnd_ref_model_pkg.sv
dv/bfm/lnd_axi_mem_bfm.sv
dv/bfm/lnd_axi_master_bfm.sv
dv/bfm/lnd_apb_master_bfm.sv
dv/bfm/lnd_frame_sync_gen.sv
dv/top/tb_bfm_loop.sv
