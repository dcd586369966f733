rtl/bpu/dmi_bpu_hash.v
rtl/bpu/dmi_ubtb.v
rtl/bpu/dmi_bpu_table.v
rtl/bpu/dmi_ras.v
rtl/bpu/dmi_ittage.v
rtl/bpu/dmi_ittage_train.v
rtl/bpu/dmi_bpu_train.v
rtl/bpu/dmi_bpu.v
