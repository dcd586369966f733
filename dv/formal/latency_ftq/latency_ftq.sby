[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I. dmi_defs.vh dmi_ram_1r1w.v dmi_ftq.v dmi_ftq_shadow.sv latency_ftq_formal.sv --top latency_ftq_formal
prep -top latency_ftq_formal
prove: memory_map
prove: techmap
prove: opt -fast
prove: setundef -undriven -anyseq
prove: setundef -anyseq

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/include/dmi_block_end.vh
../../../rtl/common/dmi_ram_1r1w.v
../../../rtl/ftq/dmi_ftq.v
../../../dv/checkers/dmi_ftq_shadow.sv
latency_ftq_formal.sv
