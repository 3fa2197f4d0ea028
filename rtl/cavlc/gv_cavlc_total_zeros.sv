module gv_cavlc_total_zeros (
    input  logic       chroma_dc,
    input  logic [3:0] total_coeff,
    input  logic [3:0] total_zeros,
    output logic [3:0] len,
    output logic [8:0] bits
);

  logic [3:0] tc;
  logic [3:0] tz;

  logic [3:0] len_4x4;
  logic [8:0] bits_4x4;
  logic [3:0] len_dc;
  logic [8:0] bits_dc;

  assign tc = total_coeff;
  assign tz = total_zeros;

  // 4x4 blocks, indexed by total_coeff and total_zeros
  always_comb begin
    case ({
      tc, tz
    })
      {4'd1, 4'd0} : {len_4x4, bits_4x4} = {4'd1, 9'd1};
      {4'd1, 4'd1} : {len_4x4, bits_4x4} = {4'd3, 9'd3};
      {4'd1, 4'd2} : {len_4x4, bits_4x4} = {4'd3, 9'd2};
      {4'd1, 4'd3} : {len_4x4, bits_4x4} = {4'd4, 9'd3};
      {4'd1, 4'd4} : {len_4x4, bits_4x4} = {4'd4, 9'd2};
      {4'd1, 4'd5} : {len_4x4, bits_4x4} = {4'd5, 9'd3};
      {4'd1, 4'd6} : {len_4x4, bits_4x4} = {4'd5, 9'd2};
      {4'd1, 4'd7} : {len_4x4, bits_4x4} = {4'd6, 9'd3};
      {4'd1, 4'd8} : {len_4x4, bits_4x4} = {4'd6, 9'd2};
      {4'd1, 4'd9} : {len_4x4, bits_4x4} = {4'd7, 9'd3};
      {4'd1, 4'd10} : {len_4x4, bits_4x4} = {4'd7, 9'd2};
      {4'd1, 4'd11} : {len_4x4, bits_4x4} = {4'd8, 9'd3};
      {4'd1, 4'd12} : {len_4x4, bits_4x4} = {4'd8, 9'd2};
      {4'd1, 4'd13} : {len_4x4, bits_4x4} = {4'd9, 9'd3};
      {4'd1, 4'd14} : {len_4x4, bits_4x4} = {4'd9, 9'd2};
      {4'd1, 4'd15} : {len_4x4, bits_4x4} = {4'd9, 9'd1};
      {4'd2, 4'd0} : {len_4x4, bits_4x4} = {4'd3, 9'd7};
      {4'd2, 4'd1} : {len_4x4, bits_4x4} = {4'd3, 9'd6};
      {4'd2, 4'd2} : {len_4x4, bits_4x4} = {4'd3, 9'd5};
      {4'd2, 4'd3} : {len_4x4, bits_4x4} = {4'd3, 9'd4};
      {4'd2, 4'd4} : {len_4x4, bits_4x4} = {4'd3, 9'd3};
      {4'd2, 4'd5} : {len_4x4, bits_4x4} = {4'd4, 9'd5};
      {4'd2, 4'd6} : {len_4x4, bits_4x4} = {4'd4, 9'd4};
      {4'd2, 4'd7} : {len_4x4, bits_4x4} = {4'd4, 9'd3};
      {4'd2, 4'd8} : {len_4x4, bits_4x4} = {4'd4, 9'd2};
      {4'd2, 4'd9} : {len_4x4, bits_4x4} = {4'd5, 9'd3};
      {4'd2, 4'd10} : {len_4x4, bits_4x4} = {4'd5, 9'd2};
      {4'd2, 4'd11} : {len_4x4, bits_4x4} = {4'd6, 9'd3};
      {4'd2, 4'd12} : {len_4x4, bits_4x4} = {4'd6, 9'd2};
      {4'd2, 4'd13} : {len_4x4, bits_4x4} = {4'd6, 9'd1};
      {4'd2, 4'd14} : {len_4x4, bits_4x4} = {4'd6, 9'd0};
      {4'd3, 4'd0} : {len_4x4, bits_4x4} = {4'd4, 9'd5};
      {4'd3, 4'd1} : {len_4x4, bits_4x4} = {4'd3, 9'd7};
      {4'd3, 4'd2} : {len_4x4, bits_4x4} = {4'd3, 9'd6};
      {4'd3, 4'd3} : {len_4x4, bits_4x4} = {4'd3, 9'd5};
      {4'd3, 4'd4} : {len_4x4, bits_4x4} = {4'd4, 9'd4};
      {4'd3, 4'd5} : {len_4x4, bits_4x4} = {4'd4, 9'd3};
      {4'd3, 4'd6} : {len_4x4, bits_4x4} = {4'd3, 9'd4};
      {4'd3, 4'd7} : {len_4x4, bits_4x4} = {4'd3, 9'd3};
      {4'd3, 4'd8} : {len_4x4, bits_4x4} = {4'd4, 9'd2};
      {4'd3, 4'd9} : {len_4x4, bits_4x4} = {4'd5, 9'd3};
      {4'd3, 4'd10} : {len_4x4, bits_4x4} = {4'd5, 9'd2};
      {4'd3, 4'd11} : {len_4x4, bits_4x4} = {4'd6, 9'd1};
      {4'd3, 4'd12} : {len_4x4, bits_4x4} = {4'd5, 9'd1};
      {4'd3, 4'd13} : {len_4x4, bits_4x4} = {4'd6, 9'd0};
      {4'd4, 4'd0} : {len_4x4, bits_4x4} = {4'd5, 9'd3};
      {4'd4, 4'd1} : {len_4x4, bits_4x4} = {4'd3, 9'd7};
      {4'd4, 4'd2} : {len_4x4, bits_4x4} = {4'd4, 9'd5};
      {4'd4, 4'd3} : {len_4x4, bits_4x4} = {4'd4, 9'd4};
      {4'd4, 4'd4} : {len_4x4, bits_4x4} = {4'd3, 9'd6};
      {4'd4, 4'd5} : {len_4x4, bits_4x4} = {4'd3, 9'd5};
      {4'd4, 4'd6} : {len_4x4, bits_4x4} = {4'd3, 9'd4};
      {4'd4, 4'd7} : {len_4x4, bits_4x4} = {4'd4, 9'd3};
      {4'd4, 4'd8} : {len_4x4, bits_4x4} = {4'd3, 9'd3};
      {4'd4, 4'd9} : {len_4x4, bits_4x4} = {4'd4, 9'd2};
      {4'd4, 4'd10} : {len_4x4, bits_4x4} = {4'd5, 9'd2};
      {4'd4, 4'd11} : {len_4x4, bits_4x4} = {4'd5, 9'd1};
      {4'd4, 4'd12} : {len_4x4, bits_4x4} = {4'd5, 9'd0};
      {4'd5, 4'd0} : {len_4x4, bits_4x4} = {4'd4, 9'd5};
      {4'd5, 4'd1} : {len_4x4, bits_4x4} = {4'd4, 9'd4};
      {4'd5, 4'd2} : {len_4x4, bits_4x4} = {4'd4, 9'd3};
      {4'd5, 4'd3} : {len_4x4, bits_4x4} = {4'd3, 9'd7};
      {4'd5, 4'd4} : {len_4x4, bits_4x4} = {4'd3, 9'd6};
      {4'd5, 4'd5} : {len_4x4, bits_4x4} = {4'd3, 9'd5};
      {4'd5, 4'd6} : {len_4x4, bits_4x4} = {4'd3, 9'd4};
      {4'd5, 4'd7} : {len_4x4, bits_4x4} = {4'd3, 9'd3};
      {4'd5, 4'd8} : {len_4x4, bits_4x4} = {4'd4, 9'd2};
      {4'd5, 4'd9} : {len_4x4, bits_4x4} = {4'd5, 9'd1};
      {4'd5, 4'd10} : {len_4x4, bits_4x4} = {4'd4, 9'd1};
      {4'd5, 4'd11} : {len_4x4, bits_4x4} = {4'd5, 9'd0};
      {4'd6, 4'd0} : {len_4x4, bits_4x4} = {4'd6, 9'd1};
      {4'd6, 4'd1} : {len_4x4, bits_4x4} = {4'd5, 9'd1};
      {4'd6, 4'd2} : {len_4x4, bits_4x4} = {4'd3, 9'd7};
      {4'd6, 4'd3} : {len_4x4, bits_4x4} = {4'd3, 9'd6};
      {4'd6, 4'd4} : {len_4x4, bits_4x4} = {4'd3, 9'd5};
      {4'd6, 4'd5} : {len_4x4, bits_4x4} = {4'd3, 9'd4};
      {4'd6, 4'd6} : {len_4x4, bits_4x4} = {4'd3, 9'd3};
      {4'd6, 4'd7} : {len_4x4, bits_4x4} = {4'd3, 9'd2};
      {4'd6, 4'd8} : {len_4x4, bits_4x4} = {4'd4, 9'd1};
      {4'd6, 4'd9} : {len_4x4, bits_4x4} = {4'd3, 9'd1};
      {4'd6, 4'd10} : {len_4x4, bits_4x4} = {4'd6, 9'd0};
      {4'd7, 4'd0} : {len_4x4, bits_4x4} = {4'd6, 9'd1};
      {4'd7, 4'd1} : {len_4x4, bits_4x4} = {4'd5, 9'd1};
      {4'd7, 4'd2} : {len_4x4, bits_4x4} = {4'd3, 9'd5};
      {4'd7, 4'd3} : {len_4x4, bits_4x4} = {4'd3, 9'd4};
      {4'd7, 4'd4} : {len_4x4, bits_4x4} = {4'd3, 9'd3};
      {4'd7, 4'd5} : {len_4x4, bits_4x4} = {4'd2, 9'd3};
      {4'd7, 4'd6} : {len_4x4, bits_4x4} = {4'd3, 9'd2};
      {4'd7, 4'd7} : {len_4x4, bits_4x4} = {4'd4, 9'd1};
      {4'd7, 4'd8} : {len_4x4, bits_4x4} = {4'd3, 9'd1};
      {4'd7, 4'd9} : {len_4x4, bits_4x4} = {4'd6, 9'd0};
      {4'd8, 4'd0} : {len_4x4, bits_4x4} = {4'd6, 9'd1};
      {4'd8, 4'd1} : {len_4x4, bits_4x4} = {4'd4, 9'd1};
      {4'd8, 4'd2} : {len_4x4, bits_4x4} = {4'd5, 9'd1};
      {4'd8, 4'd3} : {len_4x4, bits_4x4} = {4'd3, 9'd3};
      {4'd8, 4'd4} : {len_4x4, bits_4x4} = {4'd2, 9'd3};
      {4'd8, 4'd5} : {len_4x4, bits_4x4} = {4'd2, 9'd2};
      {4'd8, 4'd6} : {len_4x4, bits_4x4} = {4'd3, 9'd2};
      {4'd8, 4'd7} : {len_4x4, bits_4x4} = {4'd3, 9'd1};
      {4'd8, 4'd8} : {len_4x4, bits_4x4} = {4'd6, 9'd0};
      {4'd9, 4'd0} : {len_4x4, bits_4x4} = {4'd6, 9'd1};
      {4'd9, 4'd1} : {len_4x4, bits_4x4} = {4'd6, 9'd0};
      {4'd9, 4'd2} : {len_4x4, bits_4x4} = {4'd4, 9'd1};
      {4'd9, 4'd3} : {len_4x4, bits_4x4} = {4'd2, 9'd3};
      {4'd9, 4'd4} : {len_4x4, bits_4x4} = {4'd2, 9'd2};
      {4'd9, 4'd5} : {len_4x4, bits_4x4} = {4'd3, 9'd1};
      {4'd9, 4'd6} : {len_4x4, bits_4x4} = {4'd2, 9'd1};
      {4'd9, 4'd7} : {len_4x4, bits_4x4} = {4'd5, 9'd1};
      {4'd10, 4'd0} : {len_4x4, bits_4x4} = {4'd5, 9'd1};
      {4'd10, 4'd1} : {len_4x4, bits_4x4} = {4'd5, 9'd0};
      {4'd10, 4'd2} : {len_4x4, bits_4x4} = {4'd3, 9'd1};
      {4'd10, 4'd3} : {len_4x4, bits_4x4} = {4'd2, 9'd3};
      {4'd10, 4'd4} : {len_4x4, bits_4x4} = {4'd2, 9'd2};
      {4'd10, 4'd5} : {len_4x4, bits_4x4} = {4'd2, 9'd1};
      {4'd10, 4'd6} : {len_4x4, bits_4x4} = {4'd4, 9'd1};
      {4'd11, 4'd0} : {len_4x4, bits_4x4} = {4'd4, 9'd0};
      {4'd11, 4'd1} : {len_4x4, bits_4x4} = {4'd4, 9'd1};
      {4'd11, 4'd2} : {len_4x4, bits_4x4} = {4'd3, 9'd1};
      {4'd11, 4'd3} : {len_4x4, bits_4x4} = {4'd3, 9'd2};
      {4'd11, 4'd4} : {len_4x4, bits_4x4} = {4'd1, 9'd1};
      {4'd11, 4'd5} : {len_4x4, bits_4x4} = {4'd3, 9'd3};
      {4'd12, 4'd0} : {len_4x4, bits_4x4} = {4'd4, 9'd0};
      {4'd12, 4'd1} : {len_4x4, bits_4x4} = {4'd4, 9'd1};
      {4'd12, 4'd2} : {len_4x4, bits_4x4} = {4'd2, 9'd1};
      {4'd12, 4'd3} : {len_4x4, bits_4x4} = {4'd1, 9'd1};
      {4'd12, 4'd4} : {len_4x4, bits_4x4} = {4'd3, 9'd1};
      {4'd13, 4'd0} : {len_4x4, bits_4x4} = {4'd3, 9'd0};
      {4'd13, 4'd1} : {len_4x4, bits_4x4} = {4'd3, 9'd1};
      {4'd13, 4'd2} : {len_4x4, bits_4x4} = {4'd1, 9'd1};
      {4'd13, 4'd3} : {len_4x4, bits_4x4} = {4'd2, 9'd1};
      {4'd14, 4'd0} : {len_4x4, bits_4x4} = {4'd2, 9'd0};
      {4'd14, 4'd1} : {len_4x4, bits_4x4} = {4'd2, 9'd1};
      {4'd14, 4'd2} : {len_4x4, bits_4x4} = {4'd1, 9'd1};
      {4'd15, 4'd0} : {len_4x4, bits_4x4} = {4'd1, 9'd0};
      {4'd15, 4'd1} : {len_4x4, bits_4x4} = {4'd1, 9'd1};
      default: {len_4x4, bits_4x4} = '0;
    endcase
  end

  // chroma DC of 4:2:0
  always_comb begin
    case ({
      tc, tz
    })
      {4'd1, 4'd0} : {len_dc, bits_dc} = {4'd1, 9'd1};
      {4'd1, 4'd1} : {len_dc, bits_dc} = {4'd2, 9'd1};
      {4'd1, 4'd2} : {len_dc, bits_dc} = {4'd3, 9'd1};
      {4'd1, 4'd3} : {len_dc, bits_dc} = {4'd3, 9'd0};
      {4'd2, 4'd0} : {len_dc, bits_dc} = {4'd1, 9'd1};
      {4'd2, 4'd1} : {len_dc, bits_dc} = {4'd2, 9'd1};
      {4'd2, 4'd2} : {len_dc, bits_dc} = {4'd2, 9'd0};
      {4'd3, 4'd0} : {len_dc, bits_dc} = {4'd1, 9'd1};
      {4'd3, 4'd1} : {len_dc, bits_dc} = {4'd1, 9'd0};
      default: {len_dc, bits_dc} = '0;
    endcase
  end

  assign len  = chroma_dc ? len_dc : len_4x4;
  assign bits = chroma_dc ? bits_dc : bits_4x4;

endmodule
