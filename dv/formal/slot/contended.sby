[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -G FixedSources=0 -G SharedBank=1 -G PortBound=44 --top lnd_formal_slot lnd_pkg.sv lnd_slice_pkg.sv lnd_arb_rr.sv lnd_tag_pipe_arb.sv lnd_formal_slot.sv
prep -top lnd_formal_slot

[files]
../../../rtl/common/lnd_pkg.sv
../../../rtl/slice/lnd_slice_pkg.sv
../../../rtl/common/lnd_arb_rr.sv
../../../rtl/slice/lnd_tag_pipe_arb.sv
lnd_formal_slot.sv
