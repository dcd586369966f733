rtl/deliver/dmi_deliver.v
