[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 20
cover: mode cover
cover: depth 12

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I. dmi_defs.vh prefetch_prot_stub.sv dmi_pf_lead.v dmi_pf_hint.v dmi_prefetch.v prefetch_formal.sv --top prefetch_formal
prep -top prefetch_formal
memory_map
opt -fast
setundef -undriven -anyseq

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/prefetch/dmi_pf_lead.v
../../../rtl/prefetch/dmi_pf_hint.v
../../../rtl/prefetch/dmi_prefetch.v
prefetch_prot_stub.sv
prefetch_formal.sv
