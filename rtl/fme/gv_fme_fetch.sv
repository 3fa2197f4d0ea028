module gv_fme_fetch
  import gv_pkg::*;
  import gv_fme_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             pass_valid,
    output logic                             pass_ready,
    input  gv_fme_pass_t                     pass_in,
           gv_win_rd_if.client               win,
    output logic                             row_valid,
    output ref_row_t                         row_pels,
    output gv_fme_pass_t                     row_pass,
    output logic               [RowIdxW-1:0] row_index
);

  localparam int unsigned GroupW = 3;
  localparam int unsigned GapW = 3;

  // request side
  logic active;
  gv_fme_pass_t cur_pass;
  logic [GroupW-1:0] group;
  logic right_half;
  logic [GapW-1:0] gap;
  logic gap_ok;
  logic req_want;
  logic req_fire;
  logic last_req;
  logic signed [WinOffXW-1:0] base_x;
  logic signed [WinOffYW-1:0] base_y;
  logic [WinOffYW-1:0] group_row;

  assign base_x = WinOffXW'(cur_pass.mv_x >>> 2);
  assign base_y = WinOffYW'(cur_pass.mv_y >>> 2);
  assign group_row = (group == GroupW'(PassGroups - 1)) ? WinOffYW'(LastGroupRow)
                                                        : WinOffYW'({group, 2'b00});
  assign gap_ok = (gap >= GapW'(GroupGap));
  assign req_want = active && (!right_half || gap_ok);
  assign win.req_valid = rst_n && req_want;
  assign win.req_x = right_half ? base_x + WinOffXW'(RightReadX) : base_x - WinOffXW'(2);
  assign win.req_y = base_y - WinOffYW'(2) + group_row;
  // the window is not ready in reset, so the fire leaves out the reset term
  assign req_fire = req_want && win.req_ready;
  assign last_req = right_half && (group == GroupW'(PassGroups - 1));
  assign pass_ready = !active || (req_fire && last_req);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active     <= 1'b0;
      group      <= '0;
      right_half <= 1'b0;
      gap        <= GapW'(GroupGap);
    end else begin
      if (req_fire && right_half) begin
        gap <= GapW'(1);
      end else if (!gap_ok) begin
        gap <= gap + 1'b1;
      end
      if (pass_valid && pass_ready) begin
        active     <= 1'b1;
        group      <= '0;
        right_half <= 1'b0;
      end else if (req_fire) begin
        right_half <= !right_half;
        if (right_half) begin
          group <= group + 1'b1;
        end
        if (last_req) begin
          active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_valid && pass_ready) begin
      cur_pass <= pass_in;
    end
  end

  // responses, WinReadLatency cycles after the handshake
  typedef struct packed {
    logic              right_half;
    logic [GroupW-1:0] group;
    gv_fme_pass_t      pass;
  } rsp_tag_t;

  logic [WinReadLatency-1:0] rsp_valid_q;
  rsp_tag_t [WinReadLatency-1:0] rsp_tag_q;
  rsp_tag_t rsp_tag;
  logic rsp_take;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= {rsp_valid_q[WinReadLatency-2:0], req_fire};
    end
  end

  always_ff @(posedge clk) begin
    rsp_tag_q <= {rsp_tag_q[WinReadLatency-2:0], rsp_tag_t'{right_half, group, cur_pass}};
  end

  assign rsp_tag  = rsp_tag_q[WinReadLatency-1];
  assign rsp_take = rsp_valid_q[WinReadLatency-1];

  // the left block waits for its right half
  logic [3:0][15:0][7:0] left_block;

  always_ff @(posedge clk) begin
    if (rsp_take && !rsp_tag.right_half) begin
      left_block <= win.rsp_pixels;
    end
  end

  // group of four rows, drained one row per cycle
  logic grp_valid;
  logic [1:0] grp_row;
  logic [GroupW-1:0] grp_index;
  gv_fme_pass_t grp_pass;
  logic [3:0][RefCols-1:0][7:0] grp_rows;
  logic load_group;

  assign load_group = rsp_take && rsp_tag.right_half;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      grp_valid <= 1'b0;
      grp_row   <= '0;
    end else if (load_group) begin
      grp_valid <= 1'b1;
      grp_row   <= '0;
    end else if (grp_valid) begin
      grp_row <= grp_row + 1'b1;
      if (grp_row == 2'd3) begin
        grp_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_group) begin
      grp_index <= rsp_tag.group;
      grp_pass  <= rsp_tag.pass;
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 16; c++) begin
          grp_rows[r][c] <= left_block[r][c];
        end
        for (int c = 16; c < RefCols; c++) begin
          grp_rows[r][c] <= win.rsp_pixels[r][c-5];
        end
      end
    end
  end

  // group 5 adds only its last row
  logic last_group;

  assign last_group = (grp_index == GroupW'(PassGroups - 1));
  assign row_valid  = grp_valid && (!last_group || (grp_row == 2'd3));
  assign row_pels   = grp_rows[grp_row];
  assign row_pass   = grp_pass;
  assign row_index  = last_group ? RowIdxW'(PassRows - 1) : RowIdxW'({grp_index, grp_row});

endmodule
