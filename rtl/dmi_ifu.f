+incdir+rtl/include
-f rtl/common/common.f
-f rtl/itlb/itlb.f
-f rtl/bpu/bpu.f
-f rtl/ftq/ftq.f
-f rtl/icache/icache.f
-f rtl/prefetch/prefetch.f
-f rtl/deliver/deliver.f
-f rtl/fence/fence.f
rtl/top/dmi_ifu.v
