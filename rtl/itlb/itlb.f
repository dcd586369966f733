rtl/itlb/dmi_pmp_check.v
rtl/itlb/dmi_pma_check.v
rtl/itlb/dmi_itlb_lookup.v
rtl/itlb/dmi_itlb.v
