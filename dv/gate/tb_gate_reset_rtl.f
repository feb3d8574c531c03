-f rtl/macros.f
-f rtl/lnd_llc.f
dv/gate/tb_gate_reset.sv
