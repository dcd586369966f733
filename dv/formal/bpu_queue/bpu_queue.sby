[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -I. dmi_ram_1r1w.v dmi_bpu_hash.v dmi_bpu_queue.v dmi_bpu_tage_train.v dmi_ittage_train.v dmi_bpu_train.v bpu_queue_harness.sv --top bpu_queue_harness
prep -top bpu_queue_harness

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/common/dmi_ram_1r1w.v
../../../rtl/bpu/dmi_bpu_hash.v
../../../rtl/bpu/dmi_bpu_queue.v
../../../rtl/bpu/dmi_bpu_tage_train.v
../../../rtl/bpu/dmi_ittage_train.v
../../../rtl/bpu/dmi_bpu_train.v
bpu_queue_harness.sv
