rtl/icache/dmi_icache.v
