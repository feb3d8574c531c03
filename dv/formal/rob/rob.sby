[options]
mode bmc
depth 9

[engines]
abc bmc3

[script]
read_slang --top lnd_formal_rob lnd_pkg.sv lnd_port_pkg.sv lnd_arb_rr.sv lnd_ram_1r1w.sv lnd_port_order.sv lnd_port_rob.sv lnd_formal_rob.sv
prep -top lnd_formal_rob

[files]
../../../rtl/common/lnd_pkg.sv
../../../rtl/port/lnd_port_pkg.sv
../../../rtl/common/lnd_arb_rr.sv
../../../rtl/common/lnd_ram_1r1w.sv
../../../rtl/port/lnd_port_order.sv
../../../rtl/port/lnd_port_rob.sv
lnd_formal_rob.sv
