[gold]
read_slang -DSYNTHESIS -I rtl/include rtl/common/dmi_ram_1r1w.v rtl/bpu/dmi_bpu_hash.v rtl/bpu/dmi_bpu_train.v --top dmi_bpu_train
prep -top dmi_bpu_train
flatten

[gate]
read_slang -DSYNTHESIS -I rtl/include rtl/common/dmi_ram_1r1w.v rtl/bpu/dmi_bpu_hash.v build/mutants/M18/rtl/bpu/dmi_bpu_train.v --top dmi_bpu_train
prep -top dmi_bpu_train
flatten

[match dmi_bpu_train]
gold-nomatch slot_target
gate-nomatch slot_target
gold-nomatch slot_upper
gate-nomatch slot_upper
gold-nomatch slot_code
gate-nomatch slot_code
gold-nomatch slot_has_target
gate-nomatch slot_has_target

[strategy sat]
use sat
depth 5
