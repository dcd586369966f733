[gold]
read_slang -DSYNTHESIS -I rtl/include -G MSHR_COUNT=4 -G PF_MSHR_CAP=2 -G IDX_W=2 rtl/icache/dmi_ic_beat_buf.v rtl/icache/dmi_ic_plru.v rtl/icache/dmi_ic_mark.v rtl/icache/dmi_ic_events.v rtl/icache/dmi_event_backlog.v rtl/icache/dmi_pf_buffer.v rtl/icache/dmi_miss_victim.v rtl/icache/dmi_miss_convert.v rtl/icache/dmi_miss_move.v rtl/icache/dmi_miss_origin.v rtl/icache/dmi_miss_uncached.v rtl/icache/dmi_miss_ar.v rtl/icache/dmi_miss_mshr.v rtl/icache/dmi_miss_alloc.v rtl/icache/dmi_miss_beat.v rtl/icache/dmi_miss.v rtl/icache/dmi_ic_refill.v --top dmi_ic_refill --blackboxed-module dmi_miss_mshr --blackboxed-module dmi_miss_alloc --blackboxed-module dmi_miss_beat --blackboxed-module dmi_miss_move --blackboxed-module dmi_pf_buffer --blackboxed-module dmi_ic_events
prep -top dmi_ic_refill
flatten
expose -evert-dff -evert t:*
opt_clean -purge
rename -hide w:* i:* o:* %u %d

[gate]
read_slang -DSYNTHESIS -I rtl/include -G MSHR_COUNT=4 -G PF_MSHR_CAP=2 -G IDX_W=2 rtl/icache/dmi_ic_beat_buf.v rtl/icache/dmi_ic_plru.v rtl/icache/dmi_ic_mark.v rtl/icache/dmi_ic_events.v rtl/icache/dmi_event_backlog.v rtl/icache/dmi_pf_buffer.v rtl/icache/dmi_miss_victim.v rtl/icache/dmi_miss_convert.v rtl/icache/dmi_miss_move.v rtl/icache/dmi_miss_origin.v rtl/icache/dmi_miss_uncached.v rtl/icache/dmi_miss_ar.v rtl/icache/dmi_miss_mshr.v rtl/icache/dmi_miss_alloc.v rtl/icache/dmi_miss_beat.v build/mutants/M49/rtl/icache/dmi_miss.v rtl/icache/dmi_ic_refill.v --top dmi_ic_refill --blackboxed-module dmi_miss_mshr --blackboxed-module dmi_miss_alloc --blackboxed-module dmi_miss_beat --blackboxed-module dmi_miss_move --blackboxed-module dmi_pf_buffer --blackboxed-module dmi_ic_events
prep -top dmi_ic_refill
flatten
expose -evert-dff -evert t:*
opt_clean -purge
rename -hide w:* i:* o:* %u %d

[collect *]
group *

[strategy sat]
use sat
depth 1
