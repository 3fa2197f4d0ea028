module gv_tq_lvl
  import gv_pkg::*;
  import gv_tq_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the block record is shared by every stage, and this one needs no qp
    input  gv_tq_meta_t            in_meta,
    // verilator lint_on UNUSEDSIGNAL
    input  logic signed [LvlW-1:0] in_level [Lanes],
    output logic                   lvl_valid,
    output gv_tq_lvl_t             lvl,
    output logic                   cbp_valid,
    output gv_tq_cbp_t             cbp
);

  logic [  Lanes-1:0] nonzero;
  logic [    TcW-1:0] total;
  logic               any_nonzero;
  logic               chroma_dc;
  logic               mb_end;
  logic [BlkNumW-1:0] blk;

  logic [        3:0] acc_luma;
  logic               acc_i16;
  logic               acc_i16_ac;
  logic               acc_chroma_ac;
  logic               acc_chroma_dc;
  logic [        3:0] next_luma;
  logic               next_i16;
  logic               next_i16_ac;
  logic               next_chroma_ac;
  logic               next_chroma_dc;

  assign chroma_dc = in_meta.dc && (in_meta.kind == TQ_CB || in_meta.kind == TQ_CR);
  assign mb_end = in_meta.last && (in_meta.dc || !in_meta.closes);

  // level buffer block number
  always_comb begin
    unique case (in_meta.kind)
      TQ_CB:   blk = in_meta.dc ? BlkNumW'(BlkCbDc) : BlkNumW'(BlkCb0) + BlkNumW'(in_meta.idx[1:0]);
      TQ_CR:   blk = in_meta.dc ? BlkNumW'(BlkCrDc) : BlkNumW'(BlkCr0) + BlkNumW'(in_meta.idx[1:0]);
      default: blk = in_meta.dc ? BlkNumW'(BlkLumaDc) : BlkNumW'(BlkLuma0) + BlkNumW'(in_meta.idx);
    endcase
  end

  // nonzero flags and total_coeff
  always_comb begin
    total = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      nonzero[lane] = (in_level[lane] != '0);
      total = total + TcW'(nonzero[lane]);
    end
    any_nonzero = |nonzero;
  end

  // scan order, chroma dc stays in its 2x2 raster order
  always_ff @(posedge clk) begin
    lvl.blk    <= blk;
    lvl.nz     <= any_nonzero;
    lvl.total  <= total;
    lvl.mb_end <= mb_end;
    for (int index = 0; index < Lanes; index++) begin
      if (chroma_dc) begin
        lvl.level[index] <= LevelW'(in_level[index]);
      end else begin
        lvl.level[index] <= LevelW'(in_level[ZigzagLane[index]]);
      end
    end
  end

  // coded block pattern of the MB
  always_comb begin
    next_luma      = acc_luma;
    next_i16       = acc_i16;
    next_i16_ac    = acc_i16_ac;
    next_chroma_ac = acc_chroma_ac;
    next_chroma_dc = acc_chroma_dc;
    unique case (in_meta.kind)
      TQ_LUMA4: next_luma[in_meta.idx[3:2]] = acc_luma[in_meta.idx[3:2]] || any_nonzero;
      TQ_LUMA16: begin
        next_i16 = 1'b1;
        if (!in_meta.dc) begin
          next_i16_ac = acc_i16_ac || any_nonzero;
        end
      end
      default: begin
        if (in_meta.dc) begin
          next_chroma_dc = acc_chroma_dc || any_nonzero;
        end else begin
          next_chroma_ac = acc_chroma_ac || any_nonzero;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lvl_valid     <= 1'b0;
      cbp_valid     <= 1'b0;
      cbp           <= '0;
      acc_luma      <= '0;
      acc_i16       <= 1'b0;
      acc_i16_ac    <= 1'b0;
      acc_chroma_ac <= 1'b0;
      acc_chroma_dc <= 1'b0;
    end else begin
      lvl_valid <= in_valid;
      cbp_valid <= in_valid && mb_end;
      if (in_valid) begin
        if (mb_end) begin
          cbp.luma      <= next_i16 ? {4{next_i16_ac}} : next_luma;
          cbp.chroma    <= next_chroma_ac ? 2'd2 : (next_chroma_dc ? 2'd1 : 2'd0);
          acc_luma      <= '0;
          acc_i16       <= 1'b0;
          acc_i16_ac    <= 1'b0;
          acc_chroma_ac <= 1'b0;
          acc_chroma_dc <= 1'b0;
        end else begin
          acc_luma      <= next_luma;
          acc_i16       <= next_i16;
          acc_i16_ac    <= next_i16_ac;
          acc_chroma_ac <= next_chroma_ac;
          acc_chroma_dc <= next_chroma_dc;
        end
      end
    end
  end

endmodule
