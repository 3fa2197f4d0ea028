module gv_s3_chk
  import gv_pkg::*;
  import gv_s3_pkg::*;
#(
    parameter int unsigned MbBudget = 600
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         flush,
    input logic          [  EpochW-1:0] epoch,
    input logic                         s2_valid,
    input logic                         s2_ready,
    input gv_mb_rec_t                   s2_rec,
    input gv_s2_dec_t                   s2_dec,
    input logic                         pred_rd_valid,
    input logic                         release_buf,
    input logic                         src_req_valid,
    input logic                         src_req_ready,
    input logic          [ MbAddrW-1:0] src_req_mb_addr,
    input logic          [         4:0] src_req_row,
    input logic                         src_rsp_valid,
    input logic                         src_release,
    input logic          [ MbAddrW-1:0] src_release_mb_addr,
    input logic                         row_req_valid,
    input logic                         nbr_req_valid,
    input logic                         recq_ready,
    input logic                         recq_begin,
    input logic          [ MbAddrW-1:0] recq_begin_addr,
    input logic                         recq_blk_valid,
    input logic          [         1:0] recq_blk_plane,
    input logic          [         3:0] recq_blk_pos,
    input logic                         recq_end,
    input logic                         syn_valid,
    input logic                         syn_ready,
    input gv_mb_syntax_t                syn,
    input logic                         idle,
    input logic                         lvl_we,
    input logic          [   LvlBlkW:0] lvl_waddr,
    input logic          [LvlWordW-1:0] lvl_wdata,
    input logic                         pcm,
    input logic                         syn_bank,
    input logic                         intra_start,
    input i16_mode_e                    i16_mode,
    input chroma_mode_e                 chroma_mode,
    input logic                         avail_left,
    input logic                         avail_above,
    input logic                         avail_corner
);

  localparam int unsigned CycleW = 16;

  logic                accept;
  logic                taken;
  logic                in_mb;
  logic [ MbAddrW-1:0] mb_addr;
  logic [MbBlocks-1:0] blk_seen;
  logic [  CycleW-1:0] cycles;
  logic [         1:0] owed;
  logic                level_in_range;
  logic [         4:0] blk_slot;
  logic                i16_ok;
  logic                chroma_ok;

  assign accept = s2_valid && s2_ready;
  assign taken  = accept && (s2_rec.epoch == epoch);

  always_comb begin
    level_in_range = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if ($signed(
              lvl_wdata[StoredLevelW*lane+:StoredLevelW]
          ) > LevelClamp || $signed(
              lvl_wdata[StoredLevelW*lane+:StoredLevelW]
          ) < -LevelClamp) begin
        level_in_range = 1'b0;
      end
    end
  end

  always_comb begin
    unique case (recq_blk_plane)
      2'd1:    blk_slot = 5'd16 + 5'(recq_blk_pos[1:0]);
      2'd2:    blk_slot = 5'd20 + 5'(recq_blk_pos[1:0]);
      default: blk_slot = 5'(recq_blk_pos);
    endcase
  end

  assign i16_ok = (i16_mode != I16_VERTICAL || avail_above) &&
      (i16_mode != I16_HORIZONTAL || avail_left) &&
      (i16_mode != I16_PLANE || (avail_above && avail_left && avail_corner));
  assign chroma_ok = (chroma_mode != CHROMA_VERTICAL || avail_above) &&
      (chroma_mode != CHROMA_HORIZONTAL || avail_left) &&
      (chroma_mode != CHROMA_PLANE || (avail_above && avail_left && avail_corner));

  // MB between recq_begin and recq_end, its blocks and its cycles
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_mb    <= 1'b0;
      blk_seen <= '0;
      cycles   <= '0;
    end else begin
      if (recq_begin) begin
        in_mb    <= 1'b1;
        mb_addr  <= recq_begin_addr;
        blk_seen <= '0;
        cycles   <= '0;
      end else begin
        if (recq_end) begin
          in_mb <= 1'b0;
        end
        if (in_mb && !(src_req_valid && !src_req_ready) && cycles != '1) begin
          cycles <= cycles + 1'b1;
        end
        if (recq_blk_valid) begin
          blk_seen[blk_slot] <= 1'b1;
        end
      end
    end
  end

  // prediction buffers handed over with a decision and not yet released
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      owed <= '0;
    end else begin
      owed <= owed + 2'(taken && s2_dec.pred_valid) - 2'(release_buf);
    end
  end

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s2_ready || pred_rd_valid || release_buf ||
      src_req_valid || src_release || row_req_valid || nbr_req_valid || recq_begin ||
      recq_blk_valid || recq_end || syn_valid))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {
        s2_ready,
        pred_rd_valid,
        release_buf,
        src_req_valid,
        src_release,
        row_req_valid,
        nbr_req_valid,
        recq_begin,
        recq_blk_valid,
        recq_end,
        syn_valid,
        idle
      }
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  // decisions
  a_flush_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !s2_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_kind_supported :
  assert property (@(posedge clk) disable iff (!rst_n) taken |->
      (s2_dec.kind inside {MB_P_SKIP, MB_P_L0, MB_I16, MB_I_PCM}))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_inter_has_pred :
  assert property (@(posedge clk) disable iff (!rst_n) taken &&
      (s2_dec.kind inside {MB_P_SKIP, MB_P_L0}) |-> s2_dec.pred_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_modes_available :
  assert property (@(posedge clk) disable iff (!rst_n) intra_start |-> i16_ok && chroma_ok)
  else gv_chk_pkg::fail($sformatf("%m"));

  // prediction buffer reads and releases
  a_release_owed :
  assert property (@(posedge clk) disable iff (!rst_n || flush) release_buf |-> owed != '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pred_rd_valid |-> owed != '0)
  else gv_chk_pkg::fail($sformatf("%m"));

  // source reads
  a_src_hold :
  assert property (@(posedge clk) disable iff (!rst_n) src_req_valid && !src_req_ready |=>
      flush || (src_req_valid && $stable(
      src_req_mb_addr
  ) && $stable(
      src_req_row
  )))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_src_response :
  assert property (@(posedge clk) disable iff (!rst_n) src_req_valid && src_req_ready |=>
      src_rsp_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_src_release_addr :
  assert property (@(posedge clk) disable iff (!rst_n) src_release |->
      in_mb && src_release_mb_addr == mb_addr)
  else gv_chk_pkg::fail($sformatf("%m"));

  // one begin and end pair per MB, every block once in between
  a_begin_ready :
  assert property (@(posedge clk) disable iff (!rst_n) recq_begin |-> recq_ready && !in_mb)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_blk_in_mb :
  assert property (@(posedge clk) disable iff (!rst_n) recq_blk_valid |->
      in_mb && !recq_end && !blk_seen[blk_slot])
  else gv_chk_pkg::fail($sformatf("%m"));

  a_end_complete :
  assert property (@(posedge clk) disable iff (!rst_n) recq_end |-> in_mb && (&blk_seen))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_budget :
  assert property (@(posedge clk) disable iff (!rst_n) in_mb |-> cycles <= CycleW'(MbBudget))
  else gv_chk_pkg::fail($sformatf("%m"));

  // syntax and level buffer
  a_syn_stable :
  assert property (@(posedge clk) disable iff (!rst_n) syn_valid && !syn_ready |=>
      syn_valid && $stable(
      syn
  ) && $stable(
      syn_bank
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_lvl_owner :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_we |->
      !(syn_valid && lvl_waddr[LvlBlkW] == syn_bank))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_lvl_clamp :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_we && !pcm |-> level_in_range)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_lvl_block :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_we |->
      lvl_waddr[LvlBlkW-1:0] < LvlBlkW'(BlkCr0 + 4))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !in_mb && !syn_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
