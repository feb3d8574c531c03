rtl/common/lnd_rst_sync.sv
rtl/common/lnd_cdc_sync.sv
rtl/common/lnd_cdc_fifo.sv
rtl/common/lnd_cdc_handshake.sv
rtl/common/lnd_cdc_reset.sv
dv/dmc/chk/lnd_cdc_fifo_chk.sv
dv/dmc/chk/lnd_cdc_handshake_chk.sv
dv/dmc/chk/lnd_cdc_bind.sv
dv/dmc/chk/lnd_cdc_reset_chk.sv
dv/dmc/chk/lnd_cdc_reset_bind.sv
dv/dmc/cdc/tb_dmc_cdc.sv
