# Mutant d14 against the original channel queue
# Run from the repository root: eqy -f -j 1 -d build/mutants/equiv/d14/work dv/mutants/equiv/d14/d14.eqy
# The write data buffer RAM and the age order are the same modules on both sides and are kept
# as black boxes.
# Both sides keep the package's queue depths, which the controller uses.
# The sat strategy gives up after two minutes, because the write entries' waited-on vector,
# an OR over the whole read dependency matrix, does not finish with it. PDR proves that
# partition in seconds.

[gold]
read_slang --blackboxed-module lnd_ram_1r1w --blackboxed-module lnd_dmc_queue_age -f rtl/macros.f rtl/dmc/lnd_dmc_pkg.sv rtl/common/lnd_ram_1r1w.sv rtl/dmc/lnd_dmc_queue_age.sv rtl/dmc/lnd_dmc_queue.sv --top lnd_dmc_queue
prep -top lnd_dmc_queue

[gate]
! mkdir -p build/mutants/equiv/d14
! sed '348s/entry < ReadQueueDepth; entry++) begin/entry <= ReadQueueDepth; entry++) begin/' rtl/dmc/lnd_dmc_queue.sv > build/mutants/equiv/d14/lnd_dmc_queue.sv
! test "$(sed -n 348p build/mutants/equiv/d14/lnd_dmc_queue.sv | tr -s ' ')" = " for (int entry = 0; entry <= ReadQueueDepth; entry++) begin"
read_slang --blackboxed-module lnd_ram_1r1w --blackboxed-module lnd_dmc_queue_age -f rtl/macros.f rtl/dmc/lnd_dmc_pkg.sv rtl/common/lnd_ram_1r1w.sv rtl/dmc/lnd_dmc_queue_age.sv build/mutants/equiv/d14/lnd_dmc_queue.sv --top lnd_dmc_queue
prep -top lnd_dmc_queue

[strategy sat]
use sat
depth 2
timeout 120

[strategy pdr]
use sby
engine abc pdr
depth 2
timeout 900
