# Mutant m18 against the original read reorder buffer
# Run from the repository root: eqy -d build/mutants/equiv/m18/work dv/mutants/equiv/m18/m18.eqy
# The line data RAM is the same module on both sides and is kept as a black box.
# Both sides keep the default entry count, the package's RobEntries, which the port uses.

[gold]
read_slang --blackboxed-module lnd_ram_1r1w -f rtl/macros.f rtl/common/lnd_pkg.sv rtl/port/lnd_port_pkg.sv rtl/common/lnd_arb_rr.sv rtl/common/lnd_ram_1r1w.sv rtl/port/lnd_port_order.sv rtl/port/lnd_port_rob.sv --top lnd_port_rob
prep -top lnd_port_rob

[gate]
! mkdir -p build/mutants/equiv/m18
! sed 's/for (int i = 0; i < OutDepth; i++) begin/for (int i = 0; i <= OutDepth; i++) begin/' rtl/port/lnd_port_rob.sv > build/mutants/equiv/m18/lnd_port_rob.sv
! grep -q 'for (int i = 0; i <= OutDepth; i++) begin' build/mutants/equiv/m18/lnd_port_rob.sv
read_slang --blackboxed-module lnd_ram_1r1w -f rtl/macros.f rtl/common/lnd_pkg.sv rtl/port/lnd_port_pkg.sv rtl/common/lnd_arb_rr.sv rtl/common/lnd_ram_1r1w.sv rtl/port/lnd_port_order.sv build/mutants/equiv/m18/lnd_port_rob.sv --top lnd_port_rob
prep -top lnd_port_rob

[strategy sat]
use sat
depth 2
