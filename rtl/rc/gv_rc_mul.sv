module gv_rc_mul #(
    parameter  int unsigned AW         = 24,
    parameter  int unsigned BW         = 8,
    parameter  bit          InputStage = 1'b0,
    localparam int unsigned PW         = AW + BW
) (
    input  logic          clk,
    input  logic [AW-1:0] a,
    input  logic [BW-1:0] b,
    output logic [PW-1:0] product
);

  localparam int unsigned ADigitW = 8;
  localparam int unsigned BDigitW = 4;
  localparam int unsigned ADigits = (AW + ADigitW - 1) / ADigitW;
  localparam int unsigned BDigits = (BW + BDigitW - 1) / BDigitW;
  localparam int unsigned Rows = (BDigits > 4) ? 2 * BDigits : 8;
  localparam int unsigned LowW = PW / 2;
  localparam int unsigned HighW = PW - LowW;

  typedef logic [PW-1:0] word_t;

  logic [ADigits*ADigitW-1:0] a_digits;
  logic [BDigits*BDigitW-1:0] b_digits [ADigits];

  // The input stage registers a, and b once for each digit of a, because b
  // otherwise drives every digit product. The copies are equal, and keep
  // stops synthesis from joining them into one.
  if (InputStage) begin : g_input_stage
    always_ff @(posedge clk) begin
      a_digits <= (ADigits * ADigitW)'(a);
    end
    for (genvar i = 0; i < ADigits; i++) begin : g_copy
      (* keep *)
      always_ff @(posedge clk) begin
        b_digits[i] <= (BDigits * BDigitW)'(b);
      end
    end
  end else begin : g_direct
    always_comb begin
      a_digits = (ADigits * ADigitW)'(a);
      for (int i = 0; i < ADigits; i++) begin
        b_digits[i] = (BDigits * BDigitW)'(b);
      end
    end
  end

  // stage 1: 8 by 4 digit products
  logic [ADigitW+BDigitW-1:0] digit_product[ADigits][BDigits];

  always_ff @(posedge clk) begin
    for (int i = 0; i < ADigits; i++) begin
      for (int j = 0; j < BDigits; j++) begin
        digit_product[i][j] <= a_digits[i*ADigitW+:ADigitW] * b_digits[i][j*BDigitW+:BDigitW];
      end
    end
  end

  // The products of one B digit and of A digits of one parity do not overlap,
  // so they are packed side by side into one row. Sums are taken modulo 2^PW,
  // where the product always fits.
  word_t row[Rows];

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      row[r] = '0;
    end
    for (int i = 0; i < ADigits; i++) begin
      for (int j = 0; j < BDigits; j++) begin
        row[2*j+i%2] = row[2*j+i%2] | (word_t'(digit_product[i][j]) << (ADigitW * i + BDigitW * j));
      end
    end
  end

  function automatic word_t save_sum(input word_t x, input word_t y, input word_t z);
    return x ^ y ^ z;
  endfunction

  function automatic word_t save_carry(input word_t x, input word_t y, input word_t z);
    return ((x & y) | (x & z) | (y & z)) << 1;
  endfunction

  // stage 2: carry-save rows to two, then the low half with its carry
  word_t merge_sum;
  word_t merge_carry;

  if (BDigits <= 2) begin : g_four_rows
    word_t sum_1;
    word_t carry_1;

    always_comb begin
      sum_1 = save_sum(row[0], row[1], row[2]);
      carry_1 = save_carry(row[0], row[1], row[2]);
      merge_sum = save_sum(sum_1, carry_1, row[3]);
      merge_carry = save_carry(sum_1, carry_1, row[3]);
    end
  end else if (BDigits <= 4) begin : g_eight_rows
    word_t sum_1[2];
    word_t carry_1[2];
    word_t sum_2[2];
    word_t carry_2[2];
    word_t sum_3;
    word_t carry_3;

    always_comb begin
      sum_1[0] = save_sum(row[0], row[1], row[2]);
      carry_1[0] = save_carry(row[0], row[1], row[2]);
      sum_1[1] = save_sum(row[3], row[4], row[5]);
      carry_1[1] = save_carry(row[3], row[4], row[5]);
      sum_2[0] = save_sum(sum_1[0], carry_1[0], sum_1[1]);
      carry_2[0] = save_carry(sum_1[0], carry_1[0], sum_1[1]);
      sum_2[1] = save_sum(carry_1[1], row[6], row[7]);
      carry_2[1] = save_carry(carry_1[1], row[6], row[7]);
      sum_3 = save_sum(sum_2[0], carry_2[0], sum_2[1]);
      carry_3 = save_carry(sum_2[0], carry_2[0], sum_2[1]);
      merge_sum = save_sum(sum_3, carry_3, carry_2[1]);
      merge_carry = save_carry(sum_3, carry_3, carry_2[1]);
    end
  end else begin : g_ten_rows
    word_t sum_1[3];
    word_t carry_1[3];
    word_t sum_2[2];
    word_t carry_2[2];
    word_t sum_3;
    word_t carry_3;
    word_t sum_4;
    word_t carry_4;

    if (BDigits != 5) begin : g_too_wide
      $error("gv_rc_mul takes at most five digits of b");
    end

    always_comb begin
      for (int group = 0; group < 3; group++) begin
        sum_1[group]   = save_sum(row[3*group], row[3*group+1], row[3*group+2]);
        carry_1[group] = save_carry(row[3*group], row[3*group+1], row[3*group+2]);
      end
      sum_2[0] = save_sum(sum_1[0], carry_1[0], sum_1[1]);
      carry_2[0] = save_carry(sum_1[0], carry_1[0], sum_1[1]);
      sum_2[1] = save_sum(carry_1[1], sum_1[2], carry_1[2]);
      carry_2[1] = save_carry(carry_1[1], sum_1[2], carry_1[2]);
      sum_3 = save_sum(sum_2[0], carry_2[0], sum_2[1]);
      carry_3 = save_carry(sum_2[0], carry_2[0], sum_2[1]);
      sum_4 = save_sum(sum_3, carry_3, carry_2[1]);
      carry_4 = save_carry(sum_3, carry_3, carry_2[1]);
      merge_sum = save_sum(sum_4, carry_4, row[9]);
      merge_carry = save_carry(sum_4, carry_4, row[9]);
    end
  end

  logic [   LowW:0] low_total;
  logic [ LowW-1:0] low_q;
  logic             low_carry_q;
  logic [HighW-1:0] high_sum_q;
  logic [HighW-1:0] high_carry_q;

  assign low_total = (LowW + 1)'(merge_sum[LowW-1:0]) + (LowW + 1)'(merge_carry[LowW-1:0]);

  always_ff @(posedge clk) begin
    low_q <= low_total[LowW-1:0];
    low_carry_q <= low_total[LowW];
    high_sum_q <= merge_sum[PW-1:LowW];
    high_carry_q <= merge_carry[PW-1:LowW];
  end

  // stage 3: high half, its upper part formed for both carries from its lower part
  localparam int unsigned HighLowW = HighW / 2;
  localparam int unsigned HighTopW = HighW - HighLowW;

  logic [  HighLowW:0] high_low;
  logic [HighTopW-1:0] high_top;
  logic [HighTopW-1:0] high_top_carry;

  always_comb begin
    high_low = (HighLowW + 1)'(high_sum_q[HighLowW-1:0]) +
        (HighLowW + 1)'(high_carry_q[HighLowW-1:0]) + (HighLowW + 1)'(low_carry_q);
    high_top = high_sum_q[HighW-1:HighLowW] + high_carry_q[HighW-1:HighLowW];
    high_top_carry = high_sum_q[HighW-1:HighLowW] + high_carry_q[HighW-1:HighLowW] + 1'b1;
  end

  always_ff @(posedge clk) begin
    product[LowW-1:0] <= low_q;
    product[LowW+HighLowW-1:LowW] <= high_low[HighLowW-1:0];
    product[PW-1:LowW+HighLowW] <= high_low[HighLowW] ? high_top_carry : high_top;
  end

endmodule
