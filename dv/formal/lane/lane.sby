[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -DBOUND -DOFFER -DREAD -DPEND --top lnd_lane_formal lnd_pkg.sv lnd_slice_pkg.sv lnd_fifo.sv lnd_tag_pipe_readout.sv lnd_lane_formal.sv
prep -top lnd_lane_formal

[files]
../../../rtl/common/lnd_pkg.sv
../../../rtl/slice/lnd_slice_pkg.sv
../../../rtl/common/lnd_fifo.sv
../../../rtl/slice/lnd_tag_pipe_readout.sv
lnd_lane_formal.sv
