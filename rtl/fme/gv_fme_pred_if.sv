interface gv_fme_pred_if;
  import gv_pkg::*;
  import gv_fme_pkg::*;

  // one 16-sample word of a prediction buffer, one cycle after the request
  logic                      rd_valid;
  logic                      rd_buf;
  logic [PredWordW-1:0]      rd_word;
  logic [         15:0][7:0] rd_data;
  logic                      release_buf;

  modport reader(output rd_valid, output rd_buf, output rd_word, input rd_data, output release_buf);
  modport buffer(input rd_valid, input rd_buf, input rd_word, output rd_data, input release_buf);
  modport mon(input rd_valid, input rd_buf, input rd_word, input rd_data, input release_buf);
endinterface
