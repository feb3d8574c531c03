rtl/dmc/lnd_dmc_pkg.sv
rtl/dmc/lnd_dmc_sched_pkg.sv
rtl/dmc/lnd_dmc_sched_timer.sv
rtl/dmc/lnd_dmc_sched_bank.sv
rtl/dmc/lnd_dmc_sched_chan.sv
rtl/dmc/lnd_dmc_sched_cand.sv
rtl/dmc/lnd_dmc_sched_req.sv
rtl/dmc/lnd_dmc_sched_dir.sv
rtl/dmc/lnd_dmc_sched_pick.sv
rtl/dmc/lnd_dmc_sched.sv
dv/dmc/chk/lnd_dmc_sched_chk.sv
dv/dmc/chk/lnd_dmc_sched_bind.sv
dv/dmc/sched/tb_dmc_sched.sv
