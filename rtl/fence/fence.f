rtl/fence/dmi_event_counter.v
rtl/fence/dmi_fence_mon.v
