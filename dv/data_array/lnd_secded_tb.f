rtl/slice/lnd_secded_enc.sv
rtl/slice/lnd_secded_dec.sv
dv/data_array/lnd_secded_tb.sv
