rtl/rdma/gv_rdma_client.sv
rtl/rdma/gv_rdma.sv
