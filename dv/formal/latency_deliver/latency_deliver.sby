[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I. dmi_defs.vh dmi_rvc_expand.v dmi_predecode.v dmi_item_list.v dmi_d1.v dmi_d2_exit.v dmi_d2_lanes.v dmi_d2.v dmi_ibuf.v dmi_deliver.v latency_deliver_formal.sv --top latency_deliver_formal
prep -top latency_deliver_formal
setundef -undriven -anyseq

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/include/dmi_ftq_age.vh
../../../rtl/deliver/dmi_rvc_expand.v
../../../rtl/deliver/dmi_predecode.v
../../../rtl/deliver/dmi_item_list.v
../../../rtl/deliver/dmi_d1.v
../../../rtl/deliver/dmi_d2_exit.v
../../../rtl/deliver/dmi_d2_lanes.v
../../../rtl/deliver/dmi_d2.v
../../../rtl/deliver/dmi_ibuf.v
../../../rtl/deliver/dmi_deliver.v
latency_deliver_formal.sv
