module gv_wdma
  import gv_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           gv_wr_if.dma     recon_wr,
           gv_wr_if.dma     ring_wr,
           gv_wr_if.dma     mmap_wr,
           gv_axi_wr_if.mgr axi,
           gv_err_if.src    err,
    output logic            idle
);

  localparam int unsigned ReqQueueDepth = 2;
  localparam int unsigned ClientW = $clog2(NumWrClients);
  localparam int unsigned BeatsW = $clog2(MaxWriteBurstBeats) + 1;
  localparam int unsigned ReqW = $bits(gv_wr_req_t);
  localparam int unsigned ReqCountW = $clog2(ReqQueueDepth + 1);
  localparam int unsigned OutstandingW = $clog2(MaxWritesOutstanding + 1);
  localparam int unsigned AwQueueDepth = 2;
  localparam int unsigned AwQueueCountW = $clog2(AwQueueDepth + 1);
  localparam int unsigned WBufDepth = 3;
  localparam int unsigned WBufCountW = $clog2(WBufDepth + 1);
  localparam int unsigned BeatBufDepth = MaxWriteBurstBeats;
  localparam int unsigned BeatBufCountW = $clog2(BeatBufDepth + 1);
  localparam int unsigned BeatAddrW = $clog2(BeatBufDepth);
  localparam int unsigned BeatRamDepth = NumWrClients * BeatBufDepth;
  localparam int unsigned BeatRamAddrW = $clog2(BeatRamDepth);
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);

  localparam logic [BeatsW-1:0] OneBeat = 1;
  localparam logic [2:0] AxiSizeBeat = 3'($clog2(BeatBytes));
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheModifiable = 4'b0011;

  typedef logic [ClientW-1:0] client_t;

  typedef struct packed {
    client_t           client;
    logic [BeatsW-1:0] beats;
  } w_order_t;

  typedef struct packed {
    client_t          client;
    logic [AddrW-1:0] addr;
  } b_order_t;

  typedef struct packed {
    logic [AddrW-1:0]   addr;
    logic [AxiLenW-1:0] len;
  } aw_entry_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } client_beat_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } w_beat_t;

  typedef struct packed {
    client_beat_t beat;
    logic         burst_end;
  } skid_beat_t;

  localparam int unsigned WOrderW = $bits(w_order_t);
  localparam int unsigned BOrderW = $bits(b_order_t);
  localparam int unsigned AwEntryW = $bits(aw_entry_t);
  localparam int unsigned ClientBeatW = $bits(client_beat_t);
  localparam int unsigned WBeatW = $bits(w_beat_t);
  localparam int unsigned SkidBeatW = $bits(skid_beat_t);

  // client ports gathered into arrays
  logic       [NumWrClients-1:0]               client_req_valid;
  logic       [NumWrClients-1:0]               client_req_ready;
  gv_wr_req_t [NumWrClients-1:0]               client_req;
  logic       [NumWrClients-1:0]               client_wvalid;
  logic       [NumWrClients-1:0]               client_wready;
  logic       [NumWrClients-1:0][AxiDataW-1:0] client_wdata;
  logic       [NumWrClients-1:0][AxiStrbW-1:0] client_wstrb;
  logic       [NumWrClients-1:0]               client_bvalid;
  logic       [NumWrClients-1:0]               client_idle;

  assign client_req_valid[WR_CLIENT_RECON] = recon_wr.req_valid;
  assign client_req[WR_CLIENT_RECON] = recon_wr.req;
  assign client_wvalid[WR_CLIENT_RECON] = recon_wr.wvalid;
  assign client_wdata[WR_CLIENT_RECON] = recon_wr.wdata;
  assign client_wstrb[WR_CLIENT_RECON] = recon_wr.wstrb;
  assign recon_wr.req_ready = client_req_ready[WR_CLIENT_RECON];
  assign recon_wr.wready = client_wready[WR_CLIENT_RECON];
  assign recon_wr.bvalid = client_bvalid[WR_CLIENT_RECON];
  assign recon_wr.idle = client_idle[WR_CLIENT_RECON];

  assign client_req_valid[WR_CLIENT_RING] = ring_wr.req_valid;
  assign client_req[WR_CLIENT_RING] = ring_wr.req;
  assign client_wvalid[WR_CLIENT_RING] = ring_wr.wvalid;
  assign client_wdata[WR_CLIENT_RING] = ring_wr.wdata;
  assign client_wstrb[WR_CLIENT_RING] = ring_wr.wstrb;
  assign ring_wr.req_ready = client_req_ready[WR_CLIENT_RING];
  assign ring_wr.wready = client_wready[WR_CLIENT_RING];
  assign ring_wr.bvalid = client_bvalid[WR_CLIENT_RING];
  assign ring_wr.idle = client_idle[WR_CLIENT_RING];

  assign client_req_valid[WR_CLIENT_MMAP] = mmap_wr.req_valid;
  assign client_req[WR_CLIENT_MMAP] = mmap_wr.req;
  assign client_wvalid[WR_CLIENT_MMAP] = mmap_wr.wvalid;
  assign client_wdata[WR_CLIENT_MMAP] = mmap_wr.wdata;
  assign client_wstrb[WR_CLIENT_MMAP] = mmap_wr.wstrb;
  assign mmap_wr.req_ready = client_req_ready[WR_CLIENT_MMAP];
  assign mmap_wr.wready = client_wready[WR_CLIENT_MMAP];
  assign mmap_wr.bvalid = client_bvalid[WR_CLIENT_MMAP];
  assign mmap_wr.idle = client_idle[WR_CLIENT_MMAP];

  // request queues
  logic       [NumWrClients-1:0]                    queue_in_ready;
  logic       [NumWrClients-1:0]                    queue_out_valid;
  logic       [NumWrClients-1:0]                    queue_pop;
  gv_wr_req_t [NumWrClients-1:0]                    queue_head;
  logic       [NumWrClients-1:0][    ReqCountW-1:0] queue_count;
  logic       [NumWrClients-1:0][ OutstandingW-1:0] outstanding;

  // beat buffers, filled by the clients and drained onto W in grant order
  logic       [NumWrClients-1:0]                    beat_in_ready;
  logic       [NumWrClients-1:0]                    beat_take;
  logic       [NumWrClients-1:0]                    beat_pop;
  logic       [NumWrClients-1:0][BeatBufCountW-1:0] beat_count;
  logic       [NumWrClients-1:0][    BeatAddrW-1:0] beat_wr_ptr;
  logic       [NumWrClients-1:0][    BeatAddrW-1:0] beat_rd_ptr;
  logic       [NumWrClients-1:0]                    skid_valid;
  skid_beat_t [NumWrClients-1:0]                    skid_head;
  logic       [NumWrClients-1:0]                    ram_grant;
  logic       [NumWrClients-1:0][    ReqCountW-1:0] complete_q;
  logic       [NumWrClients-1:0]                    burst_held;

  for (genvar c = 0; c < NumWrClients; c++) begin : g_queue
    logic                 req_take;
    logic                 fill_in_ready;
    logic                 fill_valid;
    logic [   BeatsW-1:0] fill_beats;
    logic [ReqCountW-1:0] fill_count;
    logic [   BeatsW-1:0] fill_taken_q;
    logic                 fill_done;

    gv_fifo #(
        .Width(ReqW),
        .Depth(ReqQueueDepth)
    ) u_req_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .in_valid (client_req_valid[c]),
        .in_ready (queue_in_ready[c]),
        .in_data  (client_req[c]),
        .out_valid(queue_out_valid[c]),
        .out_ready(queue_pop[c]),
        .out_data (queue_head[c]),
        .count    (queue_count[c])
    );

    // lengths of the accepted requests whose data is still arriving; a request
    // leaves it before it can leave the request queue, so it never fills first
    gv_fifo #(
        .Width(BeatsW),
        .Depth(ReqQueueDepth)
    ) u_fill_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (1'b0),
        .in_valid (req_take),
        .in_ready (fill_in_ready),
        .in_data  (client_req[c].beats),
        .out_valid(fill_valid),
        .out_ready(fill_done),
        .out_data (fill_beats),
        .count    (fill_count)
    );

    // a beat waits in a two-entry skid buffer for its turn at the shared
    // beat RAM, so wready never depends on the other clients
    logic                  skid_in_ready;
    logic [SkidCountW-1:0] skid_count;

    gv_fifo #(
        .Width(SkidBeatW),
        .Depth(SkidDepth)
    ) u_skid (
        .clk(clk),
        .rst_n(rst_n),
        .clear(1'b0),
        .in_valid(beat_take[c]),
        .in_ready(skid_in_ready),
        .in_data(skid_beat_t
'{beat: client_beat_t'{data: client_wdata[c], strb: client_wstrb[c]}, burst_end: fill_done}
        ),
        .out_valid(skid_valid[c]),
        .out_ready(ram_grant[c]),
        .out_data(skid_head[c]),
        .count(skid_count)
    );

    // the client's region of the beat RAM
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beat_wr_ptr[c] <= '0;
        beat_rd_ptr[c] <= '0;
        beat_count[c]  <= '0;
      end else begin
        if (ram_grant[c]) begin
          beat_wr_ptr[c] <= beat_wr_ptr[c] + 1'b1;
        end
        if (beat_pop[c]) begin
          beat_rd_ptr[c] <= beat_rd_ptr[c] + 1'b1;
        end
        case ({
          ram_grant[c], beat_pop[c]
        })
          2'b10:   beat_count[c] <= beat_count[c] + 1'b1;
          2'b01:   beat_count[c] <= beat_count[c] - 1'b1;
          default: beat_count[c] <= beat_count[c];
        endcase
      end
    end

    assign beat_in_ready[c] = skid_in_ready &&
        (32'(beat_count[c]) + 32'(skid_count) < BeatBufDepth);

    // hold the handshakes low through the first reset cycle, before the registers clear
    assign client_req_ready[c] = queue_in_ready[c] && rst_n;
    assign client_wready[c] = fill_valid && beat_in_ready[c];
    assign req_take = client_req_valid[c] && client_req_ready[c];
    assign beat_take[c] = client_wvalid[c] && client_wready[c];
    assign fill_done = beat_take[c] && (fill_taken_q == fill_beats - 1'b1);

    // beats taken of the request being filled, and requests complete but not granted
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fill_taken_q  <= '0;
        complete_q[c] <= '0;
      end else begin
        if (fill_done) begin
          fill_taken_q <= '0;
        end else if (beat_take[c]) begin
          fill_taken_q <= fill_taken_q + 1'b1;
        end
        case ({
          ram_grant[c] && skid_head[c].burst_end, queue_pop[c]
        })
          2'b10:   complete_q[c] <= complete_q[c] + 1'b1;
          2'b01:   complete_q[c] <= complete_q[c] - 1'b1;
          default: complete_q[c] <= complete_q[c];
        endcase
      end
    end

    // a request is complete once its last beat is in the RAM, and requests
    // complete in order, so a complete one is always at the head
    assign burst_held[c] = (complete_q[c] != '0);

    // the fill queue's count and ready are implied by the request queue's
    // verilator lint_off UNUSEDSIGNAL
    logic unused_fill;
    assign unused_fill = ^{fill_in_ready, fill_count};
    // verilator lint_on UNUSEDSIGNAL

    assign client_idle[c] = (queue_count[c] == '0) && (outstanding[c] == '0);
  end

  assign idle = &client_idle;

  // round-robin burst arbitration
  aw_entry_t                      aw_in;
  aw_entry_t                      aw_head;
  logic                           aw_in_ready;
  logic       [AwQueueCountW-1:0] aw_count;
  client_t                        rr_next_q;
  logic                           issue_room;
  logic       [ NumWrClients-1:0] candidates;
  logic                           grant;
  client_t                        winner;
  gv_wr_req_t                     winner_req;
  logic       [      AxiLenW-1:0] winner_len;
  logic                           issue_valid_q;
  client_t                        issue_client_q;
  gv_wr_req_t                     issue_req_q;
  logic       [      AxiLenW-1:0] issue_len_q;
  logic                           w_order_in_ready;
  logic       [ OutstandingW-1:0] w_order_count;
  logic       [ OutstandingW-1:0] b_order_count;
  logic                           b_order_in_ready;

  function automatic client_t next_client(input client_t client);
    return (client == client_t'(NumWrClients - 1)) ? '0 : client + 1'b1;
  endfunction

  // first candidate at or after the pointer, else the first one below it
  always_comb begin
    logic found;
    found  = 1'b0;
    winner = '0;
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      if (!found && candidates[c] && client_t'(c) >= rr_next_q) begin
        found  = 1'b1;
        winner = client_t'(c);
      end
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      if (!found && candidates[c]) begin
        found  = 1'b1;
        winner = client_t'(c);
      end
    end
  end

  always_comb begin
    winner_req = '0;
    winner_len = '0;
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      if (winner == client_t'(c)) begin
        winner_req |= queue_head[c];
        winner_len |= AxiLenW'(queue_head[c].beats - 1'b1);
      end
    end
  end

  // room is judged from registered counts alone, so AWREADY stays off the grant
  // path, with the place of a granted burst not yet written taken off
  assign issue_room =
      (32'(aw_count) + 32'(issue_valid_q) < AwQueueDepth) &&
      (32'(w_order_count) + 32'(issue_valid_q) < MaxWritesOutstanding) &&
      (32'(b_order_count) + 32'(issue_valid_q) < MaxWritesOutstanding);
  assign candidates = issue_room ? burst_held : '0;
  assign grant = |candidates;

  for (genvar c = 0; c < NumWrClients; c++) begin : g_pop
    assign queue_pop[c] = grant && (winner == client_t'(c));
  end

  // the granted burst is written into the address and order queues a cycle later,
  // which keeps the queues' write enables off the arbitration path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_next_q <= '0;
      issue_valid_q <= 1'b0;
      issue_client_q <= '0;
      issue_req_q <= '0;
      issue_len_q <= '0;
    end else begin
      issue_valid_q <= grant;
      if (grant) begin
        rr_next_q <= next_client(winner);
        issue_client_q <= winner;
        issue_req_q <= winner_req;
        issue_len_q <= winner_len;
      end
    end
  end

  assign aw_in = '{addr: issue_req_q.addr, len: issue_len_q};

  gv_fifo #(
      .Width(AwEntryW),
      .Depth(AwQueueDepth)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue_valid_q),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(axi.awvalid),
      .out_ready(axi.awready),
      .out_data (aw_head),
      .count    (aw_count)
  );

  assign axi.awid = AxiWriteId;
  assign axi.awaddr = aw_head.addr;
  assign axi.awlen = aw_head.len;
  assign axi.awsize = AxiSizeBeat;
  assign axi.awburst = AxiBurstIncr;
  assign axi.awlock = 1'b0;
  assign axi.awcache = AxiCacheModifiable;
  assign axi.awprot = '0;
  assign axi.awqos = '0;

  // data order and response order
  w_order_t w_order_in;
  w_order_t w_order_head;
  logic     w_order_valid;
  logic     w_order_pop;
  b_order_t b_order_in;
  b_order_t b_order_head;
  logic     b_order_valid;
  logic     b_order_pop;

  assign w_order_in = '{client: issue_client_q, beats: issue_req_q.beats};
  assign b_order_in = '{client: issue_client_q, addr: issue_req_q.addr};

  gv_fifo #(
      .Width(WOrderW),
      .Depth(MaxWritesOutstanding)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue_valid_q),
      .in_ready (w_order_in_ready),
      .in_data  (w_order_in),
      .out_valid(w_order_valid),
      .out_ready(w_order_pop),
      .out_data (w_order_head),
      .count    (w_order_count)
  );

  gv_fifo #(
      .Width(BOrderW),
      .Depth(MaxWritesOutstanding)
  ) u_b_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue_valid_q),
      .in_ready (b_order_in_ready),
      .in_data  (b_order_in),
      .out_valid(b_order_valid),
      .out_ready(b_order_pop),
      .out_data (b_order_head),
      .count    (b_order_count)
  );

  // write data steering
  logic                            w_cur_valid_q;
  client_t                         w_cur_client_q;
  logic         [      BeatsW-1:0] w_cur_left_q;
  logic                            w_cur_last;
  logic                            w_read_q;
  logic                            w_read_last_q;
  logic         [NumWrClients-1:0] w_cur_select;
  logic         [NumWrClients-1:0] beat_present;
  logic                            w_fire;
  logic                            w_load;
  logic                            w_buf_in_ready;
  logic                            w_buf_out_valid;
  w_beat_t                         w_buf_in;
  w_beat_t                         w_buf_head;
  logic         [  WBufCountW-1:0] w_buf_count;

  // shared beat RAM, written from the skid buffers in turn and read by W.
  // Client c owns the 16 words from 16 c on.
  client_t                         ram_rr_q;
  client_t                         ram_winner;
  logic                            ram_write;
  logic         [BeatRamAddrW-1:0] ram_waddr;
  logic         [BeatRamAddrW-1:0] ram_raddr;
  client_beat_t                    ram_wdata;
  client_beat_t                    beat_rdata;

  // first waiting skid buffer at or after the pointer, else the first below it
  always_comb begin
    logic found;
    found = 1'b0;
    ram_winner = '0;
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      if (!found && skid_valid[c] && client_t'(c) >= ram_rr_q) begin
        found = 1'b1;
        ram_winner = client_t'(c);
      end
    end
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      if (!found && skid_valid[c]) begin
        found = 1'b1;
        ram_winner = client_t'(c);
      end
    end
  end

  assign ram_write = |skid_valid;

  for (genvar c = 0; c < NumWrClients; c++) begin : g_ram_grant
    assign ram_grant[c] = ram_write && (ram_winner == client_t'(c));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_rr_q <= '0;
    end else if (ram_write) begin
      ram_rr_q <= next_client(ram_winner);
    end
  end

  always_comb begin
    ram_wdata = '0;
    ram_waddr = '0;
    ram_raddr = '0;
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      if (ram_winner == client_t'(c)) begin
        ram_wdata = skid_head[c].beat;
        ram_waddr = BeatRamAddrW'(c * BeatBufDepth) + BeatRamAddrW'(beat_wr_ptr[c]);
      end
      if (w_cur_client_q == client_t'(c)) begin
        ram_raddr = BeatRamAddrW'(c * BeatBufDepth) + BeatRamAddrW'(beat_rd_ptr[c]);
      end
    end
  end

  gv_ram_1r1w #(
      .Width(ClientBeatW),
      .Depth(BeatRamDepth)
  ) u_beat_ram (
      .clk  (clk),
      .we   (ram_write),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (w_fire),
      .raddr(ram_raddr),
      .rdata(beat_rdata)
  );

  // a beat read from a beat buffer reaches the W buffer a cycle later, so its
  // place there is reserved at the read
  assign w_cur_last = (w_cur_left_q == OneBeat);
  assign w_fire = w_cur_valid_q && |(beat_present & w_cur_select) &&
      (32'(w_buf_count) + 32'(w_read_q) < WBufDepth);
  assign w_load = !w_cur_valid_q || (w_fire && w_cur_last);
  assign w_order_pop = w_load;

  for (genvar c = 0; c < NumWrClients; c++) begin : g_wsel
    assign beat_present[c] = (beat_count[c] != '0);
    assign w_cur_select[c] = (w_cur_client_q == client_t'(c));
    assign beat_pop[c] = w_fire && w_cur_select[c];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_cur_valid_q  <= 1'b0;
      w_cur_client_q <= '0;
      w_cur_left_q   <= '0;
    end else if (w_load) begin
      w_cur_valid_q  <= w_order_valid;
      w_cur_client_q <= w_order_head.client;
      w_cur_left_q   <= w_order_head.beats;
    end else if (w_fire) begin
      w_cur_left_q <= w_cur_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_read_q <= 1'b0;
      w_read_last_q <= 1'b0;
    end else begin
      w_read_q <= w_fire;
      if (w_fire) begin
        w_read_last_q <= w_cur_last;
      end
    end
  end

  // wlast comes from the burst length, not from the client
  assign w_buf_in = '{data: beat_rdata.data, strb: beat_rdata.strb, last: w_read_last_q};

  gv_fifo #(
      .Width(WBeatW),
      .Depth(WBufDepth)
  ) u_w_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (w_read_q),
      .in_ready (w_buf_in_ready),
      .in_data  (w_buf_in),
      .out_valid(w_buf_out_valid),
      .out_ready(axi.wready),
      .out_data (w_buf_head),
      .count    (w_buf_count)
  );

  assign axi.wvalid = w_buf_out_valid && rst_n;
  assign axi.wdata  = w_buf_head.data;
  assign axi.wstrb  = w_buf_head.strb;
  assign axi.wlast  = w_buf_head.last;

  // write responses
  logic                           b_fire;
  logic                           b_error;
  logic        [NumWrClients-1:0] b_valid_q;
  logic                           b_err_q;
  logic                           err_valid_q;
  gv_bus_err_t                    err_q;

  assign axi.bready = rst_n;
  assign b_fire = axi.bvalid && b_order_valid;
  assign b_error = axi.bresp[1];
  assign b_order_pop = b_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q   <= '0;
      b_err_q     <= 1'b0;
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      for (int unsigned c = 0; c < NumWrClients; c++) begin
        b_valid_q[c] <= b_fire && (b_order_head.client == client_t'(c));
      end
      b_err_q     <= b_error;
      err_valid_q <= b_fire && b_error;
      if (b_fire && b_error) begin
        err_q <= '{
            is_write: 1'b1,
            client: b_order_head.client,
            resp: axi_resp_e'(axi.bresp),
            addr: b_order_head.addr
        };
      end
    end
  end

  for (genvar c = 0; c < NumWrClients; c++) begin : g_bresp
    assign client_bvalid[c] = b_valid_q[c] && rst_n;
  end

  assign recon_wr.berr = b_err_q;
  assign ring_wr.berr = b_err_q;
  assign mmap_wr.berr = b_err_q;
  assign err.valid = err_valid_q && rst_n;
  assign err.err = err_q;

  // outstanding bursts per client, from grant to response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int unsigned c = 0; c < NumWrClients; c++) begin
        case ({
          queue_pop[c], b_fire && (b_order_head.client == client_t'(c))
        })
          2'b10:   outstanding[c] <= outstanding[c] + 1'b1;
          2'b01:   outstanding[c] <= outstanding[c] - 1'b1;
          default: outstanding[c] <= outstanding[c];
        endcase
      end
    end
  end

  // wlast is rebuilt from the burst length and BID is always the one write ID.
  // The FIFOs are steered by their counts, so their reset-gated valid and
  // ready outputs are left to the bound checker.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
          recon_wr.wlast,
          ring_wr.wlast,
          mmap_wr.wlast,
          axi.bid,
          axi.bresp[0],
          queue_out_valid,
          aw_in_ready,
          w_order_in_ready,
          b_order_in_ready,
          w_buf_in_ready
      };
  // verilator lint_on UNUSEDSIGNAL

endmodule
