rtl/pkg/stn_pkg.sv
-f rtl/prim/prim.f
-f rtl/csr/csr.f
-f rtl/dma/dma.f
-f rtl/ratedm/ratedm.f
-f rtl/qpp/qpp.f
-f rtl/enc/enc.f
-f rtl/llrmem/llrmem.f
-f rtl/esd/esd.f
-f rtl/siso/siso.f
-f rtl/stop/stop.f
-f rtl/sched/sched.f
rtl/top/stn_top.sv
