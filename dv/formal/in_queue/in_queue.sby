[options]
mode bmc
depth 11
aigsmt none

[engines]
abc bmc3

[script]
read_slang --top lnd_formal_in_queue lnd_pkg.sv lnd_ram_1r1w.sv lnd_xbar_in_queue.sv lnd_formal_in_queue.sv
prep -top lnd_formal_in_queue

[files]
../../../rtl/common/lnd_pkg.sv
../../../rtl/common/lnd_ram_1r1w.sv
../../../rtl/xbar/lnd_xbar_in_queue.sv
lnd_formal_in_queue.sv
