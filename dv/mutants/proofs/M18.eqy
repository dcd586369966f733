[gold]
read_slang -DSYNTHESIS -I rtl/include rtl/common/dmi_ram_1r1w.v rtl/bpu/dmi_bpu_hash.v rtl/bpu/dmi_bpu_train.v --top dmi_bpu_train --blackboxed-module dmi_ram_1r1w
prep -top dmi_bpu_train
expose -evert-dff -evert t:*
select -set reach w:*slot_target* %co* o:* %i
delete -port o:* @reach %d
opt_clean -purge
rename -hide w:* i:* o:* %u %d

[gate]
read_slang -DSYNTHESIS -I rtl/include rtl/common/dmi_ram_1r1w.v rtl/bpu/dmi_bpu_hash.v build/mutants/M18/rtl/bpu/dmi_bpu_train.v --top dmi_bpu_train --blackboxed-module dmi_ram_1r1w
prep -top dmi_bpu_train
expose -evert-dff -evert t:*
select -set reach w:*slot_target* %co* o:* %i
delete -port o:* @reach %d
opt_clean -purge
rename -hide w:* i:* o:* %u %d

[collect *]
group *

[strategy sat]
use sat
depth 1
