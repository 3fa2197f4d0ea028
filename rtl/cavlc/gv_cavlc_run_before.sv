module gv_cavlc_run_before
  import gv_cavlc_pkg::*;
(
    input  logic [RunW-1:0] zeros_left,
    input  logic [RunW-1:0] run,
    output logic [     3:0] len,
    output logic [    10:0] bits
);

  logic [2:0] zl;

  // every zeros_left above 6 shares one table
  assign zl = (zeros_left > 4'd6) ? 3'd7 : zeros_left[2:0];

  always_comb begin
    case ({
      zl, run
    })
      {3'd1, 4'd0} : {len, bits} = {4'd1, 11'd1};
      {3'd1, 4'd1} : {len, bits} = {4'd1, 11'd0};
      {3'd2, 4'd0} : {len, bits} = {4'd1, 11'd1};
      {3'd2, 4'd1} : {len, bits} = {4'd2, 11'd1};
      {3'd2, 4'd2} : {len, bits} = {4'd2, 11'd0};
      {3'd3, 4'd0} : {len, bits} = {4'd2, 11'd3};
      {3'd3, 4'd1} : {len, bits} = {4'd2, 11'd2};
      {3'd3, 4'd2} : {len, bits} = {4'd2, 11'd1};
      {3'd3, 4'd3} : {len, bits} = {4'd2, 11'd0};
      {3'd4, 4'd0} : {len, bits} = {4'd2, 11'd3};
      {3'd4, 4'd1} : {len, bits} = {4'd2, 11'd2};
      {3'd4, 4'd2} : {len, bits} = {4'd2, 11'd1};
      {3'd4, 4'd3} : {len, bits} = {4'd3, 11'd1};
      {3'd4, 4'd4} : {len, bits} = {4'd3, 11'd0};
      {3'd5, 4'd0} : {len, bits} = {4'd2, 11'd3};
      {3'd5, 4'd1} : {len, bits} = {4'd2, 11'd2};
      {3'd5, 4'd2} : {len, bits} = {4'd3, 11'd3};
      {3'd5, 4'd3} : {len, bits} = {4'd3, 11'd2};
      {3'd5, 4'd4} : {len, bits} = {4'd3, 11'd1};
      {3'd5, 4'd5} : {len, bits} = {4'd3, 11'd0};
      {3'd6, 4'd0} : {len, bits} = {4'd2, 11'd3};
      {3'd6, 4'd1} : {len, bits} = {4'd3, 11'd0};
      {3'd6, 4'd2} : {len, bits} = {4'd3, 11'd1};
      {3'd6, 4'd3} : {len, bits} = {4'd3, 11'd3};
      {3'd6, 4'd4} : {len, bits} = {4'd3, 11'd2};
      {3'd6, 4'd5} : {len, bits} = {4'd3, 11'd5};
      {3'd6, 4'd6} : {len, bits} = {4'd3, 11'd4};
      {3'd7, 4'd0} : {len, bits} = {4'd3, 11'd7};
      {3'd7, 4'd1} : {len, bits} = {4'd3, 11'd6};
      {3'd7, 4'd2} : {len, bits} = {4'd3, 11'd5};
      {3'd7, 4'd3} : {len, bits} = {4'd3, 11'd4};
      {3'd7, 4'd4} : {len, bits} = {4'd3, 11'd3};
      {3'd7, 4'd5} : {len, bits} = {4'd3, 11'd2};
      {3'd7, 4'd6} : {len, bits} = {4'd3, 11'd1};
      {3'd7, 4'd7} : {len, bits} = {4'd4, 11'd1};
      {3'd7, 4'd8} : {len, bits} = {4'd5, 11'd1};
      {3'd7, 4'd9} : {len, bits} = {4'd6, 11'd1};
      {3'd7, 4'd10} : {len, bits} = {4'd7, 11'd1};
      {3'd7, 4'd11} : {len, bits} = {4'd8, 11'd1};
      {3'd7, 4'd12} : {len, bits} = {4'd9, 11'd1};
      {3'd7, 4'd13} : {len, bits} = {4'd10, 11'd1};
      {3'd7, 4'd14} : {len, bits} = {4'd11, 11'd1};
      default: {len, bits} = '0;
    endcase
  end

endmodule
