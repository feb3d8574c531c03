rtl/common/lnd_pkg.sv
rtl/common/lnd_fifo.sv
rtl/common/lnd_arb_rr.sv
rtl/ctrl/lnd_stash.sv
dv/chk/lnd_fifo_chk.sv
dv/chk/lnd_arb_rr_chk.sv
dv/chk/lnd_stash_chk.sv
dv/chk/lnd_common_bind.sv
dv/chk/lnd_stash_bind.sv
dv/stash/lnd_stash_tb.sv
