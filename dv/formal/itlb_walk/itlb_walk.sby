[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I. itlb_walk_formal.sv dmi_itlb.v dmi_itlb_lookup.v --top itlb_walk_formal
prep -top itlb_walk_formal
setundef -anyseq

[files]
itlb_walk_formal.sv
../../../rtl/itlb/dmi_itlb.v
../../../rtl/itlb/dmi_itlb_lookup.v
../../../rtl/include/dmi_defs.vh
