rtl/dmc/lnd_dmc_pkg.sv
dv/dmc/model/lnd_dmc_ref_model_pkg.sv
dv/dmc/model/lnd_lpddr4_model.sv
dv/dmc/model/lnd_dmc_phy_clock.sv
dv/dmc/model/tb_lpddr4_model.sv
