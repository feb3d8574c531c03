-f rtl/macros.f
rtl/dmc/lnd_dmc_pkg.sv
rtl/common/lnd_arb_rr.sv
rtl/common/lnd_ram_1r1w.sv
rtl/dmc/lnd_dmc_dispatch_ret.sv
rtl/dmc/lnd_dmc_dispatch.sv
dv/dmc/chk/lnd_dmc_dispatch_chk.sv
dv/dmc/chk/lnd_dmc_dispatch_bind.sv
dv/dmc/queue/tb_dmc_dispatch.sv
