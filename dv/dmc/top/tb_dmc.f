-f rtl/macros.f
-f rtl/lnd_dmc.f
rtl/common/lnd_pkg.sv
dv/model/lnd_ref_model_pkg.sv
dv/dmc/model/lnd_dmc_ref_model_pkg.sv
dv/dmc/model/lnd_lpddr4_model.sv
dv/dmc/model/lnd_dmc_phy_clock.sv
dv/bfm/lnd_axi_master_bfm.sv
dv/bfm/lnd_apb_master_bfm.sv
dv/dmc/chk/lnd_cdc_fifo_chk.sv
dv/dmc/chk/lnd_cdc_handshake_chk.sv
dv/dmc/chk/lnd_cdc_bind.sv
dv/dmc/chk/lnd_cdc_reset_chk.sv
dv/dmc/chk/lnd_cdc_reset_bind.sv
dv/dmc/chk/lnd_dmc_port_chk.sv
dv/dmc/chk/lnd_dmc_port_bind.sv
dv/dmc/chk/lnd_dmc_dispatch_chk.sv
dv/dmc/chk/lnd_dmc_dispatch_bind.sv
dv/dmc/chk/lnd_dmc_queue_chk.sv
dv/dmc/chk/lnd_dmc_queue_bind.sv
dv/dmc/chk/lnd_dmc_queue_cmd_chk.sv
dv/dmc/chk/lnd_dmc_queue_cmd_bind.sv
dv/dmc/chk/lnd_dmc_sched_chk.sv
dv/dmc/chk/lnd_dmc_sched_bind.sv
dv/dmc/chk/lnd_dmc_dfi_chk.sv
dv/dmc/chk/lnd_dmc_dfi_bind.sv
dv/dmc/chk/lnd_dmc_maint_chk.sv
dv/dmc/chk/lnd_dmc_maint_bind.sv
dv/dmc/chk/lnd_dmc_seq_chk.sv
dv/dmc/chk/lnd_dmc_seq_bind.sv
+incdir+dv/dmc/top
dv/dmc/top/lnd_dmc_axi_monitor.sv
dv/dmc/top/tb_dmc.sv
