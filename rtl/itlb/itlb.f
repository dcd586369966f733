rtl/itlb/dmi_pmp_check.v
rtl/itlb/dmi_pma_check.v
rtl/itlb/dmi_itlb.v
