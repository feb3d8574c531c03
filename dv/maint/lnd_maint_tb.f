rtl/common/lnd_pkg.sv
rtl/ctrl/lnd_maint.sv
dv/chk/lnd_maint_chk.sv
dv/chk/lnd_maint_bind.sv
dv/maint/lnd_maint_tb.sv
