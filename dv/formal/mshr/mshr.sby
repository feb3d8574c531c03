[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
depth 14

[engines]
prove: smtbmc yices
bmc: abc bmc3

[script]
exec -expect-return 0 -- python3 reduce_pkg.py lnd_pkg.sv lnd_pkg_small.sv NumPorts=2 NumWays=4 NumParts=2 NumMshrs=4 NumEvict=4 RobEntries=4 WriteBursts=4 MaxTargets=2 MaxSetsPerSlice=4 AddrWidth=12 DataWidth=64 IdWidth=2 MemIdWidth=3 LineBytes=16 LineOffsetBits=4
read_slang --top lnd_mshr_formal lnd_pkg_small.sv lnd_slice_pkg.sv lnd_arb_rr.sv lnd_mshr_entry.sv lnd_mshr.sv lnd_tag_pipe_victim.sv lnd_tag_pipe_decide.sv lnd_mshr_formal.sv
prep -top lnd_mshr_formal

[files]
reduce_pkg.py
lnd_mshr_formal.sv
../../../rtl/common/lnd_pkg.sv
../../../rtl/common/lnd_arb_rr.sv
../../../rtl/slice/lnd_slice_pkg.sv
../../../rtl/slice/lnd_mshr_entry.sv
../../../rtl/slice/lnd_mshr.sv
../../../rtl/slice/lnd_tag_pipe_victim.sv
../../../rtl/slice/lnd_tag_pipe_decide.sv
