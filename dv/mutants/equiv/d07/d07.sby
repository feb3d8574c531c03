# Mutant d07 against the original APB bridge, from reset
# Run from this folder: sby -f -d ../../../../build/mutants/equiv/d07/TASK d07.sby TASK
# The mutant is made from the shipped bridge in the work folder, never in rtl/. The task fault
# also plants a reset fault of the CONFIG valid flag in the mutant and must fail, which shows
# that the miter compares the bridges from reset.

[tasks]
prove
fault

[options]
mode prove
depth 2
fault: expect fail

[engines]
smtbmc yices

[script]
! sed -e 's/^module lnd_dmc_apb$/module lnd_dmc_apb_d07/' -e "90s/config_write_q <= 1'b0;/config_write_q <= 1'b1;/" lnd_dmc_apb.sv > lnd_dmc_apb_d07.sv
! test "$(sed -n -e '3p' -e '90p' lnd_dmc_apb_d07.sv | tr -s ' ')" = "$(printf 'module lnd_dmc_apb_d07\n config_write_q <= 1'"'"'b1;')"
fault: ! sed -i "140s/cfg_valid_q   <= 1'b0;/cfg_valid_q   <= 1'b1;/" lnd_dmc_apb_d07.sv
fault: ! test "$(sed -n '140p' lnd_dmc_apb_d07.sv | tr -s ' ')" = " cfg_valid_q <= 1'b1;"
read_slang --top lnd_d07_miter lnd_dmc_pkg.sv lnd_dmc_apb.sv lnd_dmc_apb_d07.sv lnd_d07_miter.sv
prep -top lnd_d07_miter

[files]
../../../../rtl/dmc/lnd_dmc_pkg.sv
../../../../rtl/dmc/lnd_dmc_apb.sv
lnd_d07_miter.sv
