-f rtl/macros.f
-f rtl/lnd_llc.f
-f rtl/lnd_dmc.f
-f dv/chk/lnd_chk.f
dv/model/lnd_ref_model_pkg.sv
dv/dmc/model/lnd_dmc_ref_model_pkg.sv
dv/dmc/model/lnd_lpddr4_model.sv
dv/dmc/model/lnd_dmc_phy_clock.sv
dv/bfm/lnd_axi_master_bfm.sv
dv/bfm/lnd_apb_master_bfm.sv
dv/bfm/lnd_frame_sync_gen.sv
+incdir+dv/sys
dv/sys/tb_sys.sv
