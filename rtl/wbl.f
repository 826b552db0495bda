+incdir+rtl/include
-f rtl/lib/lib.f
-f rtl/ctrl/ctrl.f
-f rtl/amo/amo.f
-f rtl/l1/l1.f
-f rtl/xbar/xbar.f
-f rtl/l2mem/l2mem.f
-f rtl/slice/slice.f
rtl/top/wbl_probe_router.v
rtl/top/wbl_top.v
