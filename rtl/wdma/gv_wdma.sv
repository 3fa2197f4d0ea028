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
  localparam int unsigned WBufDepth = 2;
  localparam int unsigned WBufCountW = $clog2(WBufDepth + 1);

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
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } w_beat_t;

  localparam int unsigned WOrderW = $bits(w_order_t);
  localparam int unsigned BOrderW = $bits(b_order_t);
  localparam int unsigned WBeatW = $bits(w_beat_t);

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
  logic       [NumWrClients-1:0]                   queue_in_ready;
  logic       [NumWrClients-1:0]                   queue_out_valid;
  logic       [NumWrClients-1:0]                   queue_pop;
  gv_wr_req_t [NumWrClients-1:0]                   queue_head;
  logic       [NumWrClients-1:0][   ReqCountW-1:0] queue_count;
  logic       [NumWrClients-1:0][OutstandingW-1:0] outstanding;

  for (genvar c = 0; c < NumWrClients; c++) begin : g_queue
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

    // hold the handshakes low through the first reset cycle, before the registers clear
    assign client_req_ready[c] = queue_in_ready[c] && rst_n;
    assign client_idle[c] = (queue_count[c] == '0) && (outstanding[c] == '0);
  end

  assign idle = &client_idle;

  // round-robin burst arbitration
  logic                          aw_valid_q;
  logic       [       AddrW-1:0] aw_addr_q;
  logic       [      BeatsW-1:0] aw_len_q;
  client_t                       rr_next_q;
  logic                          issue_room;
  logic       [NumWrClients-1:0] candidates;
  logic                          grant;
  client_t                       winner;
  gv_wr_req_t                    winner_req;
  logic                          w_order_in_ready;
  logic                          b_order_in_ready;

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
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      winner_req |= queue_pop[c] ? queue_head[c] : '0;
    end
  end

  assign issue_room = (!aw_valid_q || axi.awready) && w_order_in_ready && b_order_in_ready;
  assign candidates = issue_room ? queue_out_valid : '0;
  assign grant = |candidates;

  for (genvar c = 0; c < NumWrClients; c++) begin : g_pop
    assign queue_pop[c] = grant && (winner == client_t'(c));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
      rr_next_q  <= '0;
    end else begin
      if (grant) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= winner_req.addr;
        aw_len_q   <= winner_req.beats - 1'b1;
        rr_next_q  <= next_client(winner);
      end else if (axi.awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign axi.awid = AxiWriteId;
  assign axi.awaddr = aw_addr_q;
  assign axi.awlen = AxiLenW'(aw_len_q);
  assign axi.awsize = AxiSizeBeat;
  assign axi.awburst = AxiBurstIncr;
  assign axi.awlock = 1'b0;
  assign axi.awcache = AxiCacheModifiable;
  assign axi.awprot = '0;
  assign axi.awqos = '0;
  assign axi.awvalid = aw_valid_q && rst_n;

  // data order and response order
  w_order_t                    w_order_in;
  w_order_t                    w_order_head;
  logic                        w_order_valid;
  logic                        w_order_pop;
  b_order_t                    b_order_in;
  b_order_t                    b_order_head;
  logic                        b_order_valid;
  logic                        b_order_pop;
  logic     [OutstandingW-1:0] b_order_count;
  logic     [OutstandingW-1:0] w_order_count;

  assign w_order_in = '{client: winner, beats: winner_req.beats};
  assign b_order_in = '{client: winner, addr: winner_req.addr};

  gv_fifo #(
      .Width(WOrderW),
      .Depth(MaxWritesOutstanding)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (grant),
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
      .in_valid (grant),
      .in_ready (b_order_in_ready),
      .in_data  (b_order_in),
      .out_valid(b_order_valid),
      .out_ready(b_order_pop),
      .out_data (b_order_head),
      .count    (b_order_count)
  );

  // write data steering
  logic                       w_cur_valid_q;
  client_t                    w_cur_client_q;
  logic    [      BeatsW-1:0] w_cur_left_q;
  logic                       w_cur_last;
  logic    [NumWrClients-1:0] w_cur_select;
  logic                       w_fire;
  logic                       w_load;
  logic                       w_buf_in_ready;
  logic                       w_buf_out_valid;
  w_beat_t                    w_buf_in;
  w_beat_t                    w_buf_head;
  logic    [  WBufCountW-1:0] w_buf_count;

  assign w_cur_last = (w_cur_left_q == OneBeat);
  assign w_fire = w_cur_valid_q && |(client_wvalid & w_cur_select) && w_buf_in_ready;
  assign w_load = !w_cur_valid_q || (w_fire && w_cur_last);
  assign w_order_pop = w_load;

  for (genvar c = 0; c < NumWrClients; c++) begin : g_wready
    assign w_cur_select[c]  = (w_cur_client_q == client_t'(c));
    assign client_wready[c] = w_cur_valid_q && w_cur_select[c] && w_buf_in_ready && rst_n;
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

  // wlast comes from the burst length, not from the client
  always_comb begin
    w_buf_in = '{data: '0, strb: '0, last: w_cur_last};
    for (int unsigned c = 0; c < NumWrClients; c++) begin
      if (w_cur_select[c]) begin
        w_buf_in.data |= client_wdata[c];
        w_buf_in.strb |= client_wstrb[c];
      end
    end
  end

  gv_fifo #(
      .Width(WBeatW),
      .Depth(WBufDepth)
  ) u_w_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (w_fire),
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

  // wlast is rebuilt from the burst length, BID is always the one write ID,
  // and the FIFO counts are read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{
          recon_wr.wlast,
          ring_wr.wlast,
          mmap_wr.wlast,
          axi.bid,
          axi.bresp[0],
          w_order_count,
          b_order_count,
          w_buf_count
      };
  // verilator lint_on UNUSEDSIGNAL

endmodule
