rtl/bpu/dmi_bpu_hash.v
rtl/bpu/dmi_ubtb.v
rtl/bpu/dmi_bpu_table.v
rtl/bpu/dmi_bpu_queue.v
rtl/bpu/dmi_bpu_fold.v
rtl/bpu/dmi_bpu_hist.v
rtl/bpu/dmi_bpu_tage.v
rtl/bpu/dmi_bpu_tage_train.v
rtl/bpu/dmi_ras.v
rtl/bpu/dmi_ittage.v
rtl/bpu/dmi_ittage_train.v
rtl/bpu/dmi_bpu_train.v
rtl/bpu/dmi_bpu_p2.v
rtl/bpu/dmi_bpu_p1.v
rtl/bpu/dmi_bpu_recover.v
rtl/bpu/dmi_bpu_p3.v
rtl/bpu/dmi_bpu_tables.v
rtl/bpu/dmi_bpu.v
