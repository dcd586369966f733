[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I. -G ITLB_ENTRIES=4 dmi_defs.vh dmi_pmp_check.v dmi_pma_check.v dmi_itlb_lookup.v dmi_itlb.v M09_check.sv --top dmi_itlb
prep -top dmi_itlb

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/itlb/dmi_pmp_check.v
../../../rtl/itlb/dmi_pma_check.v
../../../rtl/itlb/dmi_itlb_lookup.v
../../../build/mutants/M09/rtl/itlb/dmi_itlb.v
M09_check.sv
