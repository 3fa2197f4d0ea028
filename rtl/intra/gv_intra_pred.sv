module gv_intra_pred
  import gv_pkg::*;
  import gv_intra_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     clear,
    input  logic                                     in_valid,
    input  gv_intra_tag_t                            in_tag,
    input  logic            [SrcRows-1:0][15:0][7:0] src_rows,
    // the above-left samples serve the plane parameters only
    // verilator lint_off UNUSEDSIGNAL
    input  gv_intra_nbr_t                            nbr,
    // verilator lint_on UNUSEDSIGNAL
    input  gv_intra_param_t                          param,
    input  logic                                     avail_a,
    input  logic                                     avail_b,
    output logic                                     out_valid,
    output gv_intra_tag_t                            out_tag,
    output logic            [       15:0][ 7:0]      out_src,
    output logic            [       15:0][ 7:0]      out_pred
);

  // block position; chroma blocks have a one-bit row and column of their own
  // so that no index can pass the end of the chroma rows
  logic chroma;
  logic comp;
  logic [1:0] bx;
  logic [1:0] by;
  logic cx;
  logic cy;
  logic [1:0] mode;
  logic [1:0] plane_sel;
  logic [1:0] row_above;
  logic [1:0] col_left;

  always_comb begin
    chroma = in_tag.phase[2];
    mode   = in_tag.phase[1:0];
    cy     = in_tag.blk[1];
    cx     = in_tag.blk[0];
    if (chroma) begin
      comp = in_tag.blk[2];
      by = {1'b0, cy};
      bx = {1'b0, cx};
      plane_sel = comp ? 2'd2 : 2'd1;
    end else begin
      comp = 1'b0;
      by = in_tag.blk[3:2];
      bx = in_tag.blk[1:0];
      plane_sel = 2'd0;
    end
    // the index wraps for blocks at the MB edge, which take the estimated
    // samples instead
    row_above = by - 2'd1;
    col_left  = bx - 2'd1;
  end

  // stage 1: source block, the simple modes and the plane block offsets
  logic s1_valid;
  gv_intra_tag_t s1_tag;
  logic s1_plane;
  logic [15:0][7:0] s1_src;
  logic [15:0][7:0] s1_simple;
  plane_t s1_base;
  plane_t s1_xterm;
  plane_t s1_yterm;
  plane_t [3:0] s1_bterm;
  plane_t [3:0] s1_cterm;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      gv_intra_plane_t plane;
      plane = param.plane[plane_sel];
      s1_tag   <= in_tag;
      s1_plane <= (mode == 2'd3);
      s1_base  <= plane.base;
      s1_xterm <= plane.xterm[bx];
      s1_yterm <= plane.yterm[by];
      s1_bterm <= plane.bterm;
      s1_cterm <= plane.cterm;
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 4; i++) begin
          logic [7:0] top_pel;
          logic [7:0] left_pel;
          logic [7:0] dc_pel;
          if (chroma) begin
            s1_src[4*j+i] <= src_rows[LumaRows+4*cy+j][2*(4*cx+i)+comp];
            top_pel  = nbr.ctop[comp][4*cx+i];
            left_pel = nbr.cleft[comp][4*cy+j];
            dc_pel   = param.chroma_dc[comp][{cy, cx}];
          end else begin
            s1_src[4*j+i] <= src_rows[4*by+j][4*bx+i];
            top_pel  = nbr.top[4*bx+i];
            left_pel = nbr.left[4*by+j];
            dc_pel   = param.luma_dc;
          end

          // luma modes are vertical 0 and horizontal 1, chroma modes horizontal 1
          // and vertical 2, and DC is 2 in luma and 0 in chroma
          if (chroma) begin
            s1_simple[4*j+i] <= (mode == ChromaVert) ? top_pel :
                (mode == ChromaHorz) ? left_pel : dc_pel;
          end else begin
            s1_simple[4*j+i] <= (mode == I16Vert) ? top_pel : (mode == I16Horz) ? left_pel : dc_pel;
          end
        end
      end
    end
  end

  // Intra4x4 neighbours: the MB's own source inside the MB, the estimated
  // samples at its edge
  logic s1_i4;
  logic [1:0] s1_i4_mode;
  logic s1_top_ok;
  logic s1_left_ok;
  logic [3:0][7:0] s1_top4;
  logic [3:0][7:0] s1_left4;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_i4 <= in_tag.i4;
      s1_i4_mode <= in_tag.i4_mode;
      s1_top_ok <= (by != 2'd0) || avail_b;
      s1_left_ok <= (bx != 2'd0) || avail_a;
      for (int k = 0; k < 4; k++) begin
        s1_top4[k] <= (by == 2'd0) ? nbr.top[{bx, 2'(k)}] :
            src_rows[{row_above, 2'd3}][{bx, 2'(k)}];
        s1_left4[k] <= (bx == 2'd0) ? nbr.left[{by, 2'(k)}] :
            src_rows[{by, 2'(k)}][{col_left, 2'd3}];
      end
    end
  end

  // stage 2: plane rows
  logic s2_valid;
  gv_intra_tag_t s2_tag;
  logic s2_plane;
  logic [15:0][7:0] s2_src;
  logic [15:0][7:0] s2_simple;
  plane_t [3:0] s2_row;
  plane_t [3:0] s2_bterm;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_tag <= s1_tag;
      s2_plane <= s1_plane;
      s2_src <= s1_src;
      s2_simple <= s1_simple;
      s2_bterm <= s1_bterm;
      for (int j = 0; j < 4; j++) begin
        s2_row[j] <= s1_base + s1_xterm + s1_yterm + s1_cterm[j];
      end
    end
  end

  // Intra4x4 edge sums
  localparam int unsigned EdgeSumW = 10;

  logic s2_i4;
  logic [1:0] s2_i4_mode;
  logic s2_top_ok;
  logic s2_left_ok;
  logic [3:0][7:0] s2_top4;
  logic [3:0][7:0] s2_left4;
  logic [EdgeSumW-1:0] s2_top_sum;
  logic [EdgeSumW-1:0] s2_left_sum;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_i4 <= s1_i4;
      s2_i4_mode <= s1_i4_mode;
      s2_top_ok <= s1_top_ok;
      s2_left_ok <= s1_left_ok;
      s2_top4 <= s1_top4;
      s2_left4 <= s1_left4;
      s2_top_sum <= EdgeSumW'(s1_top4[0]) + EdgeSumW'(s1_top4[1]) + EdgeSumW'(s1_top4[2])
          + EdgeSumW'(s1_top4[3]);
      s2_left_sum <= EdgeSumW'(s1_left4[0]) + EdgeSumW'(s1_left4[1]) + EdgeSumW'(s1_left4[2])
          + EdgeSumW'(s1_left4[3]);
    end
  end

  // Intra4x4 DC, H.264 clause 8.3.1.2.3
  logic [EdgeSumW:0] both_sum;
  logic [7:0] i4_dc;

  assign both_sum = (EdgeSumW + 1)'(s2_top_sum) + (EdgeSumW + 1)'(s2_left_sum) + 11'd4;

  always_comb begin
    case ({
      s2_top_ok, s2_left_ok
    })
      2'b11:   i4_dc = 8'(both_sum >> 3);
      2'b01:   i4_dc = 8'((s2_left_sum + 10'd2) >> 2);
      2'b10:   i4_dc = 8'((s2_top_sum + 10'd2) >> 2);
      default: i4_dc = 8'd128;
    endcase
  end

  // stage 3: plane samples, shifted and clipped
  function automatic logic [7:0] clip_pel(input plane_t value);
    plane_t shifted;
    shifted = value >>> 5;
    if (shifted < 0) return 8'd0;
    if (shifted > plane_t'(255)) return 8'd255;
    return shifted[7:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      out_tag <= s2_tag;
      out_src <= s2_src;
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 4; i++) begin
          if (s2_i4) begin
            out_pred[4*j+i] <= (s2_i4_mode == I4Vert) ? s2_top4[i] :
                (s2_i4_mode == I4Horz) ? s2_left4[j] : i4_dc;
          end else begin
            out_pred[4*j+i] <= s2_plane ? clip_pel(s2_row[j] + s2_bterm[i]) : s2_simple[4*j+i];
          end
        end
      end
    end
  end

endmodule
