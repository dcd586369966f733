rtl/ftq/dmi_ftq.v
