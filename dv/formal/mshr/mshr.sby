[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. -DFORMAL mshr_formal.sv dmi_miss.v dmi_ic_plru.v dmi_ic_beat_buf.v --top mshr_formal
prep -top mshr_formal
memory_map
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/icache/dmi_miss.v
../../../rtl/icache/dmi_ic_plru.v
../../../rtl/icache/dmi_ic_beat_buf.v
mshr_formal.sv
