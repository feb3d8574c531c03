-f rtl/macros.f
-f rtl/lnd_llc.f
-f dv/chk/lnd_chk.f
-f dv/cov/lnd_cov.f
dv/model/lnd_ref_model_pkg.sv
dv/bfm/lnd_axi_mem_bfm.sv
dv/bfm/lnd_axi_master_bfm.sv
dv/bfm/lnd_apb_master_bfm.sv
dv/bfm/lnd_frame_sync_gen.sv
+incdir+dv/top
+define+LND_TOP_PROBES
dv/top/lnd_top_probes.sv
dv/top/lnd_top_cache_probe.sv
dv/top/tb_top.sv
