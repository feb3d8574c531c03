rtl/common/lnd_pkg.sv
rtl/slice/lnd_slice_pkg.sv
rtl/common/lnd_fifo.sv
rtl/common/lnd_arb_rr.sv
rtl/slice/lnd_mshr_entry.sv
rtl/slice/lnd_mshr.sv
dv/chk/lnd_fifo_chk.sv
dv/chk/lnd_arb_rr_chk.sv
dv/chk/lnd_mshr_chk.sv
dv/chk/lnd_mshr_entry_chk.sv
dv/chk/lnd_common_bind.sv
dv/stash/lnd_mshr_bind.sv
dv/stash/lnd_mshr_replay_tb.sv
