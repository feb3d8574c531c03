-f rtl/macros.f
rtl/common/lnd_pkg.sv
dv/gate/lnd_llc_gate.sv
dv/gate/tb_gate_reset.sv
