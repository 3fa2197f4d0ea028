module gv_rdma_formal
  import gv_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic       [NumRdClients-1:0] req_valid,
    input gv_rd_req_t [NumRdClients-1:0] req,
    input logic       [NumRdClients-1:0] flush,
    input logic                          arready,
    input logic                          rvalid,
    input logic       [             1:0] rresp,
    input logic                          rlast,
    input logic       [    AxiDataW-1:0] rdata,
    input logic                          calm
);

  // proof size, which the helper invariants below are written for
  localparam int unsigned Outstanding = 2;
  localparam int unsigned RequestDepth = 1;
  localparam int unsigned MaxRowBeats = 2;
  localparam int unsigned ProgressBound = 5;

  localparam int unsigned CountW = $clog2(Outstanding + 2);
  localparam int unsigned OwedW = 4;
  localparam int unsigned LenW = 2;

  gv_rd_if rd[NumRdClients] ();
  gv_axi_rd_if axi ();
  gv_err_if err ();
  logic idle;

  logic [NumRdClients-1:0] req_ready;
  logic [NumRdClients-1:0] data_valid;
  logic [NumRdClients-1:0] flush_done;

  for (genvar c = 0; c < NumRdClients; c++) begin : g_client
    assign rd[c].req_valid = req_valid[c];
    assign rd[c].req = req[c];
    assign rd[c].flush = flush[c];
    assign req_ready[c] = rd[c].req_ready;
    assign data_valid[c] = rd[c].data_valid;
    assign flush_done[c] = rd[c].flush_done;
  end

  assign axi.arready = arready;
  assign axi.rvalid = rvalid;
  assign axi.rresp = rresp;
  assign axi.rlast = rlast;
  assign axi.rdata = rdata;
  assign axi.rid = AxiReadId;

  gv_rdma #(
      .Outstanding (Outstanding),
      .RequestDepth(RequestDepth)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .src_rd(rd[0]),
      .ref_rd(rd[1]),
      .roi_rd(rd[2]),
      .hist_rd(rd[3]),
      .axi   (axi),
      .err   (err),
      .idle  (idle)
  );

  // subordinate bookkeeping: bursts accepted and the beat within the oldest
  logic started;
  logic [CountW-1:0] outstanding;
  logic [LenW-1:0] burst_len[Outstanding];
  logic [$clog2(Outstanding)-1:0] head;
  logic [$clog2(Outstanding)-1:0] tail;
  logic [LenW-1:0] beat_index;
  logic [OwedW-1:0] owed[NumRdClients];
  logic [2:0] stall_cycles;

  wire ar_fire = axi.arvalid && arready;
  wire r_fire = rvalid && axi.rready;
  wire r_end = r_fire && (beat_index == burst_len[head]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      head <= '0;
      tail <= '0;
      beat_index <= '0;
    end else begin
      if (ar_fire) begin
        burst_len[tail] <= axi.arlen[LenW-1:0];
        tail <= tail + 1'b1;
      end
      if (r_fire) begin
        beat_index <= r_end ? '0 : beat_index + 1'b1;
      end
      if (r_end) begin
        head <= head + 1'b1;
      end
      outstanding <= outstanding + CountW'(ar_fire) - CountW'(r_end);
    end
  end

  // beats each client is still owed
  for (genvar c = 0; c < NumRdClients; c++) begin : g_owed
    always_ff @(posedge clk) begin
      if (!rst_n || flush[c]) begin
        owed[c] <= '0;
      end else begin
        owed[c] <= owed[c] - OwedW'(data_valid[c]) +
            ((req_valid[c] && req_ready[c]) ? OwedW'(req[c].row_beats) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
  end

  // cycles in a row without a read beat while the design has work
  always_ff @(posedge clk) begin
    if (!rst_n || !calm || idle || r_fire) begin
      stall_cycles <= '0;
    end else if (stall_cycles != '1) begin
      stall_cycles <= stall_cycles + 1'b1;
    end
  end

  // environment
  logic calm_q;
  logic [NumRdClients-1:0] req_wait_q;
  gv_rd_req_t [NumRdClients-1:0] req_q;
  logic [NumRdClients-1:0] flush_wait_q;

  always_ff @(posedge clk) begin
    calm_q <= calm && rst_n;
    for (int c = 0; c < NumRdClients; c++) begin
      req_wait_q[c] <= rst_n && req_valid[c] && !req_ready[c];
      req_q[c] <= req[c];
      flush_wait_q[c] <= rst_n && flush[c] && !flush_done[c];
    end
  end

  // the proof starts in reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    assume (!first_cycle || !rst_n);
    assume (!rvalid || (outstanding != '0));
    assume (!rvalid || (rlast == (beat_index == burst_len[head])));
    assume (!calm_q || (calm && rst_n));
    assume (!calm || (arready && (rvalid || outstanding == '0) && req_valid == '0));
    for (int c = 0; c < NumRdClients; c++) begin
      assume (!req_valid[c] || (req[c].rows == 8'd1 &&
          req[c].row_beats != '0 && req[c].row_beats <= 5'(MaxRowBeats) &&
          req[c].addr[3:0] == '0 && req[c].stride[3:0] == '0));
      assume (!req_wait_q[c] || !rst_n || (req_valid[c] && req[c] == req_q[c]));
      assume (!flush_wait_q[c] || !rst_n || flush[c]);
    end
  end

  // beats the design holds for each client, read from its queues; the tag
  // entry layout is {client, tag, beats, req_last, addr}
  localparam int unsigned TagEntryW = 2 + RdTagW + 2 + 1 + AddrW;
  localparam int unsigned TagClientLsb = TagEntryW - 2;
  localparam int unsigned TagBeatsLsb = AddrW + 1;

  logic [OwedW-1:0] held[NumRdClients];
  logic [NumRdClients-1:0] active_legal;
  logic [NumRdClients-1:0] queue_legal;

  for (genvar c = 0; c < NumRdClients; c++) begin : g_held
    logic [OwedW-1:0] queued_beats;
    logic [OwedW-1:0] active_beats;
    logic [OwedW-1:0] tag_beats;
    logic [TagEntryW-1:0] entry[Outstanding];
    logic entry_valid[Outstanding];

    always_comb begin
      queued_beats = u_dut.g_client[c].u_client.queue_valid ?
          OwedW'(u_dut.g_client[c].u_client.queue_head.row_beats) : '0;
      active_beats = u_dut.g_client[c].u_client.active ?
          OwedW'(u_dut.g_client[c].u_client.beats_left_q) : '0;
      tag_beats = '0;
      for (int i = 0; i < Outstanding; i++) begin
        entry[i] = u_dut.u_tags.entries[i];
        entry_valid[i] = (u_dut.u_tags.count == 2'd2) ||
            (u_dut.u_tags.count == 2'd1 && u_dut.u_tags.rd_ptr == 1'(i));
        if (entry_valid[i] && entry[i][TagClientLsb+:2] == 2'(c)) begin
          tag_beats = tag_beats + OwedW'(entry[i][TagBeatsLsb+:2]) + 1'b1;
        end
      end
      if (u_dut.tag_valid && u_dut.tag_head.client == 2'(c)) begin
        tag_beats = tag_beats - OwedW'(u_dut.beat_index_q);
      end
      held[c] = queued_beats + active_beats + tag_beats + OwedW'(u_dut.data_valid_q[c]);
    end

    assign active_legal[c] = !u_dut.g_client[c].u_client.active ||
        (u_dut.g_client[c].u_client.beats_left_q != '0 &&
         u_dut.g_client[c].u_client.beats_left_q <= 5'(MaxRowBeats) &&
         u_dut.g_client[c].u_client.rows_left_q == 8'd1);
    assign queue_legal[c] = !u_dut.g_client[c].u_client.queue_valid ||
        (u_dut.g_client[c].u_client.queue_head.rows == 8'd1 &&
         u_dut.g_client[c].u_client.queue_head.row_beats != '0 &&
         u_dut.g_client[c].u_client.queue_head.row_beats <= 5'(MaxRowBeats));
  end

  // properties, each also in the bound checker
  logic tags_match_bursts;
  logic ar_limit;
  logic r_tagged;
  logic r_last_aligned;
  logic progress;
  logic [NumRdClients-1:0] data_requested;
  logic [NumRdClients-1:0] flush_done_clean;

  // proof helpers
  logic beat_in_burst;
  logic [NumRdClients-1:0] owed_held;
  logic [NumRdClients-1:0] inflight_counted;
  logic queues_aligned;
  logic [TagEntryW-1:0] tag_entry[Outstanding];
  logic [1:0] addr_entry_beats[2];
  logic [1:0] entry_client_count[NumRdClients];

  always_comb begin
    tags_match_bursts = int'(u_dut.tag_count) == int'(u_dut.addr_count) + int'(outstanding);
    ar_limit = outstanding <= CountW'(Outstanding);
    r_tagged = !r_fire || u_dut.tag_valid;
    r_last_aligned = !r_fire || (rlast == u_dut.burst_end);
    progress = stall_cycles < 3'(ProgressBound);
    beat_in_burst = u_dut.tag_valid ? u_dut.beat_index_q <= u_dut.tag_head.beats :
        u_dut.beat_index_q == '0;

    // the oldest tag entries are the outstanding bursts, the younger ones wait
    // in the address queue, and every queue keeps its pointers consistent
    queues_aligned = u_dut.u_tags.count <= 2'd2 && u_dut.u_addr.count <= 2'd2 &&
        outstanding <= CountW'(2) &&
        u_dut.u_tags.wr_ptr == (u_dut.u_tags.rd_ptr ^ u_dut.u_tags.count[0]) &&
        u_dut.u_addr.wr_ptr == (u_dut.u_addr.rd_ptr ^ u_dut.u_addr.count[0]) &&
        tail == (head ^ outstanding[0]) &&
        (outstanding == '0 ? beat_index == '0 && u_dut.beat_index_q == '0 :
         beat_index == u_dut.beat_index_q);
    for (int k = 0; k < 2; k++) begin
      tag_entry[k] = u_dut.u_tags.entries[u_dut.u_tags.rd_ptr^1'(k)];
      addr_entry_beats[k] = u_dut.u_addr.entries[u_dut.u_addr.rd_ptr^1'(k)][1:0];
    end
    if (outstanding >= CountW'(1)) begin
      queues_aligned = queues_aligned && burst_len[head] == tag_entry[0][TagBeatsLsb+:2];
    end
    if (outstanding == CountW'(2)) begin
      queues_aligned = queues_aligned && burst_len[head^1'b1] == tag_entry[1][TagBeatsLsb+:2];
    end
    if (outstanding == CountW'(1) && u_dut.addr_count == 2'd1) begin
      queues_aligned = queues_aligned && addr_entry_beats[0] == tag_entry[1][TagBeatsLsb+:2];
    end
    if (outstanding == '0 && u_dut.addr_count >= 2'd1) begin
      queues_aligned = queues_aligned && addr_entry_beats[0] == tag_entry[0][TagBeatsLsb+:2];
    end
    if (outstanding == '0 && u_dut.addr_count == 2'd2) begin
      queues_aligned = queues_aligned && addr_entry_beats[1] == tag_entry[1][TagBeatsLsb+:2];
    end

    for (int c = 0; c < NumRdClients; c++) begin
      entry_client_count[c] = '0;
      for (int k = 0; k < 2; k++) begin
        if (k < int'(u_dut.u_tags.count) && tag_entry[k][TagClientLsb+:2] == 2'(c)) begin
          entry_client_count[c] = entry_client_count[c] + 1'b1;
        end
      end
      inflight_counted[c] = u_dut.inflight_q[c] == 2'(entry_client_count[c]);
      data_requested[c] = !data_valid[c] || (owed[c] != '0);
      flush_done_clean[c] = !flush_done[c] || u_dut.inflight_q[c] == '0;
      owed_held[c] = flush[c] || owed[c] == held[c];
    end
  end

  // every property is proved as one conjunction, so each can lean on the others
  wire safe = tags_match_bursts && ar_limit && r_tagged && r_last_aligned && beat_in_burst &&
      (&data_requested) && (&flush_done_clean) && (&owed_held) && (&active_legal) &&
      (&queue_legal) && (&inflight_counted) && queues_aligned;

  always_comb begin
    if (started && rst_n) begin
      rdma_properties : assert (safe && progress);
    end
  end

  // reachability of the interesting cases
  always_comb begin
    if (started && rst_n) begin
      error_reported : cover (err.valid);
      bursts_full : cover (outstanding == CountW'(Outstanding));
      beat_discarded : cover (r_fire && flush[u_dut.tag_head.client]);
      calm_with_work : cover (calm && stall_cycles == 3'd3);
      flush_finished : cover (flush_done == '1);
    end
  end

  // an error burst of every client, each retired like any other burst
  for (genvar c = 0; c < NumRdClients; c++) begin : g_client_error
    always_comb begin
      if (started && rst_n) begin
        client_error_reported : cover (err.valid && err.err.client == 2'(c));
      end
    end
  end

endmodule
