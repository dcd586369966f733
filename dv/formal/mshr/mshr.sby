[tasks]
variant_f prove_task f_build
variant_b prove_task b_build
cover_f cover_task f_build
cover_b cover_task b_build

[options]
prove_task: mode prove
prove_task: depth 10
cover_task: mode cover
cover_task: depth 12

[engines]
smtbmc yices

[script]
f_build: read_slang -I. -DFORMAL mshr_formal.sv dmi_miss_victim.v dmi_miss_convert.v dmi_miss_move.v dmi_miss_origin.v dmi_miss_uncached.v dmi_miss_ar.v dmi_miss_mshr.v dmi_miss_alloc.v dmi_miss_beat.v dmi_miss.v dmi_ic_plru.v dmi_ic_beat_buf.v --top mshr_formal
b_build: read_slang -I. -DFORMAL mshr_formal.sv dmi_miss_victim.v dmi_miss_convert.v dmi_miss_move.v dmi_miss_origin.v dmi_miss_uncached.v dmi_miss_ar.v dmi_miss_mshr.v dmi_miss_alloc.v dmi_miss_beat.v dmi_miss.v dmi_ic_plru.v dmi_ic_beat_buf.v --top mshr_formal -G VARIANT=1
prep -top mshr_formal
memory_map
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/icache/dmi_miss_victim.v
../../../rtl/icache/dmi_miss_convert.v
../../../rtl/icache/dmi_miss_move.v
../../../rtl/icache/dmi_miss_origin.v
../../../rtl/icache/dmi_miss_uncached.v
../../../rtl/icache/dmi_miss_ar.v
../../../rtl/icache/dmi_miss_mshr.v
../../../rtl/icache/dmi_miss_alloc.v
../../../rtl/icache/dmi_miss_beat.v
../../../rtl/icache/dmi_miss.v
../../../rtl/icache/dmi_ic_plru.v
../../../rtl/icache/dmi_ic_beat_buf.v
mshr_formal.sv
