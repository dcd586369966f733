[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I. -G FTQ_ENTRIES=8 -G FTQ_IDX_W=3 -G MSHR_COUNT=4 -G PF_MSHR_CAP=2 dmi_defs.vh dmi_ram_1rw.v dmi_ram_1r1w.v dmi_pmp_check.v dmi_pma_check.v dmi_ic_plru.v dmi_ic_valid.v dmi_ic_beat_buf.v dmi_ic_data.v dmi_ic_tags.v dmi_ic_mark.v dmi_event_backlog.v dmi_pf_buffer.v dmi_miss_victim.v dmi_miss_convert.v dmi_miss_move.v dmi_miss_origin.v dmi_miss_uncached.v dmi_miss_ar.v dmi_miss_mshr.v dmi_miss_alloc.v dmi_miss_beat.v dmi_miss.v dmi_ic_fetch_buf.v dmi_ic_park.v dmi_ic_window.v dmi_ic_events.v dmi_ic_arrays.v dmi_ic_pipe.v dmi_ic_f2.v dmi_ic_refill.v dmi_icache.v M50_check.sv --top dmi_icache
prep -top dmi_icache

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/include/dmi_block_end.vh
../../../rtl/include/dmi_ftq_age.vh
../../../rtl/common/dmi_ram_1rw.v
../../../rtl/common/dmi_ram_1r1w.v
../../../rtl/itlb/dmi_pmp_check.v
../../../rtl/itlb/dmi_pma_check.v
../../../rtl/icache/dmi_ic_plru.v
../../../rtl/icache/dmi_ic_valid.v
../../../rtl/icache/dmi_ic_beat_buf.v
../../../rtl/icache/dmi_ic_data.v
../../../rtl/icache/dmi_ic_tags.v
../../../rtl/icache/dmi_ic_mark.v
../../../rtl/icache/dmi_event_backlog.v
../../../rtl/icache/dmi_pf_buffer.v
../../../rtl/icache/dmi_miss_victim.v
../../../rtl/icache/dmi_miss_convert.v
../../../rtl/icache/dmi_miss_move.v
../../../rtl/icache/dmi_miss_origin.v
../../../rtl/icache/dmi_miss_uncached.v
../../../rtl/icache/dmi_miss_ar.v
../../../build/mutants/M50/rtl/icache/dmi_miss_mshr.v
../../../rtl/icache/dmi_miss_alloc.v
../../../rtl/icache/dmi_miss_beat.v
../../../rtl/icache/dmi_miss.v
../../../rtl/icache/dmi_ic_fetch_buf.v
../../../rtl/icache/dmi_ic_park.v
../../../rtl/icache/dmi_ic_window.v
../../../rtl/icache/dmi_ic_events.v
../../../rtl/icache/dmi_ic_arrays.v
../../../rtl/icache/dmi_ic_pipe.v
../../../rtl/icache/dmi_ic_f2.v
../../../rtl/icache/dmi_ic_refill.v
../../../rtl/icache/dmi_icache.v
M50_check.sv
