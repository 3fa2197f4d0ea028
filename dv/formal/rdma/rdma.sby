[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -f rtl/common/common.f -f rtl/rdma/rdma.f dv/formal/rdma/gv_rdma_formal.sv --top gv_rdma_formal
prep -flatten -top gv_rdma_formal
opt_clean

[files]
rtl/common rtl/common
rtl/rdma rtl/rdma
dv/formal/rdma/gv_rdma_formal.sv dv/formal/rdma/gv_rdma_formal.sv
