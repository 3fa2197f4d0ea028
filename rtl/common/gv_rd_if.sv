interface gv_rd_if;
  import gv_pkg::*;

  logic                      req_valid;
  logic                      req_ready;
  gv_rd_req_t                req;
  logic                      data_valid;
  logic       [AxiDataW-1:0] data;
  logic                      data_bad;
  logic                      data_last;
  logic       [  RdTagW-1:0] data_tag;
  logic                      flush;
  logic                      flush_done;

  modport client(
      output req_valid,
      input req_ready,
      output req,
      input data_valid,
      input data,
      input data_bad,
      input data_last,
      input data_tag,
      output flush,
      input flush_done
  );

  modport dma(
      input req_valid,
      output req_ready,
      input req,
      output data_valid,
      output data,
      output data_bad,
      output data_last,
      output data_tag,
      input flush,
      output flush_done
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req,
      input data_valid,
      input data,
      input data_bad,
      input data_last,
      input data_tag,
      input flush,
      input flush_done
  );
endinterface
