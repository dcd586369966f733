rtl/deliver/dmi_rvc_expand.v
rtl/deliver/dmi_predecode.v
rtl/deliver/dmi_item_list.v
rtl/deliver/dmi_d1.v
rtl/deliver/dmi_d2_exit.v
rtl/deliver/dmi_d2_lanes.v
rtl/deliver/dmi_d2.v
rtl/deliver/dmi_ibuf.v
rtl/deliver/dmi_deliver.v
