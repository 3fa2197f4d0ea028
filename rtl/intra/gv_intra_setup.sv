module gv_intra_setup
  import gv_pkg::*;
  import gv_intra_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            clear,
    input  logic            start,
    input  gv_intra_nbr_t   nbr,
    input  logic            avail_a,
    input  logic            avail_b,
    output logic            done,
    output gv_intra_param_t param
);

  localparam int unsigned SumW = 12;
  localparam int unsigned CSumW = 10;
  localparam int unsigned WeightW = 13;
  localparam int unsigned GradW = 16;

  typedef logic signed [WeightW-1:0] weight_t;
  typedef logic signed [GradW-1:0] grad_t;

  // stage enables
  logic [SetupCycles-1:0] stage;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage <= '0;
    end else begin
      stage <= {stage[SetupCycles-2:0], start};
    end
  end

  assign done = stage[SetupCycles-1];

  // samples p[k - 1, -1] and p[-1, k - 1], index 0 the above-left sample
  logic [16:0][7:0] above;
  logic [16:0][7:0] side;
  logic [1:0][8:0][7:0] cabove;
  logic [1:0][8:0][7:0] cside;

  always_comb begin
    above[0] = nbr.top_left;
    side[0]  = nbr.top_left;
    for (int k = 0; k < 16; k++) begin
      above[k+1] = nbr.top[k];
      side[k+1]  = nbr.left[k];
    end
    for (int c = 0; c < 2; c++) begin
      cabove[c][0] = nbr.ctop_left[c];
      cside[c][0]  = nbr.ctop_left[c];
      for (int k = 0; k < 8; k++) begin
        cabove[c][k+1] = nbr.ctop[c][k];
        cside[c][k+1]  = nbr.cleft[c][k];
      end
    end
  end

  function automatic weight_t weigh(input logic [7:0] far, input logic [7:0] near,
                                    input weight_t weight);
    weight_t diff;
    diff = weight_t'({1'b0, far}) - weight_t'({1'b0, near});
    return diff * weight;
  endfunction

  // stage 1: edge sums and weighted gradients
  logic [SumW-1:0] top_sum;
  logic [SumW-1:0] left_sum;
  logic [1:0][1:0][CSumW-1:0] ctop_sum;
  logic [1:0][1:0][CSumW-1:0] cleft_sum;
  weight_t [7:0] hor_weighted;
  weight_t [7:0] ver_weighted;
  weight_t [1:0][3:0] chor_weighted;
  weight_t [1:0][3:0] cver_weighted;
  logic [8:0] corner;
  logic [1:0][8:0] ccorner;

  always_ff @(posedge clk) begin
    if (start) begin
      logic [SumW-1:0] top_acc;
      logic [SumW-1:0] left_acc;
      top_acc  = '0;
      left_acc = '0;
      for (int k = 0; k < 16; k++) begin
        top_acc  = top_acc + SumW'(nbr.top[k]);
        left_acc = left_acc + SumW'(nbr.left[k]);
      end
      top_sum  <= top_acc;
      left_sum <= left_acc;
      for (int k = 1; k <= 8; k++) begin
        hor_weighted[k-1] <= weigh(above[8+k], above[8-k], weight_t'(k));
        ver_weighted[k-1] <= weigh(side[8+k], side[8-k], weight_t'(k));
      end
      corner <= 9'(nbr.top[15]) + 9'(nbr.left[15]);

      for (int c = 0; c < 2; c++) begin
        for (int half = 0; half < 2; half++) begin
          ctop_sum[c][half] <= CSumW'(nbr.ctop[c][4*half]) + CSumW'(nbr.ctop[c][4*half+1])
              + CSumW'(nbr.ctop[c][4*half+2]) + CSumW'(nbr.ctop[c][4*half+3]);
          cleft_sum[c][half] <= CSumW'(nbr.cleft[c][4*half]) + CSumW'(nbr.cleft[c][4*half+1])
              + CSumW'(nbr.cleft[c][4*half+2]) + CSumW'(nbr.cleft[c][4*half+3]);
        end
        for (int k = 1; k <= 4; k++) begin
          chor_weighted[c][k-1] <= weigh(cabove[c][4+k], cabove[c][4-k], weight_t'(k));
          cver_weighted[c][k-1] <= weigh(cside[c][4+k], cside[c][4-k], weight_t'(k));
        end
        ccorner[c] <= 9'(nbr.ctop[c][7]) + 9'(nbr.cleft[c][7]);
      end
    end
  end

  // stage 2: gradients, DC values and plane offsets
  grad_t [2:0] hor;
  grad_t [2:0] ver;
  plane_t [2:0] base;
  logic [7:0] luma_dc;
  logic [1:0][3:0][7:0] chroma_dc;

  function automatic logic [7:0] dc_of(input logic both, input logic [CSumW:0] both_sum,
                                       input logic one, input logic [CSumW-1:0] one_sum,
                                       input logic other, input logic [CSumW-1:0] other_sum);
    if (both) return 8'((both_sum + 11'd4) >> 3);
    if (one) return 8'((one_sum + 10'd2) >> 2);
    if (other) return 8'((other_sum + 10'd2) >> 2);
    return 8'd128;
  endfunction

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      grad_t hor_acc;
      grad_t ver_acc;
      hor_acc = '0;
      ver_acc = '0;
      for (int k = 0; k < 8; k++) begin
        hor_acc = hor_acc + grad_t'(hor_weighted[k]);
        ver_acc = ver_acc + grad_t'(ver_weighted[k]);
      end
      hor[0]  <= hor_acc;
      ver[0]  <= ver_acc;
      base[0] <= plane_t'({corner, 4'd0}) + plane_t'(16);

      case ({
        avail_a, avail_b
      })
        2'b11:   luma_dc <= 8'((13'(top_sum) + 13'(left_sum) + 13'd16) >> 5);
        2'b10:   luma_dc <= 8'((left_sum + 12'd8) >> 4);
        2'b01:   luma_dc <= 8'((top_sum + 12'd8) >> 4);
        default: luma_dc <= 8'd128;
      endcase

      for (int c = 0; c < 2; c++) begin
        hor[c+1] <= grad_t'(chor_weighted[c][0]) + grad_t'(chor_weighted[c][1])
            + grad_t'(chor_weighted[c][2]) + grad_t'(chor_weighted[c][3]);
        ver[c+1] <= grad_t'(cver_weighted[c][0]) + grad_t'(cver_weighted[c][1])
            + grad_t'(cver_weighted[c][2]) + grad_t'(cver_weighted[c][3]);
        base[c+1] <= plane_t'({ccorner[c], 4'd0}) + plane_t'(16);

        // blocks 0 and 3 prefer both edges, block 1 the top, block 2 the left
        chroma_dc[c][0] <= dc_of(
            avail_a && avail_b,
            (CSumW + 1)'(ctop_sum[c][0]) + (CSumW + 1)'(cleft_sum[c][0]),
            avail_a,
            cleft_sum[c][0],
            avail_b,
            ctop_sum[c][0]
        );
        chroma_dc[c][1] <= dc_of(1'b0, '0, avail_b, ctop_sum[c][1], avail_a, cleft_sum[c][0]);
        chroma_dc[c][2] <= dc_of(1'b0, '0, avail_a, cleft_sum[c][1], avail_b, ctop_sum[c][0]);
        chroma_dc[c][3] <= dc_of(
            avail_a && avail_b,
            (CSumW + 1)'(ctop_sum[c][1]) + (CSumW + 1)'(cleft_sum[c][1]),
            avail_a,
            cleft_sum[c][1],
            avail_b,
            ctop_sum[c][1]
        );
      end
    end
  end

  // stage 3: slopes, (5 * g + 32) >> 6 for luma and (34 * g + 32) >> 6 for chroma
  plane_t [2:0] slope_b;
  plane_t [2:0] slope_c;
  plane_t [2:0] base_d;
  logic [7:0] luma_dc_d;
  logic [1:0][3:0][7:0] chroma_dc_d;

  localparam int unsigned ScaleW = GradW + 6;
  typedef logic signed [ScaleW-1:0] scale_t;

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      scale_t scaled_b;
      scaled_b = (scale_t'(hor[0]) <<< 2) + scale_t'(hor[0]) + scale_t'(32);
      slope_b[0] <= plane_t'(scaled_b >>> 6);
      scaled_b = (scale_t'(ver[0]) <<< 2) + scale_t'(ver[0]) + scale_t'(32);
      slope_c[0] <= plane_t'(scaled_b >>> 6);
      for (int c = 1; c < 3; c++) begin
        scaled_b = (scale_t'(hor[c]) <<< 5) + (scale_t'(hor[c]) <<< 1) + scale_t'(32);
        slope_b[c] <= plane_t'(scaled_b >>> 6);
        scaled_b = (scale_t'(ver[c]) <<< 5) + (scale_t'(ver[c]) <<< 1) + scale_t'(32);
        slope_c[c] <= plane_t'(scaled_b >>> 6);
      end
      base_d      <= base;
      luma_dc_d   <= luma_dc;
      chroma_dc_d <= chroma_dc;
    end
  end

  // stage 4: terms of each block and sample position
  always_ff @(posedge clk) begin
    if (stage[2]) begin
      param.luma_dc   <= luma_dc_d;
      param.chroma_dc <= chroma_dc_d;
      for (int p = 0; p < 3; p++) begin
        plane_t b;
        plane_t c;
        b = slope_b[p];
        c = slope_c[p];
        param.plane[p].base  <= base_d[p];
        param.plane[p].bterm <= {(b <<< 1) + b, b <<< 1, b, plane_t'(0)};
        param.plane[p].cterm <= {(c <<< 1) + c, c <<< 1, c, plane_t'(0)};
        if (p == 0) begin
          // block offsets 4 * bx - 7 for a 16x16 block
          param.plane[p].xterm <= {(b <<< 2) + b, b, b - (b <<< 2), b - (b <<< 3)};
          param.plane[p].yterm <= {(c <<< 2) + c, c, c - (c <<< 2), c - (c <<< 3)};
        end else begin
          // block offsets 4 * bx - 3 for an 8x8 block
          param.plane[p].xterm <= {plane_t'(0), plane_t'(0), b, b - (b <<< 2)};
          param.plane[p].yterm <= {plane_t'(0), plane_t'(0), c, c - (c <<< 2)};
        end
      end
    end
  end

endmodule
