-f rtl/macros.f
rtl/common/lnd_pkg.sv
rtl/common/lnd_fifo.sv
rtl/common/lnd_arb_rr.sv
rtl/common/lnd_ram_sp.sv
rtl/common/lnd_ram_1r1w.sv
rtl/slice/lnd_secded_enc.sv
rtl/slice/lnd_secded_dec.sv
rtl/slice/lnd_data_array.sv
rtl/slice/lnd_evict_wdata.sv
rtl/slice/lnd_evict.sv
dv/chk/lnd_data_array_chk.sv
dv/chk/lnd_evict_chk.sv
dv/chk/lnd_mem_bind.sv
dv/data_array/lnd_data_array_tb.sv
