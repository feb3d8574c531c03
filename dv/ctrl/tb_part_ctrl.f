-f rtl/macros.f
rtl/common/lnd_pkg.sv
rtl/ctrl/lnd_part_err_log.sv
rtl/ctrl/lnd_part_stats.sv
rtl/ctrl/lnd_part_ctrl.sv
dv/chk/lnd_part_ctrl_chk.sv
dv/ctrl/tb_part_ctrl_bind.sv
dv/ctrl/tb_part_ctrl.sv
