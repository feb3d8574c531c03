rtl/common/lnd_pkg.sv
rtl/slice/lnd_part_count.sv
dv/chk/lnd_part_count_chk.sv
dv/ctrl/tb_part_count.sv
