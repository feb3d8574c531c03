rtl/dmc/lnd_dmc_pkg.sv
rtl/common/lnd_fifo.sv
rtl/common/lnd_arb_rr.sv
rtl/common/lnd_ram_1r1w.sv
rtl/common/lnd_rst_sync.sv
rtl/common/lnd_cdc_sync.sv
rtl/common/lnd_cdc_fifo.sv
rtl/common/lnd_cdc_handshake.sv
rtl/common/lnd_cdc_reset.sv
rtl/dmc/lnd_dmc_port_pkg.sv
rtl/dmc/lnd_dmc_port_rd.sv
rtl/dmc/lnd_dmc_port_wr.sv
rtl/dmc/lnd_dmc_port.sv
rtl/dmc/lnd_dmc_apb.sv
rtl/dmc/lnd_dmc_regs.sv
rtl/dmc/lnd_dmc_dispatch_ret.sv
rtl/dmc/lnd_dmc_dispatch.sv
rtl/dmc/lnd_dmc_queue_age.sv
rtl/dmc/lnd_dmc_queue.sv
rtl/dmc/lnd_dmc_sched_pkg.sv
rtl/dmc/lnd_dmc_sched_timer.sv
rtl/dmc/lnd_dmc_sched_bank.sv
rtl/dmc/lnd_dmc_sched_chan.sv
rtl/dmc/lnd_dmc_sched_cand.sv
rtl/dmc/lnd_dmc_sched_req.sv
rtl/dmc/lnd_dmc_sched_dir.sv
rtl/dmc/lnd_dmc_sched_pick.sv
rtl/dmc/lnd_dmc_sched.sv
rtl/dmc/lnd_dmc_dfi_rd.sv
rtl/dmc/lnd_dmc_dfi.sv
rtl/dmc/lnd_dmc_maint.sv
rtl/dmc/lnd_dmc_seq_pkg.sv
rtl/dmc/lnd_dmc_seq_pay.sv
rtl/dmc/lnd_dmc_seq_step.sv
rtl/dmc/lnd_dmc_seq.sv
rtl/dmc/lnd_dmc.sv
