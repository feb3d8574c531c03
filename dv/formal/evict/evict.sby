[tasks]
read
copy
order
retire

[options]
mode prove

[engines]
abc pdr

[script]
exec -expect-return 0 -- python3 reduce_pkg.py lnd_pkg.sv lnd_pkg_small.sv NumMshrs=2 NumEvict=2 AddrWidth=10 DataWidth=16 LineBytes=4 LineOffsetBits=2 MemIdWidth=2 MaxSetsPerSlice=4
read: read_slang -D EVICT_READ --top lnd_evict_formal lnd_pkg_small.sv lnd_arb_rr.sv lnd_fifo.sv lnd_ram_1r1w.sv lnd_evict_wdata.sv lnd_evict.sv lnd_evict_formal.sv
copy: read_slang -D EVICT_COPY --top lnd_evict_formal lnd_pkg_small.sv lnd_arb_rr.sv lnd_fifo.sv lnd_ram_1r1w.sv lnd_evict_wdata.sv lnd_evict.sv lnd_evict_formal.sv
order: read_slang -D EVICT_ORDER --top lnd_evict_formal lnd_pkg_small.sv lnd_arb_rr.sv lnd_fifo.sv lnd_ram_1r1w.sv lnd_evict_wdata.sv lnd_evict.sv lnd_evict_formal.sv
retire: read_slang -D EVICT_RETIRE --top lnd_evict_formal lnd_pkg_small.sv lnd_arb_rr.sv lnd_fifo.sv lnd_ram_1r1w.sv lnd_evict_wdata.sv lnd_evict.sv lnd_evict_formal.sv
prep -top lnd_evict_formal

[files]
../mshr/reduce_pkg.py
lnd_evict_formal.sv
../../../rtl/common/lnd_pkg.sv
../../../rtl/common/lnd_arb_rr.sv
../../../rtl/common/lnd_fifo.sv
../../../rtl/common/lnd_ram_1r1w.sv
../../../rtl/slice/lnd_evict_wdata.sv
../../../rtl/slice/lnd_evict.sv
