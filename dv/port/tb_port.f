-f rtl/macros.f
rtl/common/lnd_pkg.sv
rtl/port/lnd_port_pkg.sv
rtl/common/lnd_fifo.sv
rtl/common/lnd_arb_rr.sv
rtl/common/lnd_ram_1r1w.sv
rtl/port/lnd_port_skid.sv
rtl/port/lnd_port_order.sv
rtl/port/lnd_port_rsplit.sv
rtl/port/lnd_port_wsplit.sv
rtl/port/lnd_port_wtrack.sv
rtl/port/lnd_port_rob.sv
rtl/port/lnd_port.sv
dv/chk/lnd_fifo_chk.sv
dv/chk/lnd_arb_rr_chk.sv
dv/chk/lnd_common_bind.sv
dv/chk/lnd_port_chk.sv
dv/chk/lnd_port_bind.sv
dv/port/tb_port.sv
