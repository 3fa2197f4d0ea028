-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/rdma/rdma.f
-f rtl/wdma/wdma.f
rtl/top/gv_venc_top.sv
