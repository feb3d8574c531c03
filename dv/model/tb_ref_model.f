rtl/common/lnd_pkg.sv
dv/model/lnd_ref_model_pkg.sv
dv/bfm/lnd_axi_mem_bfm.sv
dv/model/tb_ref_model.sv
