# Mutant d10 against the original dispatcher
# Run from the repository root: eqy -f -j 1 -d build/mutants/equiv/d10/work dv/mutants/equiv/d10/d10.eqy
# The return buffer is the same module on both sides and is kept as a black box.
# Both sides keep the package's channel and port counts, which the controller uses.
# The extra generate pass indexes out of range with a constant, which the reader refuses by
# default, so the gate side lowers that error to a warning.

[gold]
read_slang --blackboxed-module lnd_ram_1r1w --blackboxed-module lnd_dmc_dispatch_ret -f rtl/macros.f rtl/dmc/lnd_dmc_pkg.sv rtl/common/lnd_arb_rr.sv rtl/common/lnd_ram_1r1w.sv rtl/dmc/lnd_dmc_dispatch_ret.sv rtl/dmc/lnd_dmc_dispatch.sv --top lnd_dmc_dispatch
prep -top lnd_dmc_dispatch

[gate]
! mkdir -p build/mutants/equiv/d10
! sed '117s/chan < NumChannels; chan++) begin : g_rd/chan <= NumChannels; chan++) begin : g_rd/' rtl/dmc/lnd_dmc_dispatch.sv > build/mutants/equiv/d10/lnd_dmc_dispatch.sv
! test "$(sed -n 117p build/mutants/equiv/d10/lnd_dmc_dispatch.sv | tr -s ' ')" = " for (genvar chan = 0; chan <= NumChannels; chan++) begin : g_rd"
read_slang -Wno-error=index-oob --blackboxed-module lnd_ram_1r1w --blackboxed-module lnd_dmc_dispatch_ret -f rtl/macros.f rtl/dmc/lnd_dmc_pkg.sv rtl/common/lnd_arb_rr.sv rtl/common/lnd_ram_1r1w.sv rtl/dmc/lnd_dmc_dispatch_ret.sv build/mutants/equiv/d10/lnd_dmc_dispatch.sv --top lnd_dmc_dispatch
prep -top lnd_dmc_dispatch

[strategy sat]
use sat
depth 2
