# Mutant m35 against the original maintenance walker, from reset
# Run from this folder: sby -f -d ../../../../build/mutants/equiv/m35/TASK m35.sby TASK
# The mutant is made from the shipped walker in the work folder, never in rtl/. The task fault
# also plants the reset fault of m34 in the mutant and must fail, which shows that the miter
# compares the walkers from reset.

[tasks]
sets1024 full
sets16 small
fault small

[options]
mode prove
depth 2
fault: expect fail

[engines]
smtbmc yices

[script]
! sed -e 's/^module lnd_maint_walk$/module lnd_maint_walk_m35/' -e "s/cursor_done_q <= 1'b0;/cursor_done_q <= 1'b1;/" lnd_maint_walk.sv > lnd_maint_walk_m35.sv
! test "$(grep -c -e '^module lnd_maint_walk_m35$' -e "cursor_done_q <= 1'b1;" lnd_maint_walk_m35.sv)" = 2
fault: ! sed -i "s/^\( *\)done_q  <= 1'b0;/\1done_q  <= 1'b1;/" lnd_maint_walk_m35.sv
fault: ! grep -q "^ *done_q  <= 1'b1;" lnd_maint_walk_m35.sv
full: read_slang -G SetsPerSlice=1024 --top lnd_m35_miter lnd_pkg.sv lnd_slice_pkg.sv lnd_fifo.sv lnd_maint_walk.sv lnd_maint_walk_m35.sv lnd_m35_miter.sv
small: read_slang -G SetsPerSlice=16 --top lnd_m35_miter lnd_pkg.sv lnd_slice_pkg.sv lnd_fifo.sv lnd_maint_walk.sv lnd_maint_walk_m35.sv lnd_m35_miter.sv
prep -top lnd_m35_miter

[files]
../../../../rtl/common/lnd_pkg.sv
../../../../rtl/slice/lnd_slice_pkg.sv
../../../../rtl/common/lnd_fifo.sv
../../../../rtl/slice/lnd_maint_walk.sv
lnd_m35_miter.sv
