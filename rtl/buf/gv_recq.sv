module gv_recq
  import gv_pkg::*;
  import gv_dbf_pkg::*;
  import gv_buf_pkg::*;
#(
    parameter int unsigned Slots = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               run_start,
    input  gv_pic_t                            run_pic,
           gv_flush_if.dst                     flush,
           gv_commit_if.dst                    commit,
    output logic                               mb_ready,
    input  logic                               mb_begin,
    input  logic            [MbAddrW-1:0]      mb_begin_addr,
    input  logic            [ EpochW-1:0]      mb_begin_epoch,
    input  logic                               blk_valid,
    input  logic            [        1:0]      blk_plane,
    input  logic            [        3:0]      blk_pos,
    input  logic            [       15:0][7:0] blk_pix,
    input  logic                               mb_end,
    input  gv_dbf_mb_t                         mb_dbf,
    output logic                               row_wr_valid,
    output logic            [   MbXW-1:0]      row_wr_mb_x,
    output logic            [   MbYW-1:0]      row_wr_mb_y,
    output logic            [       15:0][7:0] row_wr_luma,
    output logic            [       15:0][7:0] row_wr_chroma,
    input  logic                               close_fill,
    input  logic                               fill_blank,
           gv_rd_if.dma                        win_rd,
           gv_rd_if.client                     ref_rd,
           gv_dbf_in_if.src                    dbf,
    output logic                               idle
);

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned CopyBase = RecBlockRows * Slots;
  localparam int unsigned Depth = RecBlockRows * (Slots + CopySlots);
  localparam int unsigned RamAddrW = $clog2(Depth);
  localparam logic [7:0] FillSample = 8'd128;

  typedef logic [3:0][31:0] part_row_t;

  // queue, oldest first: handed to the filter < row written < committed <
  // complete < assembling
  logic [PtrW-1:0] dbf_ptr;
  logic [PtrW-1:0] row_ptr;
  logic [PtrW-1:0] commit_ptr;
  logic [PtrW-1:0] wr_ptr;
  logic assembling;
  logic [SlotW-1:0] wr_slot;
  logic [SlotW-1:0] commit_slot;
  logic [SlotW-1:0] row_slot;
  logic [SlotW-1:0] dbf_slot;

  logic [Slots-1:0][MbAddrW-1:0] slot_mb_addr;
  logic [Slots-1:0][EpochW-1:0] slot_epoch;
  logic [Slots-1:0] slot_ended;
  gv_dbf_mb_t slot_rec[Slots];
  part_row_t bottom_luma[Slots];
  part_row_t bottom_chroma[Slots];

  // picture and commit tracking, for the fill after an early close
  logic [MbXW-1:0] pic_cols;
  logic [MbRowsW-1:0] pic_rows;
  logic [JobIdW-1:0] pic_job;
  logic pic_copy;
  logic [QpW-1:0] pic_qp;
  logic [AddrW-1:0] pic_ref_base;
  logic [StrideW-1:0] pic_stride;
  logic pic_known;
  logic expect_first;
  logic [MbXW-1:0] last_x;
  logic [MbYW-1:0] last_y;
  logic undo_expect;
  logic [MbXW-1:0] undo_x;
  logic [MbYW-1:0] undo_y;
  logic fill_pending;
  logic [PtrW-1:0] fill_at;
  logic [MbXW-1:0] fill_x;
  logic [MbYW-1:0] fill_y;
  logic [MbXW-1:0] fill_cols;
  logic [MbRowsW-1:0] fill_rows;
  logic fill_copy;
  logic [QpW-1:0] fill_qp;
  logic [AddrW-1:0] fill_ref_base;
  logic [StrideW-1:0] fill_stride;

  // reference copy for the fill of a P picture
  logic copy_pending;
  logic copy_start;
  logic copy_take;
  logic copy_filled;
  logic copy_read_slot;
  logic copy_wr_en;
  logic copy_wr_slot;
  logic [RecBlockRowW-1:0] copy_wr_block_row;
  logic [RecBanks-1:0][AxiDataW-1:0] copy_wr_data;
  logic copy_busy;
  logic copy_owned;

  logic begin_accept;
  logic in_mb;
  logic end_accept;
  logic blk_accept;
  logic commit_target;
  logic commit_hit;
  logic early_commit;
  logic commit_keep;
  logic row_go;
  logic fill_active;
  logic fill_ready;
  logic dbf_take;
  gv_dbf_mb_t fill_rec;

  assign wr_slot = wr_ptr[SlotW-1:0];
  assign commit_slot = commit_ptr[SlotW-1:0];
  assign row_slot = row_ptr[SlotW-1:0];
  assign dbf_slot = dbf_ptr[SlotW-1:0];

  assign mb_ready = rst_n && !assembling && !copy_pending && !copy_busy &&
      (PtrW'(wr_ptr - dbf_ptr) < PtrW'(Slots));
  assign begin_accept = mb_ready && mb_begin && (mb_begin_epoch == flush.epoch) && !flush.flush;
  assign in_mb = assembling || begin_accept;
  assign blk_accept = blk_valid && in_mb && !flush.flush;
  assign end_accept = mb_end && in_mb && !flush.flush;

  // commits arrive in coding order, so only the oldest uncommitted MB can match;
  // a commit may overtake the end of its own MB
  assign commit_target = (wr_ptr + PtrW'(assembling)) != commit_ptr;
  assign commit_hit = commit.valid && (commit.commit.kind == COMMIT_OK) && commit_target &&
      (slot_mb_addr[commit_slot] == commit.commit.rec.mb_addr) &&
      (slot_epoch[commit_slot] == commit.commit.rec.epoch);
  assign early_commit = assembling && (commit_ptr == wr_ptr + 1'b1);
  assign commit_keep = commit_hit && !(flush.flush && assembling && (commit_ptr == wr_ptr));

  assign row_go = (row_ptr != commit_ptr) && slot_ended[row_slot];
  assign fill_active = fill_pending && (dbf_ptr == fill_at);
  assign fill_ready = !fill_copy || copy_filled;
  assign dbf_take = dbf.valid && dbf.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      commit_ptr <= '0;
      row_ptr <= '0;
      dbf_ptr <= '0;
      assembling <= 1'b0;
    end else begin
      if (flush.flush) begin
        assembling <= 1'b0;
        if (early_commit) begin
          commit_ptr <= wr_ptr;
        end else begin
          commit_ptr <= commit_ptr + PtrW'(commit_keep);
          wr_ptr <= commit_ptr + PtrW'(commit_keep);
        end
      end else begin
        if (end_accept) begin
          assembling <= 1'b0;
          wr_ptr <= wr_ptr + 1'b1;
        end else if (begin_accept) begin
          assembling <= 1'b1;
        end
        if (commit_hit) begin
          commit_ptr <= commit_ptr + 1'b1;
        end
      end
      if (row_go) begin
        row_ptr <= row_ptr + 1'b1;
      end
      if (dbf_take && !fill_active) begin
        dbf_ptr <= dbf_ptr + 1'b1;
      end
    end
  end

  // per-slot record
  always_ff @(posedge clk) begin
    if (begin_accept) begin
      slot_mb_addr[wr_slot] <= mb_begin_addr;
      slot_epoch[wr_slot]   <= mb_begin_epoch;
      slot_ended[wr_slot]   <= 1'b0;
    end
    if (end_accept) begin
      slot_rec[wr_slot]   <= mb_dbf;
      slot_ended[wr_slot] <= 1'b1;
    end
  end

  // bottom rows for the row buffer, taken from the bottom 4x4 blocks
  always_ff @(posedge clk) begin
    if (blk_accept) begin
      case (blk_plane)
        2'd0: begin
          if (blk_pos[3:2] == 2'd3) begin
            bottom_luma[wr_slot][blk_pos[1:0]] <= blk_pix[15:12];
          end
        end
        2'd1: begin
          if (blk_pos[1]) begin
            bottom_chroma[wr_slot][{1'b0, blk_pos[0]}] <= blk_pix[15:12];
          end
        end
        default: begin
          if (blk_pos[1]) begin
            bottom_chroma[wr_slot][{1'b1, blk_pos[0]}] <= blk_pix[15:12];
          end
        end
      endcase
    end
  end

  // block writes, one 4x4 block per bank word: luma block column selects the
  // bank, Cb uses banks 0 and 1 and Cr banks 2 and 3
  logic blk_we;
  logic [1:0] blk_bank;
  logic [RamAddrW-1:0] blk_addr;
  logic [AxiDataW-1:0] blk_data;
  logic [2:0] blk_row;

  always_comb begin
    case (blk_plane)
      2'd0: blk_row = {1'b0, blk_pos[3:2]};
      default: blk_row = {2'b10, blk_pos[1]};
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blk_we <= 1'b0;
    end else begin
      blk_we <= blk_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (blk_accept) begin
      blk_addr <= RamAddrW'({blk_row, wr_slot});
      blk_data <= blk_pix;
      case (blk_plane)
        2'd0: blk_bank <= blk_pos[1:0];
        2'd1: blk_bank <= {1'b0, blk_pos[0]};
        default: blk_bank <= {1'b1, blk_pos[0]};
      endcase
    end
  end

  // copy slots follow the ring slots, one block row per word
  logic [RamAddrW-1:0] copy_waddr;

  assign copy_waddr = RamAddrW'(CopyBase) + (copy_wr_slot ? RamAddrW'(RecBlockRows) : '0) +
      RamAddrW'(copy_wr_block_row);

  // sample reads of the filter
  logic [RamAddrW-1:0] pix_addr;
  logic [2:0] pix_block_row;
  logic [3:0][AxiDataW-1:0] bank_data;
  logic read_chroma;
  logic read_fill;
  logic [1:0] read_line;
  logic fill_const;

  assign fill_const = fill_active && !fill_copy;
  assign pix_block_row = dbf.pix_row[4] ? {2'b10, dbf.pix_row[2]} : {1'b0, dbf.pix_row[3:2]};
  assign pix_addr = fill_active ? RamAddrW'(CopyBase) + (copy_read_slot ? RamAddrW'(RecBlockRows) :
      '0) + RamAddrW'(pix_block_row) : RamAddrW'({pix_block_row, dbf_slot});

  // the copy runs only while S3 writes nothing, so the write port never has two users
  for (genvar b = 0; b < RecBanks; b++) begin : g_bank
    gv_ram_1r1w #(
        .Width(AxiDataW),
        .Depth(Depth)
    ) u_bank (
        .clk  (clk),
        .we   (copy_wr_en || (blk_we && (blk_bank == 2'(b)))),
        .waddr(copy_wr_en ? copy_waddr : blk_addr),
        .wdata(copy_wr_en ? copy_wr_data[b] : blk_data),
        .re   (dbf.pix_re && !fill_const),
        .raddr(pix_addr),
        .rdata(bank_data[b])
    );
  end

  always_ff @(posedge clk) begin
    if (dbf.pix_re) begin
      read_chroma <= dbf.pix_row[4];
      read_fill   <= fill_const;
      read_line   <= dbf.pix_row[1:0];
    end
  end

  always_comb begin
    logic [3:0][31:0] lines;
    for (int b = 0; b < RecBanks; b++) begin
      lines[b] = bank_data[b][32*read_line+:32];
    end
    dbf.pix_data = lines;
    if (read_chroma) begin
      for (int s = 0; s < 8; s++) begin
        dbf.pix_data[16*s+:8]   = lines[s/4][8*(s%4)+:8];
        dbf.pix_data[16*s+8+:8] = lines[2+s/4][8*(s%4)+:8];
      end
    end
    if (read_fill) begin
      dbf.pix_data = {AxiStrbW{FillSample}};
    end
  end

  // committed rows to the row buffer, in commit order
  logic row_wr_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_wr_pending <= 1'b0;
    end else begin
      row_wr_pending <= row_go;
    end
  end

  assign row_wr_valid = rst_n && row_wr_pending;

  always_ff @(posedge clk) begin
    if (row_go) begin
      row_wr_mb_x <= slot_rec[row_slot].mb_x;
      row_wr_mb_y <= slot_rec[row_slot].mb_y;
      row_wr_luma <= bottom_luma[row_slot];
      for (int s = 0; s < 8; s++) begin
        row_wr_chroma[2*s]   <= bottom_chroma[row_slot][s/4][8*(s%4)+:8];
        row_wr_chroma[2*s+1] <= bottom_chroma[row_slot][2+s/4][8*(s%4)+:8];
      end
    end
  end

  // picture of the commits, and the position after the last one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_known <= 1'b0;
      pic_copy <= 1'b0;
      expect_first <= 1'b1;
    end else begin
      if (run_start) begin
        pic_known <= 1'b1;
        pic_copy  <= (run_pic.pic_type == PIC_P) || (run_pic.pic_type == PIC_P_SKIP);
        if (!pic_known || (run_pic.job_id != pic_job)) begin
          expect_first <= 1'b1;
        end
      end
      if (flush.flush && early_commit) begin
        expect_first <= undo_expect;
      end else if (commit_keep) begin
        expect_first <= expect_first && (commit.commit.rec.mb_addr != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_start) begin
      pic_job <= run_pic.job_id;
      pic_cols <= run_pic.mb_cols;
      pic_rows <= run_pic.mb_rows;
      pic_qp <= run_pic.qp;
      pic_ref_base <= run_pic.ref_base;
      pic_stride <= run_pic.recon_stride;
    end
    if (flush.flush && early_commit) begin
      last_x <= undo_x;
      last_y <= undo_y;
    end else if (commit_keep) begin
      undo_expect <= expect_first;
      undo_x <= last_x;
      undo_y <= last_y;
      last_x <= commit.commit.rec.mb_x;
      last_y <= commit.commit.rec.mb_y;
    end
  end

  // filler records for the rest of a picture closed early, after every MB
  // committed before the close
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_pending <= 1'b0;
      fill_copy <= 1'b0;
    end else if (close_fill) begin
      fill_at <= commit_ptr;
      fill_cols <= pic_cols;
      fill_rows <= pic_rows;
      fill_copy <= pic_copy && !fill_blank;
      fill_qp <= pic_qp;
      fill_ref_base <= pic_ref_base;
      fill_stride <= pic_stride;
      if (expect_first) begin
        fill_pending <= 1'b1;
        fill_x <= '0;
        fill_y <= '0;
      end else if (last_x == pic_cols - 1'b1) begin
        fill_pending <= MbRowsW'(last_y) != pic_rows - 1'b1;
        fill_x <= '0;
        fill_y <= last_y + 1'b1;
      end else begin
        fill_pending <= 1'b1;
        fill_x <= last_x + 1'b1;
        fill_y <= last_y;
      end
    end else if (flush.flush && early_commit && fill_pending && (fill_at == commit_ptr)) begin
      fill_at <= wr_ptr;
      fill_x  <= last_x;
      fill_y  <= last_y;
    end else if (dbf_take && fill_active) begin
      if (fill_x == fill_cols - 1'b1) begin
        fill_x <= '0;
        fill_y <= fill_y + 1'b1;
        fill_pending <= MbRowsW'(fill_y) != fill_rows - 1'b1;
      end else begin
        fill_x <= fill_x + 1'b1;
      end
    end
  end

  always_comb begin
    fill_rec = '0;
    fill_rec.mb_x = fill_x;
    fill_rec.mb_y = fill_y;
    fill_rec.left_avail = fill_x != '0;
    fill_rec.top_avail = fill_y != '0;
    fill_rec.intra = !fill_copy;
    fill_rec.qp = fill_qp;
  end

  assign dbf.valid = rst_n && (fill_active ? fill_ready : (dbf_ptr != row_ptr));
  assign dbf.rec = fill_active ? fill_rec : slot_rec[dbf_slot];

  // The copy of a P picture's fill starts once no MB is being written. It
  // reads the reference from the first filler on, ahead of the filter.
  assign copy_start = copy_pending && fill_pending && !assembling && !flush.flush;
  assign copy_take = dbf_take && fill_active && fill_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_pending <= 1'b0;
    end else if (close_fill) begin
      copy_pending <= pic_copy && !fill_blank;
    end else if (copy_start || !fill_pending) begin
      copy_pending <= 1'b0;
    end
  end

  gv_recq_copy u_copy (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (copy_start),
      .first_x     (fill_x),
      .first_y     (fill_y),
      .mb_cols     (fill_cols),
      .mb_rows     (fill_rows),
      .ref_base    (fill_ref_base),
      .stride      (fill_stride),
      .take        (copy_take),
      .filled      (copy_filled),
      .read_slot   (copy_read_slot),
      .wr_en       (copy_wr_en),
      .wr_slot     (copy_wr_slot),
      .wr_block_row(copy_wr_block_row),
      .wr_data     (copy_wr_data),
      .busy        (copy_busy),
      .owned       (copy_owned),
      .win_rd      (win_rd),
      .ref_rd      (ref_rd)
  );

  assign idle = !assembling && !blk_we && !row_wr_pending && !fill_pending && !copy_pending &&
      !copy_busy && (wr_ptr == dbf_ptr);

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{run_pic, commit.commit, copy_owned};
  // verilator lint_on UNUSEDSIGNAL

endmodule
