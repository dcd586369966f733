[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I. dmi_defs.vh dmi_ram_1r1w.v dmi_ftq.v dmi_ftq_shadow.sv dmi_ftq_props.sv ftq_formal.sv --top ftq_formal
prep -top ftq_formal

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/include/dmi_block_end.vh
../../../rtl/common/dmi_ram_1r1w.v
../../../rtl/ftq/dmi_ftq.v
../../../dv/checkers/dmi_ftq_shadow.sv
../../../dv/formal/ftq/dmi_ftq_props.sv
../../../dv/formal/ftq/ftq_formal.sv
