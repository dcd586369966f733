rtl/common/dmi_ram_1rw.v
rtl/common/dmi_ram_1r1w.v
