+incdir+rtl/common
-f rtl/common/files.f
-f rtl/pcs/files.f
-f rtl/mac/files.f
-f rtl/host/files.f
-f rtl/ptp/files.f
-f rtl/esmc/files.f
-f rtl/tod/files.f
-f rtl/delay/files.f
-f rtl/dmtd/files.f
-f rtl/servo/files.f
-f rtl/ctrl/files.f
-f rtl/regs/files.f
-f rtl/tc/files.f
-f rtl/top/files.f
