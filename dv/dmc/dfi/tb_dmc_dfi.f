rtl/dmc/lnd_dmc_pkg.sv
rtl/common/lnd_fifo.sv
rtl/dmc/lnd_dmc_dfi_rd.sv
rtl/dmc/lnd_dmc_dfi.sv
dv/dmc/chk/lnd_dmc_dfi_chk.sv
dv/dmc/chk/lnd_dmc_dfi_bind.sv
dv/dmc/dfi/tb_dmc_dfi.sv
