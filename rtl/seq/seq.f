rtl/seq/gv_seq.sv
