[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I. dmi_defs.vh dmi_pmp_check.v dmi_pma_check.v dmi_pf_lead.v dmi_pf_hint.v dmi_prefetch.v prefetch_formal.sv --top prefetch_formal
prep -top prefetch_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/itlb/dmi_pmp_check.v
../../../rtl/itlb/dmi_pma_check.v
../../../rtl/prefetch/dmi_pf_lead.v
../../../rtl/prefetch/dmi_pf_hint.v
../../../rtl/prefetch/dmi_prefetch.v
prefetch_formal.sv
