rtl/dmc/lnd_dmc_pkg.sv
rtl/dmc/lnd_dmc_seq_pkg.sv
rtl/dmc/lnd_dmc_seq_pay.sv
rtl/dmc/lnd_dmc_seq_step.sv
rtl/dmc/lnd_dmc_seq.sv
dv/dmc/chk/lnd_dmc_seq_chk.sv
dv/dmc/chk/lnd_dmc_seq_bind.sv
dv/dmc/seq/tb_dmc_seq.sv
