+incdir+rtl/include
-f rtl/common.f
-f rtl/fetch.f
-f rtl/issue.f
-f rtl/pipe.f
-f rtl/exec.f
-f rtl/lsu.f
-f rtl/bus.f
rtl/top/dkd_top.v
