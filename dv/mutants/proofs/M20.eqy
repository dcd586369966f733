[gold]
read_slang -DSYNTHESIS -I rtl/include rtl/common/dmi_ram_1rw.v rtl/common/dmi_ram_1r1w.v rtl/bpu/dmi_bpu_hash.v rtl/bpu/dmi_ubtb.v rtl/bpu/dmi_bpu_table.v rtl/bpu/dmi_ras.v rtl/bpu/dmi_bpu_train.v rtl/bpu/dmi_bpu.v --top dmi_bpu --blackboxed-module dmi_ubtb --blackboxed-module dmi_bpu_table --blackboxed-module dmi_ram_1r1w --blackboxed-module dmi_ras --blackboxed-module dmi_bpu_train
prep -top dmi_bpu
expose -evert-dff -evert t:*
select -set reach w:g_way_exit*.target %co* o:* %i
select -assert-none @reach o:u_bim.* %i
delete -port o:* @reach %d
opt_clean -purge
rename -hide w:* i:* o:* %u %d

[gate]
read_slang -DSYNTHESIS -I rtl/include rtl/common/dmi_ram_1rw.v rtl/common/dmi_ram_1r1w.v rtl/bpu/dmi_bpu_hash.v rtl/bpu/dmi_ubtb.v rtl/bpu/dmi_bpu_table.v rtl/bpu/dmi_ras.v rtl/bpu/dmi_bpu_train.v build/mutants/M20/rtl/bpu/dmi_bpu.v --top dmi_bpu --blackboxed-module dmi_ubtb --blackboxed-module dmi_bpu_table --blackboxed-module dmi_ram_1r1w --blackboxed-module dmi_ras --blackboxed-module dmi_bpu_train
prep -top dmi_bpu
expose -evert-dff -evert t:*
select -set reach w:g_way_exit*.target %co* o:* %i
select -assert-none @reach o:u_bim.* %i
delete -port o:* @reach %d
opt_clean -purge
rename -hide w:* i:* o:* %u %d

[strategy sat]
use sat
depth 1

[collect *]
group *
