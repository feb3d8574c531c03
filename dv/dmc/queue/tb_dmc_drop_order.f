-f rtl/macros.f
rtl/dmc/lnd_dmc_pkg.sv
rtl/dmc/lnd_dmc_sched_pkg.sv
rtl/common/lnd_ram_1r1w.sv
rtl/dmc/lnd_dmc_queue_age.sv
rtl/dmc/lnd_dmc_queue.sv
rtl/dmc/lnd_dmc_sched_pick.sv
dv/dmc/chk/lnd_dmc_queue_chk.sv
dv/dmc/chk/lnd_dmc_queue_bind.sv
dv/dmc/queue/tb_dmc_drop_order.sv
