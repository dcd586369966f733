rtl/bpu/dmi_bpu.v
