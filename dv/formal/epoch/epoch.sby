[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top lnd_formal_epoch lnd_pkg.sv lnd_port_pkg.sv lnd_fifo.sv lnd_part_err_log.sv lnd_part_stats.sv lnd_part_ctrl.sv lnd_port_skid.sv lnd_port_rsplit.sv lnd_port_wsplit.sv lnd_formal_epoch.sv
prep -top lnd_formal_epoch

[files]
../../../rtl/common/lnd_pkg.sv
../../../rtl/port/lnd_port_pkg.sv
../../../rtl/common/lnd_fifo.sv
../../../rtl/ctrl/lnd_part_err_log.sv
../../../rtl/ctrl/lnd_part_stats.sv
../../../rtl/ctrl/lnd_part_ctrl.sv
../../../rtl/port/lnd_port_skid.sv
../../../rtl/port/lnd_port_rsplit.sv
../../../rtl/port/lnd_port_wsplit.sv
lnd_formal_epoch.sv
