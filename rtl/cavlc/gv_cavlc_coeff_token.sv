module gv_cavlc_coeff_token
  import gv_cavlc_pkg::*;
(
    input  token_sel_e              token_sel,
    input  logic       [CountW-1:0] total_coeff,
    input  logic       [       1:0] trailing_ones,
    output logic       [       4:0] len,
    output logic       [      15:0] bits
);

  localparam int unsigned KeyW = CountW + 2;

  logic [KeyW-1:0] key;
  logic [4:0] len_nc0;
  logic [15:0] bits_nc0;
  logic [4:0] len_nc2;
  logic [15:0] bits_nc2;
  logic [4:0] len_nc4;
  logic [15:0] bits_nc4;
  logic [4:0] len_dc;
  logic [15:0] bits_dc;
  logic [15:0] bits_nc8;

  assign key = {total_coeff, trailing_ones};

  // 0 <= nC < 2
  always_comb begin
    case (key)
      {5'd0, 2'd0} : {len_nc0, bits_nc0} = {5'd1, 16'd1};
      {5'd1, 2'd0} : {len_nc0, bits_nc0} = {5'd6, 16'd5};
      {5'd1, 2'd1} : {len_nc0, bits_nc0} = {5'd2, 16'd1};
      {5'd2, 2'd0} : {len_nc0, bits_nc0} = {5'd8, 16'd7};
      {5'd2, 2'd1} : {len_nc0, bits_nc0} = {5'd6, 16'd4};
      {5'd2, 2'd2} : {len_nc0, bits_nc0} = {5'd3, 16'd1};
      {5'd3, 2'd0} : {len_nc0, bits_nc0} = {5'd9, 16'd7};
      {5'd3, 2'd1} : {len_nc0, bits_nc0} = {5'd8, 16'd6};
      {5'd3, 2'd2} : {len_nc0, bits_nc0} = {5'd7, 16'd5};
      {5'd3, 2'd3} : {len_nc0, bits_nc0} = {5'd5, 16'd3};
      {5'd4, 2'd0} : {len_nc0, bits_nc0} = {5'd10, 16'd7};
      {5'd4, 2'd1} : {len_nc0, bits_nc0} = {5'd9, 16'd6};
      {5'd4, 2'd2} : {len_nc0, bits_nc0} = {5'd8, 16'd5};
      {5'd4, 2'd3} : {len_nc0, bits_nc0} = {5'd6, 16'd3};
      {5'd5, 2'd0} : {len_nc0, bits_nc0} = {5'd11, 16'd7};
      {5'd5, 2'd1} : {len_nc0, bits_nc0} = {5'd10, 16'd6};
      {5'd5, 2'd2} : {len_nc0, bits_nc0} = {5'd9, 16'd5};
      {5'd5, 2'd3} : {len_nc0, bits_nc0} = {5'd7, 16'd4};
      {5'd6, 2'd0} : {len_nc0, bits_nc0} = {5'd13, 16'd15};
      {5'd6, 2'd1} : {len_nc0, bits_nc0} = {5'd11, 16'd6};
      {5'd6, 2'd2} : {len_nc0, bits_nc0} = {5'd10, 16'd5};
      {5'd6, 2'd3} : {len_nc0, bits_nc0} = {5'd8, 16'd4};
      {5'd7, 2'd0} : {len_nc0, bits_nc0} = {5'd13, 16'd11};
      {5'd7, 2'd1} : {len_nc0, bits_nc0} = {5'd13, 16'd14};
      {5'd7, 2'd2} : {len_nc0, bits_nc0} = {5'd11, 16'd5};
      {5'd7, 2'd3} : {len_nc0, bits_nc0} = {5'd9, 16'd4};
      {5'd8, 2'd0} : {len_nc0, bits_nc0} = {5'd13, 16'd8};
      {5'd8, 2'd1} : {len_nc0, bits_nc0} = {5'd13, 16'd10};
      {5'd8, 2'd2} : {len_nc0, bits_nc0} = {5'd13, 16'd13};
      {5'd8, 2'd3} : {len_nc0, bits_nc0} = {5'd10, 16'd4};
      {5'd9, 2'd0} : {len_nc0, bits_nc0} = {5'd14, 16'd15};
      {5'd9, 2'd1} : {len_nc0, bits_nc0} = {5'd14, 16'd14};
      {5'd9, 2'd2} : {len_nc0, bits_nc0} = {5'd13, 16'd9};
      {5'd9, 2'd3} : {len_nc0, bits_nc0} = {5'd11, 16'd4};
      {5'd10, 2'd0} : {len_nc0, bits_nc0} = {5'd14, 16'd11};
      {5'd10, 2'd1} : {len_nc0, bits_nc0} = {5'd14, 16'd10};
      {5'd10, 2'd2} : {len_nc0, bits_nc0} = {5'd14, 16'd13};
      {5'd10, 2'd3} : {len_nc0, bits_nc0} = {5'd13, 16'd12};
      {5'd11, 2'd0} : {len_nc0, bits_nc0} = {5'd15, 16'd15};
      {5'd11, 2'd1} : {len_nc0, bits_nc0} = {5'd15, 16'd14};
      {5'd11, 2'd2} : {len_nc0, bits_nc0} = {5'd14, 16'd9};
      {5'd11, 2'd3} : {len_nc0, bits_nc0} = {5'd14, 16'd12};
      {5'd12, 2'd0} : {len_nc0, bits_nc0} = {5'd15, 16'd11};
      {5'd12, 2'd1} : {len_nc0, bits_nc0} = {5'd15, 16'd10};
      {5'd12, 2'd2} : {len_nc0, bits_nc0} = {5'd15, 16'd13};
      {5'd12, 2'd3} : {len_nc0, bits_nc0} = {5'd14, 16'd8};
      {5'd13, 2'd0} : {len_nc0, bits_nc0} = {5'd16, 16'd15};
      {5'd13, 2'd1} : {len_nc0, bits_nc0} = {5'd15, 16'd1};
      {5'd13, 2'd2} : {len_nc0, bits_nc0} = {5'd15, 16'd9};
      {5'd13, 2'd3} : {len_nc0, bits_nc0} = {5'd15, 16'd12};
      {5'd14, 2'd0} : {len_nc0, bits_nc0} = {5'd16, 16'd11};
      {5'd14, 2'd1} : {len_nc0, bits_nc0} = {5'd16, 16'd14};
      {5'd14, 2'd2} : {len_nc0, bits_nc0} = {5'd16, 16'd13};
      {5'd14, 2'd3} : {len_nc0, bits_nc0} = {5'd15, 16'd8};
      {5'd15, 2'd0} : {len_nc0, bits_nc0} = {5'd16, 16'd7};
      {5'd15, 2'd1} : {len_nc0, bits_nc0} = {5'd16, 16'd10};
      {5'd15, 2'd2} : {len_nc0, bits_nc0} = {5'd16, 16'd9};
      {5'd15, 2'd3} : {len_nc0, bits_nc0} = {5'd16, 16'd12};
      {5'd16, 2'd0} : {len_nc0, bits_nc0} = {5'd16, 16'd4};
      {5'd16, 2'd1} : {len_nc0, bits_nc0} = {5'd16, 16'd6};
      {5'd16, 2'd2} : {len_nc0, bits_nc0} = {5'd16, 16'd5};
      {5'd16, 2'd3} : {len_nc0, bits_nc0} = {5'd16, 16'd8};
      default: {len_nc0, bits_nc0} = '0;
    endcase
  end

  // 2 <= nC < 4
  always_comb begin
    case (key)
      {5'd0, 2'd0} : {len_nc2, bits_nc2} = {5'd2, 16'd3};
      {5'd1, 2'd0} : {len_nc2, bits_nc2} = {5'd6, 16'd11};
      {5'd1, 2'd1} : {len_nc2, bits_nc2} = {5'd2, 16'd2};
      {5'd2, 2'd0} : {len_nc2, bits_nc2} = {5'd6, 16'd7};
      {5'd2, 2'd1} : {len_nc2, bits_nc2} = {5'd5, 16'd7};
      {5'd2, 2'd2} : {len_nc2, bits_nc2} = {5'd3, 16'd3};
      {5'd3, 2'd0} : {len_nc2, bits_nc2} = {5'd7, 16'd7};
      {5'd3, 2'd1} : {len_nc2, bits_nc2} = {5'd6, 16'd10};
      {5'd3, 2'd2} : {len_nc2, bits_nc2} = {5'd6, 16'd9};
      {5'd3, 2'd3} : {len_nc2, bits_nc2} = {5'd4, 16'd5};
      {5'd4, 2'd0} : {len_nc2, bits_nc2} = {5'd8, 16'd7};
      {5'd4, 2'd1} : {len_nc2, bits_nc2} = {5'd6, 16'd6};
      {5'd4, 2'd2} : {len_nc2, bits_nc2} = {5'd6, 16'd5};
      {5'd4, 2'd3} : {len_nc2, bits_nc2} = {5'd4, 16'd4};
      {5'd5, 2'd0} : {len_nc2, bits_nc2} = {5'd8, 16'd4};
      {5'd5, 2'd1} : {len_nc2, bits_nc2} = {5'd7, 16'd6};
      {5'd5, 2'd2} : {len_nc2, bits_nc2} = {5'd7, 16'd5};
      {5'd5, 2'd3} : {len_nc2, bits_nc2} = {5'd5, 16'd6};
      {5'd6, 2'd0} : {len_nc2, bits_nc2} = {5'd9, 16'd7};
      {5'd6, 2'd1} : {len_nc2, bits_nc2} = {5'd8, 16'd6};
      {5'd6, 2'd2} : {len_nc2, bits_nc2} = {5'd8, 16'd5};
      {5'd6, 2'd3} : {len_nc2, bits_nc2} = {5'd6, 16'd8};
      {5'd7, 2'd0} : {len_nc2, bits_nc2} = {5'd11, 16'd15};
      {5'd7, 2'd1} : {len_nc2, bits_nc2} = {5'd9, 16'd6};
      {5'd7, 2'd2} : {len_nc2, bits_nc2} = {5'd9, 16'd5};
      {5'd7, 2'd3} : {len_nc2, bits_nc2} = {5'd6, 16'd4};
      {5'd8, 2'd0} : {len_nc2, bits_nc2} = {5'd11, 16'd11};
      {5'd8, 2'd1} : {len_nc2, bits_nc2} = {5'd11, 16'd14};
      {5'd8, 2'd2} : {len_nc2, bits_nc2} = {5'd11, 16'd13};
      {5'd8, 2'd3} : {len_nc2, bits_nc2} = {5'd7, 16'd4};
      {5'd9, 2'd0} : {len_nc2, bits_nc2} = {5'd12, 16'd15};
      {5'd9, 2'd1} : {len_nc2, bits_nc2} = {5'd11, 16'd10};
      {5'd9, 2'd2} : {len_nc2, bits_nc2} = {5'd11, 16'd9};
      {5'd9, 2'd3} : {len_nc2, bits_nc2} = {5'd9, 16'd4};
      {5'd10, 2'd0} : {len_nc2, bits_nc2} = {5'd12, 16'd11};
      {5'd10, 2'd1} : {len_nc2, bits_nc2} = {5'd12, 16'd14};
      {5'd10, 2'd2} : {len_nc2, bits_nc2} = {5'd12, 16'd13};
      {5'd10, 2'd3} : {len_nc2, bits_nc2} = {5'd11, 16'd12};
      {5'd11, 2'd0} : {len_nc2, bits_nc2} = {5'd12, 16'd8};
      {5'd11, 2'd1} : {len_nc2, bits_nc2} = {5'd12, 16'd10};
      {5'd11, 2'd2} : {len_nc2, bits_nc2} = {5'd12, 16'd9};
      {5'd11, 2'd3} : {len_nc2, bits_nc2} = {5'd11, 16'd8};
      {5'd12, 2'd0} : {len_nc2, bits_nc2} = {5'd13, 16'd15};
      {5'd12, 2'd1} : {len_nc2, bits_nc2} = {5'd13, 16'd14};
      {5'd12, 2'd2} : {len_nc2, bits_nc2} = {5'd13, 16'd13};
      {5'd12, 2'd3} : {len_nc2, bits_nc2} = {5'd12, 16'd12};
      {5'd13, 2'd0} : {len_nc2, bits_nc2} = {5'd13, 16'd11};
      {5'd13, 2'd1} : {len_nc2, bits_nc2} = {5'd13, 16'd10};
      {5'd13, 2'd2} : {len_nc2, bits_nc2} = {5'd13, 16'd9};
      {5'd13, 2'd3} : {len_nc2, bits_nc2} = {5'd13, 16'd12};
      {5'd14, 2'd0} : {len_nc2, bits_nc2} = {5'd13, 16'd7};
      {5'd14, 2'd1} : {len_nc2, bits_nc2} = {5'd14, 16'd11};
      {5'd14, 2'd2} : {len_nc2, bits_nc2} = {5'd13, 16'd6};
      {5'd14, 2'd3} : {len_nc2, bits_nc2} = {5'd13, 16'd8};
      {5'd15, 2'd0} : {len_nc2, bits_nc2} = {5'd14, 16'd9};
      {5'd15, 2'd1} : {len_nc2, bits_nc2} = {5'd14, 16'd8};
      {5'd15, 2'd2} : {len_nc2, bits_nc2} = {5'd14, 16'd10};
      {5'd15, 2'd3} : {len_nc2, bits_nc2} = {5'd13, 16'd1};
      {5'd16, 2'd0} : {len_nc2, bits_nc2} = {5'd14, 16'd7};
      {5'd16, 2'd1} : {len_nc2, bits_nc2} = {5'd14, 16'd6};
      {5'd16, 2'd2} : {len_nc2, bits_nc2} = {5'd14, 16'd5};
      {5'd16, 2'd3} : {len_nc2, bits_nc2} = {5'd14, 16'd4};
      default: {len_nc2, bits_nc2} = '0;
    endcase
  end

  // 4 <= nC < 8
  always_comb begin
    case (key)
      {5'd0, 2'd0} : {len_nc4, bits_nc4} = {5'd4, 16'd15};
      {5'd1, 2'd0} : {len_nc4, bits_nc4} = {5'd6, 16'd15};
      {5'd1, 2'd1} : {len_nc4, bits_nc4} = {5'd4, 16'd14};
      {5'd2, 2'd0} : {len_nc4, bits_nc4} = {5'd6, 16'd11};
      {5'd2, 2'd1} : {len_nc4, bits_nc4} = {5'd5, 16'd15};
      {5'd2, 2'd2} : {len_nc4, bits_nc4} = {5'd4, 16'd13};
      {5'd3, 2'd0} : {len_nc4, bits_nc4} = {5'd6, 16'd8};
      {5'd3, 2'd1} : {len_nc4, bits_nc4} = {5'd5, 16'd12};
      {5'd3, 2'd2} : {len_nc4, bits_nc4} = {5'd5, 16'd14};
      {5'd3, 2'd3} : {len_nc4, bits_nc4} = {5'd4, 16'd12};
      {5'd4, 2'd0} : {len_nc4, bits_nc4} = {5'd7, 16'd15};
      {5'd4, 2'd1} : {len_nc4, bits_nc4} = {5'd5, 16'd10};
      {5'd4, 2'd2} : {len_nc4, bits_nc4} = {5'd5, 16'd11};
      {5'd4, 2'd3} : {len_nc4, bits_nc4} = {5'd4, 16'd11};
      {5'd5, 2'd0} : {len_nc4, bits_nc4} = {5'd7, 16'd11};
      {5'd5, 2'd1} : {len_nc4, bits_nc4} = {5'd5, 16'd8};
      {5'd5, 2'd2} : {len_nc4, bits_nc4} = {5'd5, 16'd9};
      {5'd5, 2'd3} : {len_nc4, bits_nc4} = {5'd4, 16'd10};
      {5'd6, 2'd0} : {len_nc4, bits_nc4} = {5'd7, 16'd9};
      {5'd6, 2'd1} : {len_nc4, bits_nc4} = {5'd6, 16'd14};
      {5'd6, 2'd2} : {len_nc4, bits_nc4} = {5'd6, 16'd13};
      {5'd6, 2'd3} : {len_nc4, bits_nc4} = {5'd4, 16'd9};
      {5'd7, 2'd0} : {len_nc4, bits_nc4} = {5'd7, 16'd8};
      {5'd7, 2'd1} : {len_nc4, bits_nc4} = {5'd6, 16'd10};
      {5'd7, 2'd2} : {len_nc4, bits_nc4} = {5'd6, 16'd9};
      {5'd7, 2'd3} : {len_nc4, bits_nc4} = {5'd4, 16'd8};
      {5'd8, 2'd0} : {len_nc4, bits_nc4} = {5'd8, 16'd15};
      {5'd8, 2'd1} : {len_nc4, bits_nc4} = {5'd7, 16'd14};
      {5'd8, 2'd2} : {len_nc4, bits_nc4} = {5'd7, 16'd13};
      {5'd8, 2'd3} : {len_nc4, bits_nc4} = {5'd5, 16'd13};
      {5'd9, 2'd0} : {len_nc4, bits_nc4} = {5'd8, 16'd11};
      {5'd9, 2'd1} : {len_nc4, bits_nc4} = {5'd8, 16'd14};
      {5'd9, 2'd2} : {len_nc4, bits_nc4} = {5'd7, 16'd10};
      {5'd9, 2'd3} : {len_nc4, bits_nc4} = {5'd6, 16'd12};
      {5'd10, 2'd0} : {len_nc4, bits_nc4} = {5'd9, 16'd15};
      {5'd10, 2'd1} : {len_nc4, bits_nc4} = {5'd8, 16'd10};
      {5'd10, 2'd2} : {len_nc4, bits_nc4} = {5'd8, 16'd13};
      {5'd10, 2'd3} : {len_nc4, bits_nc4} = {5'd7, 16'd12};
      {5'd11, 2'd0} : {len_nc4, bits_nc4} = {5'd9, 16'd11};
      {5'd11, 2'd1} : {len_nc4, bits_nc4} = {5'd9, 16'd14};
      {5'd11, 2'd2} : {len_nc4, bits_nc4} = {5'd8, 16'd9};
      {5'd11, 2'd3} : {len_nc4, bits_nc4} = {5'd8, 16'd12};
      {5'd12, 2'd0} : {len_nc4, bits_nc4} = {5'd9, 16'd8};
      {5'd12, 2'd1} : {len_nc4, bits_nc4} = {5'd9, 16'd10};
      {5'd12, 2'd2} : {len_nc4, bits_nc4} = {5'd9, 16'd13};
      {5'd12, 2'd3} : {len_nc4, bits_nc4} = {5'd8, 16'd8};
      {5'd13, 2'd0} : {len_nc4, bits_nc4} = {5'd10, 16'd13};
      {5'd13, 2'd1} : {len_nc4, bits_nc4} = {5'd9, 16'd7};
      {5'd13, 2'd2} : {len_nc4, bits_nc4} = {5'd9, 16'd9};
      {5'd13, 2'd3} : {len_nc4, bits_nc4} = {5'd9, 16'd12};
      {5'd14, 2'd0} : {len_nc4, bits_nc4} = {5'd10, 16'd9};
      {5'd14, 2'd1} : {len_nc4, bits_nc4} = {5'd10, 16'd12};
      {5'd14, 2'd2} : {len_nc4, bits_nc4} = {5'd10, 16'd11};
      {5'd14, 2'd3} : {len_nc4, bits_nc4} = {5'd10, 16'd10};
      {5'd15, 2'd0} : {len_nc4, bits_nc4} = {5'd10, 16'd5};
      {5'd15, 2'd1} : {len_nc4, bits_nc4} = {5'd10, 16'd8};
      {5'd15, 2'd2} : {len_nc4, bits_nc4} = {5'd10, 16'd7};
      {5'd15, 2'd3} : {len_nc4, bits_nc4} = {5'd10, 16'd6};
      {5'd16, 2'd0} : {len_nc4, bits_nc4} = {5'd10, 16'd1};
      {5'd16, 2'd1} : {len_nc4, bits_nc4} = {5'd10, 16'd4};
      {5'd16, 2'd2} : {len_nc4, bits_nc4} = {5'd10, 16'd3};
      {5'd16, 2'd3} : {len_nc4, bits_nc4} = {5'd10, 16'd2};
      default: {len_nc4, bits_nc4} = '0;
    endcase
  end

  // chroma DC, nC = -1
  always_comb begin
    case (key)
      {5'd0, 2'd0} : {len_dc, bits_dc} = {5'd2, 16'd1};
      {5'd1, 2'd0} : {len_dc, bits_dc} = {5'd6, 16'd7};
      {5'd1, 2'd1} : {len_dc, bits_dc} = {5'd1, 16'd1};
      {5'd2, 2'd0} : {len_dc, bits_dc} = {5'd6, 16'd4};
      {5'd2, 2'd1} : {len_dc, bits_dc} = {5'd6, 16'd6};
      {5'd2, 2'd2} : {len_dc, bits_dc} = {5'd3, 16'd1};
      {5'd3, 2'd0} : {len_dc, bits_dc} = {5'd6, 16'd3};
      {5'd3, 2'd1} : {len_dc, bits_dc} = {5'd7, 16'd3};
      {5'd3, 2'd2} : {len_dc, bits_dc} = {5'd7, 16'd2};
      {5'd3, 2'd3} : {len_dc, bits_dc} = {5'd6, 16'd5};
      {5'd4, 2'd0} : {len_dc, bits_dc} = {5'd6, 16'd2};
      {5'd4, 2'd1} : {len_dc, bits_dc} = {5'd8, 16'd3};
      {5'd4, 2'd2} : {len_dc, bits_dc} = {5'd8, 16'd2};
      {5'd4, 2'd3} : {len_dc, bits_dc} = {5'd7, 16'd0};
      default: {len_dc, bits_dc} = '0;
    endcase
  end

  // 8 <= nC uses a 6-bit fixed-length code
  assign bits_nc8 = (total_coeff == '0) ? 16'd3 : {10'd0, 4'(total_coeff - 1'b1), trailing_ones};

  always_comb begin
    case (token_sel)
      TOKEN_NC0: begin
        len  = len_nc0;
        bits = bits_nc0;
      end
      TOKEN_NC2: begin
        len  = len_nc2;
        bits = bits_nc2;
      end
      TOKEN_NC4: begin
        len  = len_nc4;
        bits = bits_nc4;
      end
      TOKEN_NC8: begin
        len  = 5'd6;
        bits = bits_nc8;
      end
      default: begin
        len  = len_dc;
        bits = bits_dc;
      end
    endcase
  end

endmodule
