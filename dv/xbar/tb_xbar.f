-f rtl/macros.f
rtl/common/lnd_pkg.sv
rtl/common/lnd_ram_1r1w.sv
rtl/common/lnd_arb_rr.sv
rtl/common/lnd_fifo.sv
rtl/xbar/lnd_xbar_req_link.sv
rtl/xbar/lnd_xbar_in_queue.sv
rtl/xbar/lnd_xbar_rsp_queue.sv
rtl/xbar/lnd_xbar.sv
rtl/ctrl/lnd_part_ctrl.sv
dv/chk/lnd_arb_rr_chk.sv
dv/chk/lnd_common_bind.sv
dv/chk/lnd_fifo_chk.sv
dv/chk/lnd_xbar_chk.sv
dv/chk/lnd_xbar_in_queue_chk.sv
dv/chk/lnd_xbar_rsp_queue_chk.sv
dv/chk/lnd_part_ctrl_chk.sv
dv/chk/lnd_top_bind.sv
dv/xbar/tb_xbar.sv
dv/cov/lnd_xbar_cov.sv
dv/cov/lnd_xbar_cov_bind.sv
