rtl/icache/dmi_ic_plru.v
rtl/icache/dmi_ic_valid.v
rtl/icache/dmi_ic_mark.v
rtl/icache/dmi_event_backlog.v
rtl/icache/dmi_ic_beat_buf.v
rtl/icache/dmi_ic_data.v
rtl/icache/dmi_ic_tags.v
rtl/icache/dmi_pf_buffer.v
rtl/icache/dmi_miss_victim.v
rtl/icache/dmi_miss_convert.v
rtl/icache/dmi_miss_move.v
rtl/icache/dmi_miss_origin.v
rtl/icache/dmi_miss_uncached.v
rtl/icache/dmi_miss_ar.v
rtl/icache/dmi_miss_mshr.v
rtl/icache/dmi_miss_alloc.v
rtl/icache/dmi_miss_beat.v
rtl/icache/dmi_miss.v
rtl/icache/dmi_ic_fetch_buf.v
rtl/icache/dmi_ic_park.v
rtl/icache/dmi_ic_window.v
rtl/icache/dmi_ic_events.v
rtl/icache/dmi_ic_arrays.v
rtl/icache/dmi_ic_pipe.v
rtl/icache/dmi_ic_f2.v
rtl/icache/dmi_ic_refill.v
rtl/icache/dmi_icache.v
