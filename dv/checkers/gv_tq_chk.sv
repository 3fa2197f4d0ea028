module gv_tq_chk
  import gv_pkg::*;
  import gv_tq_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input gv_tq_blk_t       in_blk,
    input logic             lvl_valid,
    input gv_tq_lvl_t       lvl,
    input logic             rec_valid,
    input gv_tq_rec_t       rec,
    input logic             cbp_valid,
    input gv_tq_cbp_t       cbp,
    input logic             idle,
    input logic             accept,
    input logic             in_closes,
    input logic       [2:0] busy,
    input logic             bubble,
    input logic             coef_valid,
    input logic             had_valid,
    input logic             bypass_valid,
    input logic             rp_valid,
    input logic             dcrec_valid,
    input logic             queue_ready
);

  logic [TcW-1:0] level_count;
  logic           level_nonzero;
  logic           level_in_range;
  logic           chroma_dc_block;
  logic           ac_block;
  logic [    2:0] in_group;
  logic [    2:0] in_group_q;

  always_comb begin
    level_count    = '0;
    level_in_range = 1'b1;
    for (int index = 0; index < Lanes; index++) begin
      level_count = level_count + TcW'(lvl.level[index] != '0);
      if ($signed(lvl.level[index]) > LevelClamp || $signed(lvl.level[index]) < -LevelClamp) begin
        level_in_range = 1'b0;
      end
    end
    level_nonzero   = (level_count != '0);
    chroma_dc_block = (lvl.blk == BlkNumW'(BlkCbDc)) || (lvl.blk == BlkNumW'(BlkCrDc));
    ac_block        = (lvl.blk >= BlkNumW'(BlkCb0));
  end

  always_comb begin
    in_group = '0;
    unique case (in_blk.kind)
      TQ_LUMA16: in_group[0] = 1'b1;
      TQ_CB:     in_group[1] = 1'b1;
      TQ_CR:     in_group[2] = 1'b1;
      default:   ;
    endcase
  end

  // block input handshake
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_blk
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_in_qp_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_blk.qp <= QpMax)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  // admission
  a_accept_group_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> ((in_blk.kind == TQ_LUMA4) ? (busy == '0) : ((busy & in_group) == '0)))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_accept_not_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !bubble)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_dc_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) had_valid |-> !coef_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_inverse_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(bypass_valid && rp_valid))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_group_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) dcrec_valid |-> queue_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_close_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && in_closes |=> (busy & in_group_q) != '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  always_ff @(posedge clk) begin
    in_group_q <= in_group;
  end

  // level port
  a_lvl_nz :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_valid |-> lvl.nz == level_nonzero)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_lvl_total :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_valid |-> lvl.total == level_count)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_lvl_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_valid |-> level_in_range)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_lvl_block_range :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_valid |-> lvl.blk <= BlkNumW'(26))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_lvl_chroma_dc_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_valid && chroma_dc_block |-> lvl.total <= TcW'(4) && lvl.level[15:4] == '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_lvl_chroma_ac :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_valid && ac_block |-> lvl.level[0] == '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_cbp_chroma :
  assert property (@(posedge clk) disable iff (!rst_n) cbp_valid |-> cbp.chroma != 2'd3)
  else gv_chk_pkg::fail($sformatf("%m"));

  // outputs are known out of reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_ready, lvl_valid, rec_valid, cbp_valid, idle}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !lvl_valid && !rec_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
