[tasks]
variant_f
variant_b
cover_f
cover_b

[options]
variant_f: mode bmc
variant_b: mode bmc
variant_f: depth 12
variant_b: depth 10
cover_f: mode cover
cover_b: mode cover
cover_f: depth 13
cover_b: depth 12

[engines]
variant_f: smtbmc yices
variant_b: smtbmc yices
cover_f: smtbmc yices
cover_b: smtbmc yices

[script]
variant_f: read_slang -DSYNTHESIS -I. dmi_defs.vh fencei_arrays.sv dmi_ic_valid.v dmi_ic_tags.v dmi_ic_data.v dmi_ic_plru.v dmi_ic_beat_buf.v dmi_miss_victim.v dmi_miss_convert.v dmi_miss_move.v dmi_miss_origin.v dmi_miss_uncached.v dmi_miss_ar.v dmi_miss_mshr.v dmi_miss_alloc.v dmi_miss_beat.v dmi_miss.v dmi_pf_buffer.v dmi_event_backlog.v dmi_ic_fetch_buf.v dmi_ic_park.v dmi_ic_window.v dmi_ic_events.v dmi_ic_arrays.v dmi_ic_pipe.v dmi_ic_f2.v dmi_ic_refill.v dmi_icache.v fencei_formal.sv --top fencei_formal
cover_f: read_slang -DSYNTHESIS -I. dmi_defs.vh fencei_arrays.sv dmi_ic_valid.v dmi_ic_tags.v dmi_ic_data.v dmi_ic_plru.v dmi_ic_beat_buf.v dmi_miss_victim.v dmi_miss_convert.v dmi_miss_move.v dmi_miss_origin.v dmi_miss_uncached.v dmi_miss_ar.v dmi_miss_mshr.v dmi_miss_alloc.v dmi_miss_beat.v dmi_miss.v dmi_pf_buffer.v dmi_event_backlog.v dmi_ic_fetch_buf.v dmi_ic_park.v dmi_ic_window.v dmi_ic_events.v dmi_ic_arrays.v dmi_ic_pipe.v dmi_ic_f2.v dmi_ic_refill.v dmi_icache.v fencei_formal.sv --top fencei_formal
variant_b: read_slang -DSYNTHESIS -I. dmi_defs.vh fencei_arrays.sv dmi_ic_valid.v dmi_ic_tags.v dmi_ic_data.v dmi_ic_plru.v dmi_ic_beat_buf.v dmi_miss_victim.v dmi_miss_convert.v dmi_miss_move.v dmi_miss_origin.v dmi_miss_uncached.v dmi_miss_ar.v dmi_miss_mshr.v dmi_miss_alloc.v dmi_miss_beat.v dmi_miss.v dmi_pf_buffer.v dmi_event_backlog.v dmi_ic_fetch_buf.v dmi_ic_park.v dmi_ic_window.v dmi_ic_events.v dmi_ic_arrays.v dmi_ic_pipe.v dmi_ic_f2.v dmi_ic_refill.v dmi_icache.v fencei_formal.sv --top fencei_formal -G VARIANT=1
cover_b: read_slang -DSYNTHESIS -I. dmi_defs.vh fencei_arrays.sv dmi_ic_valid.v dmi_ic_tags.v dmi_ic_data.v dmi_ic_plru.v dmi_ic_beat_buf.v dmi_miss_victim.v dmi_miss_convert.v dmi_miss_move.v dmi_miss_origin.v dmi_miss_uncached.v dmi_miss_ar.v dmi_miss_mshr.v dmi_miss_alloc.v dmi_miss_beat.v dmi_miss.v dmi_pf_buffer.v dmi_event_backlog.v dmi_ic_fetch_buf.v dmi_ic_park.v dmi_ic_window.v dmi_ic_events.v dmi_ic_arrays.v dmi_ic_pipe.v dmi_ic_f2.v dmi_ic_refill.v dmi_icache.v fencei_formal.sv --top fencei_formal -G VARIANT=1
prep -top fencei_formal
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/include/dmi_block_end.vh
../../../rtl/include/dmi_ftq_age.vh
../../../rtl/icache/dmi_ic_valid.v
../../../rtl/icache/dmi_ic_tags.v
../../../rtl/icache/dmi_ic_data.v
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
../../../rtl/icache/dmi_pf_buffer.v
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
fencei_arrays.sv
fencei_formal.sv
