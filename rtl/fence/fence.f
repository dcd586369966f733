rtl/fence/dmi_fence_mon.v
