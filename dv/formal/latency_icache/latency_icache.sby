[tasks]
prove
cover

[options]
timeout 900
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I. dmi_defs.vh latency_ic_arrays.sv dmi_pmp_check.v dmi_pma_check.v dmi_ic_plru.v dmi_ic_beat_buf.v dmi_miss_victim.v dmi_miss_convert.v dmi_miss_move.v dmi_miss_origin.v dmi_miss_uncached.v dmi_miss_ar.v dmi_miss_mshr.v dmi_miss_alloc.v dmi_miss_beat.v dmi_miss.v dmi_event_backlog.v dmi_ic_fetch_buf.v dmi_ic_park.v dmi_ic_window.v dmi_ic_events.v dmi_ic_arrays.v dmi_ic_pipe.v dmi_ic_f2.v dmi_ic_refill.v dmi_icache.v latency_icache_props.sv latency_icache_formal.sv --top latency_icache_formal
prep -top latency_icache_formal
setundef -undriven -anyseq

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/include/dmi_block_end.vh
../../../rtl/include/dmi_ftq_age.vh
../../../rtl/itlb/dmi_pmp_check.v
../../../rtl/itlb/dmi_pma_check.v
../../../rtl/icache/dmi_ic_plru.v
../../../rtl/icache/dmi_ic_beat_buf.v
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
../../../rtl/icache/dmi_event_backlog.v
../../../rtl/icache/dmi_ic_fetch_buf.v
../../../rtl/icache/dmi_ic_park.v
../../../rtl/icache/dmi_ic_window.v
../../../rtl/icache/dmi_ic_events.v
../../../rtl/icache/dmi_ic_arrays.v
../../../rtl/icache/dmi_ic_pipe.v
../../../rtl/icache/dmi_ic_f2.v
../../../rtl/icache/dmi_ic_refill.v
../../../rtl/icache/dmi_icache.v
latency_ic_arrays.sv
latency_icache_props.sv
latency_icache_formal.sv
