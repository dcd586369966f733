rtl/prefetch/dmi_pf_lead.v
rtl/prefetch/dmi_pf_hint.v
rtl/prefetch/dmi_prefetch.v
