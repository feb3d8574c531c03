rtl/common/lnd_pkg.sv
rtl/slice/lnd_slice_pkg.sv
rtl/common/lnd_fifo.sv
rtl/slice/lnd_maint_walk.sv
dv/chk/lnd_fifo_chk.sv
dv/chk/lnd_maint_walk_chk.sv
dv/chk/lnd_common_bind.sv
dv/chk/lnd_maint_bind.sv
dv/maint/lnd_maint_walk_tb.sv
