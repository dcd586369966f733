[gold]
read_slang -DSYNTHESIS -I rtl/include rtl/common/dmi_ram_1rw.v rtl/common/dmi_ram_1r1w.v rtl/bpu/dmi_bpu_hash.v rtl/bpu/dmi_ubtb.v rtl/bpu/dmi_bpu_table.v rtl/bpu/dmi_ras.v rtl/bpu/dmi_bpu_train.v rtl/bpu/dmi_bpu.v --top dmi_bpu
prep -top dmi_bpu
flatten

[gate]
read_slang -DSYNTHESIS -I rtl/include rtl/common/dmi_ram_1rw.v rtl/common/dmi_ram_1r1w.v rtl/bpu/dmi_bpu_hash.v rtl/bpu/dmi_ubtb.v rtl/bpu/dmi_bpu_table.v rtl/bpu/dmi_ras.v rtl/bpu/dmi_bpu_train.v build/mutants/M20/rtl/bpu/dmi_bpu.v --top dmi_bpu
prep -top dmi_bpu
flatten

[match dmi_bpu]
gold-nomatch g_way_exit*target
gate-nomatch g_way_exit*target
gold-nomatch way_target*
gate-nomatch way_target*
gold-nomatch p2_target
gate-nomatch p2_target

[strategy sat]
use sat
depth 5
