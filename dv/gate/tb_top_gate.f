-f rtl/macros.f
rtl/common/lnd_pkg.sv
rtl/port/lnd_port_pkg.sv
rtl/slice/lnd_slice_pkg.sv
dv/gate/lnd_llc_gate.sv
dv/model/lnd_ref_model_pkg.sv
dv/bfm/lnd_axi_mem_bfm.sv
dv/bfm/lnd_axi_master_bfm.sv
dv/bfm/lnd_apb_master_bfm.sv
dv/bfm/lnd_frame_sync_gen.sv
+incdir+dv/top
+define+LND_GATE_NETLIST
dv/top/lnd_top_probes.sv
dv/top/lnd_top_cache_probe.sv
dv/top/tb_top.sv
