module gv_srcbuf
  import gv_pkg::*;
  import gv_buf_pkg::*;
#(
    parameter int unsigned Slots = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                run_start,
    input  gv_pic_t                             run_pic,
    input  logic                  [MbAddrW-1:0] run_mb_addr,
           gv_flush_if.dst                      flush,
           gv_rd_if.client                      rd,
    output logic                                src_next_ready,
    input  logic                                ime_take,
           gv_src_rd_if.buffer                  ime_src,
    input  logic                                fme_take,
           gv_src_rd_if.buffer                  fme_src,
           gv_srcbuf_rd_if.buffer               intra_rd,
           gv_srcbuf_rd_if.buffer               s3_rd,
    input  logic                                s3_release,
    input  logic                  [MbAddrW-1:0] s3_release_mb_addr,
    output logic                                bad,
    output logic                                idle
);

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned PtrW = SlotW + 1;
  localparam int unsigned CountW = $clog2(Slots + 1);
  localparam int unsigned SearchDepth = 4 * Slots;
  localparam int unsigned MainDepth = SrcGroups * Slots;
  localparam int unsigned LastRow = SrcRows - 1;

  // run parameters
  logic [AddrW-1:0] src_luma;
  logic [AddrW-1:0] src_chroma;
  logic [StrideW-1:0] src_stride;
  logic [MbXW-1:0] mb_cols;
  logic [MbRowsW-1:0] mb_rows;
  logic [2:0] crop_half;
  logic [3:0] crop_bottom;
  logic [MbAddrW-1:0] start_mb_addr;

  // slot ring pointers, oldest first
  logic [PtrW-1:0] alloc_ptr;
  logic [PtrW-1:0] done_ptr;
  logic [PtrW-1:0] written_ptr;
  logic [PtrW-1:0] ready_ptr;
  logic [PtrW-1:0] s1_ptr;
  logic [PtrW-1:0] s2_ptr;
  logic [PtrW-1:0] release_ptr;
  logic [SlotW-1:0] s1_slot;
  logic [SlotW-1:0] s2_slot;
  logic [Slots-1:0][MbAddrW-1:0] slot_mb_addr;
  logic [Slots-1:0] slot_bad;
  logic [Slots-1:0] taken;
  logic flushing;
  logic start_pending;

  logic [MbAddrW-1:0] next_mb_addr;
  logic [1:0] next_checked;
  logic next_clash;

  logic restart;
  logic drop;
  logic s1_advance;
  logic s2_advance;
  logic release_advance;
  logic [PtrW-1:0] s1_next;
  logic [CountW-1:0] free_slots;

  // fetch
  logic fetch_start;
  logic fetch_alloc;
  logic [2:0] fetch_count;
  logic [MbAddrW-1:0] fetch_mb_addr;
  logic fetch_push;
  gv_rd_req_t fetch_req;
  logic push_ready;
  logic [1:0] request_count;
  logic fetch_busy;
  logic record_valid;
  logic [SlotW-1:0] record_slot;
  logic [2:0] record_count;
  logic [MbAddrW-1:0] record_mb_addr;

  // write side
  gv_src_tag_t beat_tag;
  logic beat;
  logic beat_last_col;
  logic group_done;
  logic [1:0] beat_col;
  logic [SrcRowW-1:0] beat_row;
  logic beat_valid;
  logic [SlotW-1:0] beat_slot;
  logic [SrcRowW-1:0] beat_row_q;
  logic beat_bad;
  logic [AxiDataW-1:0] beat_data;
  logic beat_pad;
  logic [2:0] beat_half;
  logic wr_valid;
  logic [SlotW-1:0] wr_slot;
  logic [SrcRowW-1:0] wr_row;
  logic [AxiDataW-1:0] wr_data;
  logic wr_bad;

  assign restart = run_start && !flush.flush;
  assign drop = flush.flush || restart;
  assign s1_advance = ime_take && (s1_ptr != ready_ptr);
  assign s2_advance = fme_take && (s2_ptr != s1_ptr);
  assign release_advance = s3_release && (release_ptr != s2_ptr);
  assign s1_next = s1_ptr + PtrW'(s1_advance);
  assign free_slots = CountW'(Slots) - CountW'(alloc_ptr - release_ptr);

  always_ff @(posedge clk) begin
    if (run_start) begin
      src_luma <= run_pic.src_luma;
      src_chroma <= run_pic.src_chroma;
      src_stride <= run_pic.src_stride;
      mb_cols <= run_pic.mb_cols;
      mb_rows <= run_pic.mb_rows;
      crop_half <= run_pic.crop_right[3:1];
      crop_bottom <= run_pic.crop_bottom;
      start_mb_addr <= run_mb_addr;
    end
  end

  // flush and restart: the read DMA drops the reads in flight, and a restart
  // keeps the MBs that S1 has already taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing <= 1'b0;
      start_pending <= 1'b0;
    end else if (drop) begin
      flushing <= 1'b1;
      start_pending <= run_start;
    end else if (flushing) begin
      flushing <= !(rd.flush_done && ((request_count == '0) || ((request_count == 2'd1) && rd.req_ready)));
    end else if (start_pending) begin
      start_pending <= 1'b0;
    end
  end

  assign fetch_start = start_pending && !flushing;

  always_ff @(posedge clk) begin
    if (!rst_n || flush.flush) begin
      alloc_ptr <= '0;
      done_ptr <= '0;
      written_ptr <= '0;
      ready_ptr <= '0;
      s1_ptr <= '0;
      s2_ptr <= '0;
      release_ptr <= '0;
    end else begin
      if (restart) begin
        alloc_ptr <= s1_next;
        done_ptr <= s1_next;
        written_ptr <= s1_next;
        ready_ptr <= s1_next;
      end else begin
        if (fetch_alloc) begin
          alloc_ptr <= alloc_ptr + PtrW'(fetch_count);
        end
        if (group_done) begin
          done_ptr <= done_ptr + PtrW'(beat_tag.count_minus1) + 1'b1;
        end
        written_ptr <= done_ptr;
        ready_ptr   <= written_ptr;
      end
      s1_ptr <= s1_next;
      if (s2_advance) begin
        s2_ptr <= s2_ptr + 1'b1;
      end
      if (release_advance) begin
        release_ptr <= release_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s1_slot <= s1_ptr[SlotW-1:0];
    end
    if (s2_advance) begin
      s2_slot <= s2_ptr[SlotW-1:0];
    end
  end

  // per-slot address and read error flag, written in the cycle after the
  // reservation to keep the slot decode off the fetch decision. No beat and no
  // read reaches a slot that early.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= fetch_alloc && !drop;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_alloc) begin
      record_slot <= alloc_ptr[SlotW-1:0];
      record_count <= fetch_count;
      record_mb_addr <= fetch_mb_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid && wr_bad) begin
      slot_bad[wr_slot] <= 1'b1;
    end
    if (record_valid) begin
      for (int k = 0; k < FetchCols; k++) begin
        if (3'(k) < record_count) begin
          slot_mb_addr[SlotW'(record_slot+SlotW'(k))] <= record_mb_addr + MbAddrW'(k);
          slot_bad[SlotW'(record_slot+SlotW'(k))] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      taken[i] = PtrW'(SlotW'(SlotW'(i) - release_ptr[SlotW-1:0])) < PtrW'(s1_ptr - release_ptr);
    end
  end

  // an MB waits in the buffer while S1 to S3 hold another MB of its address
  // (the same address of the previous picture), so that a row read by address
  // always names exactly one MB
  always_ff @(posedge clk) begin
    if (!rst_n || drop || s1_advance) begin
      next_checked <= '0;
    end else if (!next_checked[1]) begin
      next_checked <= next_checked + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    next_mb_addr <= slot_mb_addr[s1_ptr[SlotW-1:0]];
    next_clash   <= 1'b0;
    for (int i = 0; i < Slots; i++) begin
      if (taken[i] && (slot_mb_addr[i] == next_mb_addr)) begin
        next_clash <= 1'b1;
      end
    end
  end

  gv_srcbuf_fetch #(
      .Slots(Slots)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (fetch_start),
      .stop         (drop),
      .start_mb_addr(start_mb_addr),
      .src_luma     (src_luma),
      .src_chroma   (src_chroma),
      .src_stride   (src_stride),
      .mb_cols      (mb_cols),
      .mb_rows      (mb_rows),
      .crop_half    (crop_half),
      .crop_bottom  (crop_bottom),
      .free_slots   (free_slots),
      .alloc        (fetch_alloc),
      .alloc_count  (fetch_count),
      .alloc_mb_addr(fetch_mb_addr),
      .push_ready   (push_ready),
      .push         (fetch_push),
      .push_req     (fetch_req),
      .busy         (fetch_busy)
  );

  // requests queue ahead of the read DMA, so the fetch does not wait on its ready
  gv_fifo #(
      .Width($bits(gv_rd_req_t)),
      .Depth(2)
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (fetch_push),
      .in_ready (push_ready),
      .in_data  (fetch_req),
      .out_valid(rd.req_valid),
      .out_ready(rd.req_ready),
      .out_data (rd.req),
      .count    (request_count)
  );

  assign rd.flush = flushing;

  // beats arrive in request order: luma rows, then chroma rows, of the group
  assign beat_tag = gv_src_tag_t'(rd.data_tag);
  assign beat = rd.data_valid && !flushing && !drop;
  assign beat_last_col = beat_col == beat_tag.count_minus1;
  assign group_done = beat && beat_last_col && (beat_row == SrcRowW'(LastRow));

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      beat_col <= '0;
      beat_row <= '0;
    end else if (beat) begin
      if (beat_last_col) begin
        beat_col <= '0;
        beat_row <= (beat_row == SrcRowW'(LastRow)) ? '0 : beat_row + 1'b1;
      end else begin
        beat_col <= beat_col + 1'b1;
      end
    end
  end

  // the beat that straddles the right edge repeats the last sample of the row
  function automatic logic [AxiDataW-1:0] pad_right(input logic [AxiDataW-1:0] data,
                                                    input logic [2:0] half, input logic chroma);
    logic [15:0][7:0] bytes_in;
    logic [15:0][7:0] bytes_out;
    logic [3:0] last;
    bytes_in = data;
    last = 4'd15 - {half, 1'b0};
    for (int j = 0; j < 16; j++) begin
      if (4'(j) > last) begin
        bytes_out[j] = chroma ? bytes_in[{last[3:1], 1'(j)}] : bytes_in[last];
      end else begin
        bytes_out[j] = bytes_in[j];
      end
    end
    return bytes_out;
  endfunction

  // beats are registered once before the padding, then written
  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      beat_valid <= 1'b0;
      wr_valid   <= 1'b0;
    end else begin
      beat_valid <= beat;
      wr_valid   <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      beat_slot  <= done_ptr[SlotW-1:0] + SlotW'(beat_col);
      beat_row_q <= beat_row;
      beat_bad   <= rd.data_bad;
      beat_data  <= rd.data;
      beat_pad   <= beat_tag.row_end && beat_last_col;
      beat_half  <= beat_tag.crop_half;
    end
    if (beat_valid) begin
      wr_slot <= beat_slot;
      wr_row  <= beat_row_q;
      wr_bad  <= beat_bad;
      if (beat_pad) begin
        wr_data <= pad_right(beat_data, beat_half, beat_row_q >= SrcRowW'(SrcLumaRows));
      end else begin
        wr_data <= beat_data;
      end
    end
  end

  // storage: a luma copy for the search unit and the main copy, each in four
  // banks by row modulo 4
  logic [3:0][AxiDataW-1:0] search_data;
  logic [3:0][AxiDataW-1:0] main_data;
  logic [$clog2(SearchDepth)-1:0] search_waddr;
  logic [$clog2(MainDepth)-1:0] main_waddr;
  logic [$clog2(MainDepth)-1:0] main_raddr;
  logic [3:0] main_re;

  // row reads of intra and S3
  logic intra_hit;
  logic s3_hit;
  logic [SlotW-1:0] intra_slot;
  logic [SlotW-1:0] s3_slot;
  logic intra_want;
  logic s3_want;
  logic intra_grant;
  logic s3_grant;
  logic prefer_s3;
  logic [1:0] row_bank;
  logic intra_rsp;
  logic s3_rsp;
  logic fme_rsp;
  logic ime_rsp;

  assign search_waddr = {wr_row[3:2], wr_slot};
  assign main_waddr   = {wr_row[4:2], wr_slot};

  always_comb begin
    main_re = '0;
    main_raddr = {3'(fme_src.req_group), s2_slot};
    if (fme_src.req_valid) begin
      main_re = '1;
    end else if (intra_grant) begin
      main_re[intra_rd.req_row[1:0]] = 1'b1;
      main_raddr = {intra_rd.req_row[4:2], intra_slot};
    end else if (s3_grant) begin
      main_re[s3_rd.req_row[1:0]] = 1'b1;
      main_raddr = {s3_rd.req_row[4:2], s3_slot};
    end
  end

  for (genvar b = 0; b < 4; b++) begin : g_bank
    gv_ram_1r1w #(
        .Width(AxiDataW),
        .Depth(SearchDepth)
    ) u_search (
        .clk  (clk),
        .we   (wr_valid && (wr_row[1:0] == 2'(b)) && (wr_row < SrcRowW'(SrcLumaRows))),
        .waddr(search_waddr),
        .wdata(wr_data),
        .re   (ime_src.req_valid),
        .raddr({ime_src.req_group, s1_slot}),
        .rdata(search_data[b])
    );

    gv_ram_1r1w #(
        .Width(AxiDataW),
        .Depth(MainDepth)
    ) u_main (
        .clk  (clk),
        .we   (wr_valid && (wr_row[1:0] == 2'(b))),
        .waddr(main_waddr),
        .wdata(wr_data),
        .re   (main_re[b]),
        .raddr(main_raddr),
        .rdata(main_data[b])
    );
  end

  gv_srcbuf_lookup #(
      .Slots(Slots)
  ) u_intra_lookup (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (drop),
      .req_valid    (intra_rd.req_valid),
      .req_mb_addr  (intra_rd.req_mb_addr),
      .slot_mb_addr (slot_mb_addr),
      .taken        (taken),
      .release_valid(release_advance),
      .release_slot (release_ptr[SlotW-1:0]),
      .hit          (intra_hit),
      .slot         (intra_slot)
  );

  gv_srcbuf_lookup #(
      .Slots(Slots)
  ) u_s3_lookup (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (drop),
      .req_valid    (s3_rd.req_valid),
      .req_mb_addr  (s3_rd.req_mb_addr),
      .slot_mb_addr (slot_mb_addr),
      .taken        (taken),
      .release_valid(release_advance),
      .release_slot (release_ptr[SlotW-1:0]),
      .hit          (s3_hit),
      .slot         (s3_slot)
  );

  // the sub-pel unit has no ready, so it takes the main copy first
  assign intra_want = intra_rd.req_valid && intra_hit && !fme_src.req_valid;
  assign s3_want = s3_rd.req_valid && s3_hit && !fme_src.req_valid;
  assign intra_grant = intra_want && (!s3_want || !prefer_s3);
  assign s3_grant = s3_want && (!intra_want || prefer_s3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_s3 <= 1'b0;
      intra_rsp <= 1'b0;
      s3_rsp <= 1'b0;
      fme_rsp <= 1'b0;
      ime_rsp <= 1'b0;
    end else begin
      if (intra_want && s3_want) begin
        prefer_s3 <= intra_grant;
      end
      intra_rsp <= intra_grant;
      s3_rsp <= s3_grant;
      fme_rsp <= fme_src.req_valid;
      ime_rsp <= ime_src.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (intra_grant) begin
      row_bank <= intra_rd.req_row[1:0];
    end else if (s3_grant) begin
      row_bank <= s3_rd.req_row[1:0];
    end
  end

  assign intra_rd.req_ready = rst_n && intra_grant;
  assign s3_rd.req_ready = rst_n && s3_grant;
  assign intra_rd.rsp_valid = rst_n && intra_rsp;
  assign intra_rd.rsp_row = main_data[row_bank];
  assign s3_rd.rsp_valid = rst_n && s3_rsp;
  assign s3_rd.rsp_row = main_data[row_bank];
  assign ime_src.rsp_valid = rst_n && ime_rsp;
  assign ime_src.rsp_pixels = search_data;
  assign fme_src.rsp_valid = rst_n && fme_rsp;
  assign fme_src.rsp_pixels = main_data;

  // status
  assign src_next_ready = rst_n && !flushing && !start_pending && (s1_ptr != ready_ptr) &&
      next_checked[1] && !next_clash;
  assign bad = src_next_ready && slot_bad[s1_ptr[SlotW-1:0]];
  assign idle = !flushing && !start_pending && !fetch_busy && !beat_valid && !wr_valid &&
      (request_count == '0) &&
      (done_ptr == alloc_ptr) && (release_ptr == s1_ptr);

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{run_pic, s3_release_mb_addr, beat_tag.spare, rd.data_last};
  // verilator lint_on UNUSEDSIGNAL

endmodule
