rtl/wdma/gv_wdma.sv
