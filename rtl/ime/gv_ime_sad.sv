module gv_ime_sad
  import gv_pkg::*;
  import gv_ime_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  kill,
    input  logic                                  issue_valid,
    input  gv_ime_tag_t                           issue_tag,
    input  logic        [         3:0][15:0][7:0] win_pixels,
    output logic                                  src_req_valid,
    output logic        [         1:0]            src_req_group,
    input  logic        [         3:0][15:0][7:0] src_pixels,
    input  logic signed [     MvW-1:0]            mvp_x,
    input  logic signed [     MvW-1:0]            mvp_y,
    input  logic        [ LambdaW-1:0]            lambda,
    output logic                                  out_valid,
    output gv_ime_tag_t                           out_tag,
    output logic        [    SadW-1:0]            out_sad,
    output logic        [QuadSadW-1:0]            out_quad_sad,
    output logic        [ MvCostW-1:0]            out_mv_cost
);

  localparam int unsigned Rows = 4;
  localparam int unsigned Cols = 16;
  localparam int unsigned Quads = Cols / 4;
  localparam int unsigned QuadW = 10;
  localparam int unsigned RowW = 12;
  localparam int unsigned GroupW = 14;
  localparam int unsigned HalfW = RowW - 1;
  localparam int unsigned HalfGroupW = GroupW - 1;
  localparam int unsigned Latency = WinReadLatency;

  // tags travel beside the data, valid bits are reset and killed
  logic        [ Latency-1:0]                            line_valid;
  gv_ime_tag_t                                           line_tag     [Latency];
  logic                                                  diff_valid;
  gv_ime_tag_t                                           diff_tag;
  logic                                                  quad_valid;
  gv_ime_tag_t                                           quad_tag;
  logic                                                  row_valid;
  gv_ime_tag_t                                           row_tag;
  logic                                                  group_valid;
  gv_ime_tag_t                                           group_tag;

  logic        [    Rows-1:0][      Cols-1:0][      7:0] diff_q;
  logic        [    Rows-1:0][     Quads-1:0][QuadW-1:0] quad_q;
  logic        [    Rows-1:0][      RowW-1:0]            row_q;
  logic        [  GroupW-1:0]                            group_q;
  logic        [    SadW-1:0]                            acc_q;
  logic        [    SadW-1:0]                            acc_next;

  // left and right eight columns, for the 8x8 quadrants
  logic        [    Rows-1:0][           1:0][HalfW-1:0] half_q;
  logic        [         1:0][HalfGroupW-1:0]            half_group_q;
  logic        [         1:0][HalfGroupW-1:0]            half_first_q;
  logic        [         1:0][  QuadSadW-1:0]            quadrant_q;
  logic                                                  top_done_q;
  logic        [QuadSadW-1:0]                            top_max_q;

  if (Latency < 2) begin : g_latency_check
    $error("the source request needs a window read latency of at least two cycles");
  end

  // request delay line, aligned with the window response
  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      line_valid <= '0;
    end else begin
      line_valid <= {line_valid[Latency-2:0], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    line_tag[0] <= issue_tag;
    for (int stage = 1; stage < Latency; stage++) begin
      line_tag[stage] <= line_tag[stage-1];
    end
  end

  // the source buffer answers one cycle after its address
  assign src_req_valid = line_valid[Latency-2];
  assign src_req_group = line_tag[Latency-2].group;

  // absolute differences
  always_ff @(posedge clk) begin
    for (int row = 0; row < Rows; row++) begin
      for (int col = 0; col < Cols; col++) begin
        if (win_pixels[row][col] > src_pixels[row][col]) begin
          diff_q[row][col] <= win_pixels[row][col] - src_pixels[row][col];
        end else begin
          diff_q[row][col] <= src_pixels[row][col] - win_pixels[row][col];
        end
      end
    end
    diff_tag <= line_tag[Latency-1];
  end

  // sums of four
  always_ff @(posedge clk) begin
    for (int row = 0; row < Rows; row++) begin
      for (int quad = 0; quad < Quads; quad++) begin
        quad_q[row][quad] <= QuadW'(diff_q[row][4*quad]) + QuadW'(diff_q[row][4*quad+1])
            + QuadW'(diff_q[row][4*quad+2]) + QuadW'(diff_q[row][4*quad+3]);
      end
    end
    quad_tag <= diff_tag;
  end

  // row sums
  always_ff @(posedge clk) begin
    for (int row = 0; row < Rows; row++) begin
      row_q[row] <= RowW'(quad_q[row][0]) + RowW'(quad_q[row][1]) + RowW'(quad_q[row][2])
          + RowW'(quad_q[row][3]);
      for (int half = 0; half < 2; half++) begin
        half_q[row][half] <= HalfW'(quad_q[row][2*half]) + HalfW'(quad_q[row][2*half+1]);
      end
    end
    row_tag <= quad_tag;
  end

  // group sum
  always_ff @(posedge clk) begin
    group_q   <= GroupW'(row_q[0]) + GroupW'(row_q[1]) + GroupW'(row_q[2]) + GroupW'(row_q[3]);
    group_tag <= row_tag;
    for (int half = 0; half < 2; half++) begin
      half_group_q[half] <= HalfGroupW'(half_q[0][half]) + HalfGroupW'(half_q[1][half]) +
          HalfGroupW'(half_q[2][half]) + HalfGroupW'(half_q[3][half]);
    end
  end

  // quadrants: groups 0 and 1 give the upper two, groups 2 and 3 the lower
  // two, and the largest leaves a cycle after the candidate's SAD
  always_ff @(posedge clk) begin
    if (group_valid && !group_tag.group[0]) begin
      half_first_q <= half_group_q;
    end
    if (group_valid && group_tag.group[0]) begin
      for (int half = 0; half < 2; half++) begin
        quadrant_q[half] <= QuadSadW'(half_first_q[half]) + QuadSadW'(half_group_q[half]);
      end
    end
    if (top_done_q) begin
      top_max_q <= (quadrant_q[0] > quadrant_q[1]) ? quadrant_q[0] : quadrant_q[1];
    end
    if (out_valid) begin
      logic [QuadSadW-1:0] bottom_max;
      bottom_max = (quadrant_q[0] > quadrant_q[1]) ? quadrant_q[0] : quadrant_q[1];
      out_quad_sad <= (top_max_q > bottom_max) ? top_max_q : bottom_max;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      top_done_q <= 1'b0;
    end else begin
      top_done_q <= group_valid && (group_tag.group == 2'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      diff_valid  <= 1'b0;
      quad_valid  <= 1'b0;
      row_valid   <= 1'b0;
      group_valid <= 1'b0;
    end else begin
      diff_valid  <= line_valid[Latency-1];
      quad_valid  <= diff_valid;
      row_valid   <= quad_valid;
      group_valid <= row_valid;
    end
  end

  // candidate accumulation over four groups
  assign acc_next = ((group_tag.group == 2'd0) ? '0 : acc_q) + SadW'(group_q);

  always_ff @(posedge clk) begin
    if (group_valid) begin
      acc_q <= acc_next;
    end
    out_sad <= acc_next;
    out_tag <= group_tag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= group_valid && (group_tag.group == 2'(GroupsPerCand - 1));
    end
  end

  // motion vector cost, four cycles from the difference stage
  gv_ime_mvcost u_mvcost (
      .clk    (clk),
      .pos_x  (diff_tag.x),
      .pos_y  (diff_tag.y),
      .mvp_x  (mvp_x),
      .mvp_y  (mvp_y),
      .lambda (lambda),
      .mv_cost(out_mv_cost)
  );

endmodule
