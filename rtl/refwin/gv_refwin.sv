module gv_refwin
  import gv_pkg::*;
  import gv_refwin_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    // the shared picture record, of which only the geometry and reference are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gv_pic_t                     start_pic,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [MbXW-1:0] start_mb_x,
    input  logic             [MbYW-1:0] start_mb_y,
    input  logic                        s1_adv_valid,
    output logic                        s1_adv_ready,
    output logic                        s1_bad,
           gv_win_rd_if.win             s1_win,
    input  logic                        s2_adv_valid,
    output logic                        s2_adv_ready,
    input  logic                        s2_release,
    output logic                        s2_bad,
           gv_win_rd_if.win             s2_win,
           gv_win_crd_if.win            s2_cwin,
           gv_rd_if.client              rd
);

  logic running;
  logic [MbXW-1:0] mb_cols;
  logic [MbRowsW-1:0] mb_rows;
  logic [SeqW-1:0] filled_seq;
  logic [SeqW-1:0] s2_low_seq;
  logic [SeqW-1:0] s1_next_seq;
  logic s1_active;
  logic s2_active;
  gv_refwin_ctx_t s2_ctx;

  // S1 reads no chroma
  /* verilator lint_off UNUSEDSIGNAL */
  gv_refwin_ctx_t s1_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  gv_refwin_tag_t [NumSlots-1:0] tags;
  logic luma_wr_en;
  logic chroma_wr_en;
  logic [SlotW-1:0] wr_slot;
  logic [RowW-1:0] wr_row;
  logic [AxiDataW-1:0] wr_data;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SeqW-1:0] fill_seq;
  logic [SeqW-1:0] s1_low_seq;
  logic [SeqW-1:0] s2_next_seq;
  logic [MbXW-1:0] s1_mb_x;
  logic [MbYW-1:0] s1_mb_y;
  logic [MbXW-1:0] s2_mb_x;
  logic [MbYW-1:0] s2_mb_y;
  logic [$clog2(DescDepth+1)-1:0] desc_count;
  logic group_issue;
  logic [2:0] group_cols;
  logic [SlotW-1:0] luma_slot;
  logic signed [3:0] luma_col;
  logic [SlotW-1:0] chroma_slot;
  logic signed [3:0] chroma_col;
  /* verilator lint_on UNUSEDSIGNAL */

  // fill
  gv_refwin_fill u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .start_pic   (start_pic),
      .start_mb_x  (start_mb_x),
      .start_mb_y  (start_mb_y),
      .low_seq     (s2_low_seq),
      .rd          (rd),
      .running     (running),
      .mb_cols     (mb_cols),
      .mb_rows     (mb_rows),
      .filled_seq  (filled_seq),
      .fill_seq    (fill_seq),
      .tags        (tags),
      .luma_wr_en  (luma_wr_en),
      .chroma_wr_en(chroma_wr_en),
      .wr_slot     (wr_slot),
      .wr_row      (wr_row),
      .wr_data     (wr_data),
      .desc_count  (desc_count),
      .group_issue (group_issue),
      .group_cols  (group_cols)
  );

  // MB positions of the two stages
  gv_refwin_port u_s1_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .start_mb_x(start_mb_x),
      .start_mb_y(start_mb_y),
      .running   (running),
      .mb_cols   (mb_cols),
      .mb_rows   (mb_rows),
      .filled_seq(filled_seq),
      .limit_seq ('0),
      .limit_on  (1'b0),
      .tags      (tags),
      .adv_valid (s1_adv_valid),
      .adv_ready (s1_adv_ready),
      .release_mb(1'b0),
      .active    (s1_active),
      .mb_x      (s1_mb_x),
      .mb_y      (s1_mb_y),
      .next_seq  (s1_next_seq),
      .low_seq   (s1_low_seq),
      .ctx       (s1_ctx),
      .bad       (s1_bad)
  );

  gv_refwin_port u_s2_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .start_mb_x(start_mb_x),
      .start_mb_y(start_mb_y),
      .running   (running),
      .mb_cols   (mb_cols),
      .mb_rows   (mb_rows),
      .filled_seq(filled_seq),
      .limit_seq (s1_next_seq),
      .limit_on  (1'b1),
      .tags      (tags),
      .adv_valid (s2_adv_valid),
      .adv_ready (s2_adv_ready),
      .release_mb(s2_release),
      .active    (s2_active),
      .mb_x      (s2_mb_x),
      .mb_y      (s2_mb_y),
      .next_seq  (s2_next_seq),
      .low_seq   (s2_low_seq),
      .ctx       (s2_ctx),
      .bad       (s2_bad)
  );

  // luma read arbitration, alternating when both stages ask
  logic s1_can_read;
  logic s2_can_read;
  logic s2_turn;
  logic s1_grant;
  logic s2_grant;
  logic s2_pick;
  logic luma_read;

  assign s1_can_read = rst_n && running && !start && s1_active;
  assign s2_can_read = rst_n && running && !start && s2_active;
  assign s2_grant = s2_can_read && s2_win.req_valid && (s2_turn || !s1_win.req_valid);
  assign s1_grant = s1_can_read && s1_win.req_valid && !s2_grant;
  assign s1_win.req_ready = s1_can_read && !(s2_can_read && s2_win.req_valid && s2_turn);
  assign s2_win.req_ready = s2_can_read && (s2_turn || !(s1_can_read && s1_win.req_valid));
  assign luma_read = s1_grant || s2_grant;

  // The address select leaves out the reset and run terms that both grants
  // share, which keeps them off the path into the RAM address. It equals
  // s2_grant in every cycle with a read.
  assign s2_pick = s2_active && s2_win.req_valid && (s2_turn || !s1_win.req_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_turn <= 1'b0;
    end else if (s1_grant) begin
      s2_turn <= 1'b1;
    end else if (s2_grant) begin
      s2_turn <= 1'b0;
    end
  end

  // luma store
  logic [SlotW-1:0] luma_base_slot;
  logic [2:0] luma_cols_left;
  logic [2:0] luma_cols_right;
  logic [RowW-1:0] luma_top;
  logic [RowW-1:0] luma_bottom;
  logic signed [ElemOffW-1:0] luma_x;
  logic signed [ElemOffW-1:0] luma_y;
  logic luma_rsp_valid;
  logic [3:0][15:0][7:0] luma_rsp;
  logic [1:0] luma_owner_q;
  logic [1:0] luma_owner_qq;
  logic [1:0] luma_owner_qqq;

  // The element indexes of both stages' reads are registered apart and chosen
  // by the registered owner, which keeps the late grant out of their sums.
  logic [MaxElems-1:0][MaxIndexW-1:0] s1_index_q;
  logic [MaxElems-1:0][MaxIndexW-1:0] s2_index_q;
  logic [MaxElems-1:0][MaxIndexW-1:0] chroma_index_q;

  always_ff @(posedge clk) begin
    s1_index_q <= elem_index_of(ElemOffW'(s1_win.req_x), s1_ctx.cols_left, s1_ctx.cols_right, 4);
    s2_index_q <= elem_index_of(ElemOffW'(s2_win.req_x), s2_ctx.cols_left, s2_ctx.cols_right, 4);
    chroma_index_q <= elem_index_of(
        ElemOffW'(s2_cwin.req_x), s2_ctx.cols_left, s2_ctx.cols_right, 3
    );
  end

  assign luma_base_slot = s2_pick ? s2_ctx.base_slot : s1_ctx.base_slot;
  assign luma_cols_left = s2_pick ? s2_ctx.cols_left : s1_ctx.cols_left;
  assign luma_cols_right = s2_pick ? s2_ctx.cols_right : s1_ctx.cols_right;
  assign luma_top = s2_pick ? s2_ctx.luma_top : s1_ctx.luma_top;
  assign luma_bottom = s2_pick ? s2_ctx.luma_bottom : s1_ctx.luma_bottom;
  assign luma_x = s2_pick ? ElemOffW'(s2_win.req_x) : ElemOffW'(s1_win.req_x);
  assign luma_y = s2_pick ? ElemOffW'(s2_win.req_y) : ElemOffW'(s1_win.req_y);

  gv_refwin_store #(
      .ElemBytes(1),
      .SlotRows (LumaRows),
      .TopRows  (LumaTop)
  ) u_luma (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_en        (luma_wr_en),
      .wr_slot      (wr_slot),
      .wr_row       (wr_row),
      .wr_data      (wr_data),
      .rd_en        (luma_read),
      .rd_x         (luma_x),
      .rd_y         (luma_y),
      .rd_base_slot (luma_base_slot),
      .rd_cols_left (luma_cols_left),
      .rd_cols_right(luma_cols_right),
      .rd_top       (luma_top),
      .rd_bottom    (luma_bottom),
      .sel_index    (luma_owner_q[1] ? s2_index_q : s1_index_q),
      .rd_slot      (luma_slot),
      .rd_col       (luma_col),
      .rsp_valid    (luma_rsp_valid),
      .rsp_bytes    (luma_rsp)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      luma_owner_q   <= '0;
      luma_owner_qq  <= '0;
      luma_owner_qqq <= '0;
    end else begin
      luma_owner_q   <= {s2_grant, s1_grant};
      luma_owner_qq  <= luma_owner_q;
      luma_owner_qqq <= luma_owner_qq;
    end
  end

  assign s1_win.rsp_valid  = rst_n && luma_rsp_valid && luma_owner_qqq[0];
  assign s2_win.rsp_valid  = rst_n && luma_rsp_valid && luma_owner_qqq[1];
  assign s1_win.rsp_pixels = luma_rsp;
  assign s2_win.rsp_pixels = luma_rsp;

  // chroma store
  logic chroma_read;

  assign s2_cwin.req_ready = s2_can_read;
  assign chroma_read = s2_can_read && s2_cwin.req_valid;

  gv_refwin_store #(
      .ElemBytes(2),
      .SlotRows (ChromaRows),
      .TopRows  (ChromaTop)
  ) u_chroma (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_en        (chroma_wr_en),
      .wr_slot      (wr_slot),
      .wr_row       (wr_row),
      .wr_data      (wr_data),
      .rd_en        (chroma_read),
      .rd_x         (ElemOffW'(s2_cwin.req_x)),
      .rd_y         (ElemOffW'(s2_cwin.req_y)),
      .rd_base_slot (s2_ctx.base_slot),
      .rd_cols_left (s2_ctx.cols_left),
      .rd_cols_right(s2_ctx.cols_right),
      .rd_top       (s2_ctx.chroma_top),
      .rd_bottom    (s2_ctx.chroma_bottom),
      .sel_index    (chroma_index_q),
      .rd_slot      (chroma_slot),
      .rd_col       (chroma_col),
      .rsp_valid    (s2_cwin.rsp_valid),
      .rsp_bytes    (s2_cwin.rsp_bytes)
  );

endmodule
