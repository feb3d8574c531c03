rtl/common/lnd_rst_sync.sv
rtl/common/lnd_cdc_sync.sv
rtl/common/lnd_cdc_fifo.sv
rtl/common/lnd_cdc_handshake.sv
dv/dmc/chk/lnd_cdc_fifo_chk.sv
dv/dmc/chk/lnd_cdc_handshake_chk.sv
dv/dmc/chk/lnd_cdc_bind.sv
dv/dmc/cdc/tb_dmc_cdc.sv
