[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. -DFORMAL ibuf_formal.sv dmi_ibuf.v --top ibuf_formal
prep -top ibuf_formal
memory_map
opt -fast

[files]
../../../rtl/include/dmi_defs.vh
../../../rtl/deliver/dmi_ibuf.v
ibuf_formal.sv
