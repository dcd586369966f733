[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I. -G FTQ_ENTRIES=8 -G FTQ_IDX_W=3 dmi_defs.vh dmi_ram_1r1w.v dmi_ftq.v M25_check.sv --top dmi_ftq
prep -top dmi_ftq

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/include/dmi_block_end.vh
../../../rtl/common/dmi_ram_1r1w.v
../../../build/mutants/M25/rtl/ftq/dmi_ftq.v
M25_check.sv
