module gv_dbf_edge
  import gv_pkg::*;
  import gv_dbf_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic                in_chroma,
    input  logic [BsW-1:0]      in_bs,
    input  logic [QpW-1:0]      in_index,
    input  logic [    3:0][7:0] in_p,
    input  logic [    3:0][7:0] in_q,
    output logic                out_valid,
    output logic [    2:0][7:0] out_p,
    output logic [    2:0][7:0] out_q
);

  localparam logic [BsW-1:0] BsStrong = BsW'(4);

  function automatic logic [7:0] abs_diff(input logic [7:0] a, input logic [7:0] b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic logic [7:0] clip_pixel(input logic signed [10:0] value);
    logic [7:0] result;
    if (value < 0) begin
      result = 8'd0;
    end else if (value > 11'sd255) begin
      result = 8'd255;
    end else begin
      result = value[7:0];
    end
    return result;
  endfunction

  function automatic logic signed [10:0] clip_tc(input logic signed [10:0] value,
                                                 input logic [4:0] tc);
    logic signed [10:0] limit;
    logic signed [10:0] result;
    limit = 11'(signed'({1'b0, tc}));
    if (value > limit) begin
      result = limit;
    end else if (value < -limit) begin
      result = -limit;
    end else begin
      result = value;
    end
    return result;
  endfunction

  // stage 1: differences, tables and partial sums
  logic                       s1_valid;
  logic                       s1_chroma;
  logic        [BsW-1:0]      s1_bs;
  logic        [    2:0][7:0] s1_p;
  logic        [    2:0][7:0] s1_q;
  logic        [    7:0]      s1_alpha;
  logic        [    4:0]      s1_beta;
  logic        [    4:0]      s1_tc0;
  logic        [    7:0]      s1_d_p0q0;
  logic        [    7:0]      s1_d_p1p0;
  logic        [    7:0]      s1_d_q1q0;
  logic        [    7:0]      s1_d_p2p0;
  logic        [    7:0]      s1_d_q2q0;
  logic        [    8:0]      s1_sum_pq;
  logic        [    9:0]      s1_sum_p21;
  logic        [    9:0]      s1_sum_q21;
  logic        [   10:0]      s1_sum_p32;
  logic        [   10:0]      s1_sum_q32;
  logic        [    9:0]      s1_weak_p;
  logic        [    9:0]      s1_weak_q;
  logic signed [   10:0]      s1_delta_num;

  logic        [   14:0]      tc0_row;
  assign tc0_row = tc0_of(in_index);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_chroma <= in_chroma;
      s1_bs <= in_bs;
      s1_p <= in_p[2:0];
      s1_q <= in_q[2:0];
      s1_alpha <= alpha_of(in_index);
      s1_beta <= beta_of(in_index);
      case (in_bs)
        BsW'(1): s1_tc0 <= tc0_row[4:0];
        BsW'(2): s1_tc0 <= tc0_row[9:5];
        default: s1_tc0 <= tc0_row[14:10];
      endcase
      s1_d_p0q0 <= abs_diff(in_p[0], in_q[0]);
      s1_d_p1p0 <= abs_diff(in_p[1], in_p[0]);
      s1_d_q1q0 <= abs_diff(in_q[1], in_q[0]);
      s1_d_p2p0 <= abs_diff(in_p[2], in_p[0]);
      s1_d_q2q0 <= abs_diff(in_q[2], in_q[0]);
      s1_sum_pq <= 9'(in_p[0]) + 9'(in_q[0]);
      s1_sum_p21 <= 10'(in_p[2]) + 10'(in_p[1]);
      s1_sum_q21 <= 10'(in_q[2]) + 10'(in_q[1]);
      s1_sum_p32 <= {2'b0, in_p[3], 1'b0} + {2'b0, in_p[2], 1'b0} + 11'(in_p[2]);
      s1_sum_q32 <= {2'b0, in_q[3], 1'b0} + {2'b0, in_q[2], 1'b0} + 11'(in_q[2]);
      s1_weak_p <= {1'b0, in_p[1], 1'b0} + 10'(in_q[1]) + 10'd2;
      s1_weak_q <= {1'b0, in_q[1], 1'b0} + 10'(in_p[1]) + 10'd2;
      s1_delta_num <= ((signed'({3'b0, in_q[0]}) - signed'({3'b0, in_p[0]})) <<< 2)
          + signed'({3'b0, in_p[1]}) - signed'({3'b0, in_q[1]}) + 11'sd4;
    end
  end

  // stage 2: decisions and full sums
  logic                    s2_valid;
  logic                    s2_chroma;
  logic                    s2_enable;
  logic                    s2_strong;
  logic                    s2_ap;
  logic                    s2_aq;
  logic                    s2_bs4_p;
  logic                    s2_bs4_q;
  logic        [ 2:0][7:0] s2_p;
  logic        [ 2:0][7:0] s2_q;
  logic        [ 4:0]      s2_tc0;
  logic        [ 4:0]      s2_tc;
  logic signed [10:0]      s2_delta;
  logic signed [10:0]      s2_p1_term;
  logic signed [10:0]      s2_q1_term;
  logic        [ 7:0]      s2_strong_p0;
  logic        [ 7:0]      s2_strong_p1;
  logic        [ 7:0]      s2_strong_p2;
  logic        [ 7:0]      s2_strong_q0;
  logic        [ 7:0]      s2_strong_q1;
  logic        [ 7:0]      s2_strong_q2;
  logic        [ 7:0]      s2_weak_p0;
  logic        [ 7:0]      s2_weak_q0;

  logic                    s1_ap;
  logic                    s1_aq;
  logic                    s1_enable;
  logic                    s1_strong_gap;
  logic        [ 8:0]      s1_half;
  logic        [11:0]      strong_p0_sum;
  logic        [11:0]      strong_q0_sum;
  logic        [10:0]      strong_p1_sum;
  logic        [10:0]      strong_q1_sum;
  logic        [11:0]      strong_p2_sum;
  logic        [11:0]      strong_q2_sum;
  logic        [10:0]      weak_p0_sum;
  logic        [10:0]      weak_q0_sum;

  assign s1_ap = 8'(s1_d_p2p0) < 8'(s1_beta);
  assign s1_aq = 8'(s1_d_q2q0) < 8'(s1_beta);
  assign s1_enable = (s1_bs != '0) && (s1_d_p0q0 < s1_alpha)
      && (s1_d_p1p0 < 8'(s1_beta)) && (s1_d_q1q0 < 8'(s1_beta));
  assign s1_strong_gap = s1_d_p0q0 < ((s1_alpha >> 2) + 8'd2);
  assign s1_half = (s1_sum_pq + 9'd1) >> 1;

  assign strong_p0_sum = 12'(s1_sum_p21) + 12'(s1_p[1]) + {2'b0, s1_sum_pq, 1'b0}
      + 12'(s1_q[1]) + 12'd4;
  assign strong_q0_sum = 12'(s1_sum_q21) + 12'(s1_q[1]) + {2'b0, s1_sum_pq, 1'b0}
      + 12'(s1_p[1]) + 12'd4;
  assign strong_p1_sum = 11'(s1_sum_p21) + 11'(s1_sum_pq) + 11'd2;
  assign strong_q1_sum = 11'(s1_sum_q21) + 11'(s1_sum_pq) + 11'd2;
  assign strong_p2_sum = 12'(s1_sum_p32) + 12'(s1_p[1]) + 12'(s1_sum_pq) + 12'd4;
  assign strong_q2_sum = 12'(s1_sum_q32) + 12'(s1_q[1]) + 12'(s1_sum_pq) + 12'd4;
  assign weak_p0_sum = 11'(s1_weak_p) + 11'(s1_p[0]);
  assign weak_q0_sum = 11'(s1_weak_q) + 11'(s1_q[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_chroma <= s1_chroma;
      s2_enable <= s1_enable;
      s2_strong <= (s1_bs == BsStrong);
      s2_ap <= s1_ap;
      s2_aq <= s1_aq;
      s2_bs4_p <= s1_ap && s1_strong_gap;
      s2_bs4_q <= s1_aq && s1_strong_gap;
      s2_p <= s1_p;
      s2_q <= s1_q;
      s2_tc0 <= s1_tc0;
      if (s1_chroma) begin
        s2_tc <= s1_tc0 + 5'd1;
      end else begin
        s2_tc <= s1_tc0 + 5'(s1_ap) + 5'(s1_aq);
      end
      s2_delta <= s1_delta_num >>> 3;
      s2_p1_term <= (11'(signed'({3'b0, s1_p[2]})) + 11'(signed'({2'b0, s1_half}))
          - 11'(signed'({2'b0, s1_p[1], 1'b0}))) >>> 1;
      s2_q1_term <= (11'(signed'({3'b0, s1_q[2]})) + 11'(signed'({2'b0, s1_half}))
          - 11'(signed'({2'b0, s1_q[1], 1'b0}))) >>> 1;
      s2_strong_p0 <= 8'(strong_p0_sum >> 3);
      s2_strong_q0 <= 8'(strong_q0_sum >> 3);
      s2_strong_p1 <= 8'(strong_p1_sum >> 2);
      s2_strong_q1 <= 8'(strong_q1_sum >> 2);
      s2_strong_p2 <= 8'(strong_p2_sum >> 3);
      s2_strong_q2 <= 8'(strong_q2_sum >> 3);
      s2_weak_p0 <= 8'(weak_p0_sum >> 2);
      s2_weak_q0 <= 8'(weak_q0_sum >> 2);
    end
  end

  // stage 3: clipping and selection
  logic signed [10:0] delta_clipped;
  logic [7:0] p1_step;
  logic [7:0] q1_step;
  logic signed [10:0] p0_sum;
  logic signed [10:0] q0_sum;
  logic [7:0] p1_next;
  logic [7:0] q1_next;
  logic [2:0][7:0] next_p;
  logic [2:0][7:0] next_q;

  assign delta_clipped = clip_tc(s2_delta, s2_tc);
  assign p1_step = 8'(clip_tc(s2_p1_term, s2_tc0));
  assign q1_step = 8'(clip_tc(s2_q1_term, s2_tc0));
  assign p0_sum = 11'(signed'({3'b0, s2_p[0]})) + delta_clipped;
  assign q0_sum = 11'(signed'({3'b0, s2_q[0]})) - delta_clipped;
  // p1 and q1 move toward an average of in-range samples, so they need no clipping
  assign p1_next = s2_p[1] + p1_step;
  assign q1_next = s2_q[1] + q1_step;

  always_comb begin
    next_p = s2_p;
    next_q = s2_q;
    if (s2_enable) begin
      if (s2_strong) begin
        if (s2_chroma || !s2_bs4_p) begin
          next_p[0] = s2_weak_p0;
        end else begin
          next_p = {s2_strong_p2, s2_strong_p1, s2_strong_p0};
        end
        if (s2_chroma || !s2_bs4_q) begin
          next_q[0] = s2_weak_q0;
        end else begin
          next_q = {s2_strong_q2, s2_strong_q1, s2_strong_q0};
        end
      end else begin
        next_p[0] = clip_pixel(p0_sum);
        next_q[0] = clip_pixel(q0_sum);
        if (!s2_chroma && s2_ap) begin
          next_p[1] = p1_next;
        end
        if (!s2_chroma && s2_aq) begin
          next_q[1] = q1_next;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out_p <= next_p;
      out_q <= next_q;
    end
  end

endmodule
