module gv_dbf_out
  import gv_pkg::*;
  import gv_dbf_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 active,
    input  seg_e                                 seg,
    input  logic                                 seg_started,
    input  logic           [           MbXW-1:0] mb_x,
    input  logic                                 last_row,
    input  logic           [        StrideW-1:0] stride,
    input  logic           [          AddrW-1:0] luma_row_addr,
    input  logic           [          AddrW-1:0] luma_top_addr,
    input  logic           [          AddrW-1:0] chroma_row_addr,
    input  logic           [          AddrW-1:0] chroma_top_addr,
    input  logic           [       AxiDataW-1:0] out_data,
    output logic                                 out_chroma,
    output logic           [                1:0] out_region,
    output logic           [                3:0] tile_row,
    output logic                                 seg_done,
    output logic                                 stage_line_we,
    output logic                                 stage_line_chroma,
    output logic           [  LumaLineAddrW-1:0] stage_luma_addr,
    output logic           [ChromaLineAddrW-1:0] stage_chroma_addr,
    output logic           [       AxiDataW-1:0] stage_data,
    output logic                                 empty,
           gv_wr_if.client                       wr
);

  localparam int unsigned HalfW = AddrW / 2;
  localparam logic [2:0] LineSteps = 3'd6;
  localparam logic [1:0] RegionTop = 2'd0;
  localparam logic [1:0] RegionLeft = 2'd1;
  localparam logic [1:0] RegionCur = 2'd2;

  logic [  HalfW:0] seg_start_low;
  logic [HalfW-1:0] seg_start_high;
  logic [HalfW-1:0] out_low;
  logic [HalfW-1:0] out_high;
  logic             out_carry;
  logic [      3:0] out_row;
  logic [      3:0] out_row_last;
  logic [      2:0] line_count;
  logic             out_beat;
  logic             out_fetch;
  logic             line_write;
  logic             line_step;
  logic             stage_free;
  logic             stage_valid;
  logic [AddrW-1:0] stage_addr;
  logic             push_ready;
  logic             queue_empty;
  logic [AddrW-1:0] seg_base;
  logic [ MbXW-1:0] seg_col;
  logic [      3:0] seg_first_row;

  assign out_beat = active && seg_started && !seg_is_line(seg) && (seg != SEG_EDGE);
  assign stage_free = !stage_valid || push_ready;
  assign out_fetch = out_beat && stage_free;
  assign line_write = active && seg_started && seg_is_line(seg);
  assign line_step = line_write && !stage_valid;
  assign seg_done = active && seg_started && (seg_is_line(
      seg
  ) ? ((line_count == LineSteps - 1) && line_step) :
      ((out_row == out_row_last) && (out_fetch || (seg == SEG_EDGE))));
  assign empty = queue_empty && !stage_valid;

  // segment geometry
  always_comb begin
    out_chroma = 1'b0;
    out_region = RegionCur;
    seg_base = luma_row_addr;
    seg_col = mb_x;
    seg_first_row = 4'd0;
    out_row_last = last_row ? 4'd15 : 4'd12;
    case (seg)
      SEG_TOP_LUMA: begin
        out_region = RegionTop;
        seg_base = luma_top_addr;
        seg_first_row = 4'd1;
        out_row_last = 4'd3;
      end
      SEG_TOP_CHROMA: begin
        out_chroma = 1'b1;
        out_region = RegionTop;
        seg_base = chroma_top_addr;
        seg_first_row = 4'd1;
        out_row_last = 4'd1;
      end
      SEG_LEFT_LUMA: begin
        out_region = RegionLeft;
        seg_col = mb_x - 1'b1;
      end
      SEG_LEFT_CHROMA: begin
        out_chroma = 1'b1;
        out_region = RegionLeft;
        seg_base = chroma_row_addr;
        seg_col = mb_x - 1'b1;
        out_row_last = last_row ? 4'd7 : 4'd6;
      end
      SEG_CUR_LUMA: begin
      end
      SEG_CUR_CHROMA: begin
        out_chroma = 1'b1;
        seg_base = chroma_row_addr;
        out_row_last = last_row ? 4'd7 : 4'd6;
      end
      SEG_LINE_LEFT, SEG_LINE_CUR: begin
        out_region = (seg == SEG_LINE_LEFT) ? RegionLeft : RegionCur;
        out_chroma = (line_count >= 3'd4);
      end
      default: begin
        out_row_last = 4'd0;
      end
    endcase
  end

  // line segments store luma rows 12 to 15, then chroma rows 6 and 7
  always_comb begin
    if (!seg_is_line(seg)) begin
      tile_row = out_row;
    end else if (line_count < 3'd4) begin
      tile_row = 4'd12 + 4'(line_count);
    end else begin
      tile_row = 4'd2 + 4'(line_count);
    end
  end

  always_ff @(posedge clk) begin
    seg_start_low  <= {1'b0, seg_base[HalfW-1:0]} + (HalfW + 1)'({seg_col, 4'b0});
    seg_start_high <= seg_base[AddrW-1:HalfW];
  end

  // row and address counters are loaded at the start of every segment
  always_ff @(posedge clk) begin
    if (active) begin
      if (!seg_started) begin
        out_row   <= seg_first_row;
        out_low   <= seg_start_low[HalfW-1:0];
        out_high  <= seg_start_high;
        out_carry <= seg_start_low[HalfW];
      end else if (out_fetch) begin
        out_row <= out_row + 1'b1;
        {out_carry, out_low} <= {1'b0, out_low} + {1'b0, stride};
        out_high <= out_high + HalfW'(out_carry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_count <= '0;
    end else if (active) begin
      if (!seg_started) begin
        line_count <= '0;
      end else if (line_step) begin
        line_count <= line_count + 1'b1;
      end
    end
  end

  // output stage between the tile row mux and the line buffers and write queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= 1'b0;
      stage_line_we <= 1'b0;
    end else begin
      stage_line_we <= line_step;
      if (out_fetch) begin
        stage_valid <= 1'b1;
      end else if (push_ready) begin
        stage_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_fetch || line_step) begin
      stage_data <= out_data;
    end
    if (out_fetch) begin
      stage_addr <= {out_high + HalfW'(out_carry), out_low};
    end
    if (line_step) begin
      stage_line_chroma <= out_chroma;
      if (seg == SEG_LINE_LEFT) begin
        stage_luma_addr   <= {mb_x - 1'b1, line_count[1:0]};
        stage_chroma_addr <= {mb_x - 1'b1, line_count[0]};
      end else begin
        stage_luma_addr   <= {mb_x, line_count[1:0]};
        stage_chroma_addr <= {mb_x, line_count[0]};
      end
    end
  end

  gv_dbf_wrq u_wrq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_valid),
      .push_ready(push_ready),
      .push_addr (stage_addr),
      .push_data (stage_data),
      .wr        (wr),
      .empty     (queue_empty)
  );

endmodule
