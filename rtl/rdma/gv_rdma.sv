module gv_rdma
  import gv_pkg::*;
#(
    parameter int unsigned Outstanding  = MaxReadsOutstanding,
    parameter int unsigned RequestDepth = 2
) (
    input  logic            clk,
    input  logic            rst_n,
           gv_rd_if.dma     src_rd,
           gv_rd_if.dma     ref_rd,
           gv_rd_if.dma     roi_rd,
           gv_rd_if.dma     hist_rd,
           gv_axi_rd_if.mgr axi,
           gv_err_if.src    err,
    output logic            idle
);

  localparam int unsigned BeatIdxW = $clog2(MaxReadBurstBeats);
  localparam int unsigned ClientW = $bits(rd_client_e);
  localparam int unsigned InflightW = $clog2(Outstanding + 1);
  localparam int unsigned AddrQueueDepth = 2;

  typedef struct packed {
    logic [ClientW-1:0]  client;
    logic [RdTagW-1:0]   tag;
    logic [BeatIdxW-1:0] beats;
    logic                req_last;
    logic [AddrW-1:0]    addr;
  } burst_tag_t;

  typedef struct packed {
    logic [AddrW-1:0]    addr;
    logic [BeatIdxW-1:0] beats;
  } burst_addr_t;

  logic running;
  logic addr_valid;

  // client ports as arrays
  logic [NumRdClients-1:0] req_valid;
  logic [NumRdClients-1:0] req_ready;
  gv_rd_req_t req[NumRdClients];
  logic [NumRdClients-1:0] flush;
  logic [NumRdClients-1:0] flush_done_q;

  logic [NumRdClients-1:0] burst_valid;
  logic [AddrW-1:0] burst_addr[NumRdClients];
  logic [BeatIdxW-1:0] burst_beats[NumRdClients];
  logic [NumRdClients-1:0] burst_req_last;
  logic [RdTagW-1:0] burst_tag[NumRdClients];
  logic [NumRdClients-1:0] grant;
  logic [NumRdClients-1:0] busy;

  logic [ClientW-1:0] last_grant_q;
  logic [ClientW-1:0] grant_client;
  logic [NumRdClients-1:0][NumRdClients-1:0] ahead;
  logic issue_ready;
  logic issue;
  burst_tag_t issue_tag;
  burst_addr_t issue_addr;

  logic tag_valid;
  logic tag_pop;
  burst_tag_t tag_head;
  logic [InflightW-1:0] tag_count;

  burst_addr_t addr_head;
  // the tag count already covers the bursts waiting in the address queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(AddrQueueDepth+1)-1:0] addr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [InflightW-1:0] inflight_q[NumRdClients];

  logic beat;
  logic beat_error;
  logic burst_end;
  logic [BeatIdxW-1:0] beat_index_q;
  logic burst_bad_q;

  logic [NumRdClients-1:0] data_valid_q;
  logic [AxiDataW-1:0] data_q;
  logic data_bad_q;
  logic data_last_q;
  logic [RdTagW-1:0] data_tag_q;
  logic err_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign req_valid[RD_CLIENT_SRC] = src_rd.req_valid;
  assign req_valid[RD_CLIENT_REF] = ref_rd.req_valid;
  assign req_valid[RD_CLIENT_ROI] = roi_rd.req_valid;
  assign req_valid[RD_CLIENT_MMAP] = hist_rd.req_valid;
  assign req[RD_CLIENT_SRC] = src_rd.req;
  assign req[RD_CLIENT_REF] = ref_rd.req;
  assign req[RD_CLIENT_ROI] = roi_rd.req;
  assign req[RD_CLIENT_MMAP] = hist_rd.req;
  assign flush[RD_CLIENT_SRC] = src_rd.flush;
  assign flush[RD_CLIENT_REF] = ref_rd.flush;
  assign flush[RD_CLIENT_ROI] = roi_rd.flush;
  assign flush[RD_CLIENT_MMAP] = hist_rd.flush;
  assign src_rd.req_ready = req_ready[RD_CLIENT_SRC];
  assign ref_rd.req_ready = req_ready[RD_CLIENT_REF];
  assign roi_rd.req_ready = req_ready[RD_CLIENT_ROI];
  assign hist_rd.req_ready = req_ready[RD_CLIENT_MMAP];

  // request splitting per client
  for (genvar c = 0; c < NumRdClients; c++) begin : g_client
    gv_rdma_client #(
        .RequestDepth(RequestDepth)
    ) u_client (
        .clk           (clk),
        .rst_n         (rst_n),
        .running       (running),
        .req_valid     (req_valid[c]),
        .req_ready     (req_ready[c]),
        .req           (req[c]),
        .flush         (flush[c]),
        .burst_valid   (burst_valid[c]),
        .burst_addr    (burst_addr[c]),
        .burst_beats   (burst_beats[c]),
        .burst_req_last(burst_req_last[c]),
        .burst_tag     (burst_tag[c]),
        .grant         (grant[c]),
        .busy          (busy[c])
    );
  end

  // round-robin per burst, starting after the last client served
  function automatic int unsigned turn(input int unsigned client, input int unsigned last);
    return (client > last) ? client - last - 1 : client + NumRdClients - 1 - last;
  endfunction

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      for (int o = 0; o < NumRdClients; o++) begin
        ahead[c][o] = turn(o, int'(last_grant_q)) < turn(c, int'(last_grant_q));
      end
    end
  end

  // The grants are one-hot and the queue room comes from the counts, so the
  // flush and reset inputs stay a few gates away from the splitters.
  assign issue_ready = (int'(tag_count) != Outstanding) && (int'(addr_count) != AddrQueueDepth);

  always_comb begin
    for (int c = 0; c < NumRdClients; c++) begin
      grant[c] = issue_ready && burst_valid[c] && ((ahead[c] & burst_valid) == '0);
    end
  end

  assign issue = (grant != '0);

  always_comb begin
    grant_client = '0;
    issue_tag = '0;
    for (int c = 0; c < NumRdClients; c++) begin
      grant_client = grant_client | ({ClientW{grant[c]}} & ClientW'(c));
      issue_tag.tag = issue_tag.tag | ({RdTagW{grant[c]}} & burst_tag[c]);
      issue_tag.beats = issue_tag.beats | ({BeatIdxW{grant[c]}} & burst_beats[c]);
      issue_tag.req_last = issue_tag.req_last | (grant[c] && burst_req_last[c]);
      issue_tag.addr = issue_tag.addr | ({AddrW{grant[c]}} & burst_addr[c]);
    end
    issue_tag.client = grant_client;
    issue_addr.addr  = issue_tag.addr;
    issue_addr.beats = issue_tag.beats;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant_q <= ClientW'(RD_CLIENT_MMAP);
    end else if (issue) begin
      last_grant_q <= grant_client;
    end
  end

  // one entry per burst from issue to its last beat
  gv_fifo #(
      .Width($bits(burst_tag_t)),
      .Depth(Outstanding)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (issue_tag),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data (tag_head),
      .count    (tag_count)
  );

  // address channel queue keeps ARVALID and the payload registered
  gv_fifo #(
      .Width($bits(burst_addr_t)),
      .Depth(AddrQueueDepth)
  ) u_addr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (issue_addr),
      .out_valid(addr_valid),
      .out_ready(axi.arready && rst_n),
      .out_data (addr_head),
      .count    (addr_count)
  );

  assign axi.arid = AxiReadId;
  assign axi.araddr = addr_head.addr;
  assign axi.arlen = AxiLenW'(addr_head.beats);
  assign axi.arsize = 3'($clog2(BeatBytes));
  assign axi.arburst = 2'b01;
  assign axi.arlock = 1'b0;
  assign axi.arcache = 4'b0011;
  assign axi.arprot = '0;
  assign axi.arqos = '0;
  // gate with the reset itself, so nothing is offered in the first reset cycle
  assign axi.arvalid = addr_valid && rst_n;
  assign axi.rready = running && rst_n;

  // read data routed by the oldest tag
  assign beat = axi.rvalid && running && tag_valid;
  assign beat_error = axi.rresp[1];
  assign burst_end = (beat_index_q == tag_head.beats);
  assign tag_pop = beat && burst_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      burst_bad_q  <= 1'b0;
    end else if (beat) begin
      if (burst_end) begin
        beat_index_q <= '0;
        burst_bad_q  <= 1'b0;
      end else begin
        beat_index_q <= beat_index_q + 1'b1;
        burst_bad_q  <= burst_bad_q || beat_error;
      end
    end
  end

  // bursts in flight per client
  for (genvar c = 0; c < NumRdClients; c++) begin : g_inflight
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inflight_q[c] <= '0;
      end else begin
        case ({
          grant[c], tag_pop && (tag_head.client == ClientW'(c))
        })
          2'b10:   inflight_q[c] <= inflight_q[c] + 1'b1;
          2'b01:   inflight_q[c] <= inflight_q[c] - 1'b1;
          default: inflight_q[c] <= inflight_q[c];
        endcase
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flush_done_q[c] <= 1'b0;
      end else begin
        flush_done_q[c] <= flush[c] && (inflight_q[c] == '0);
      end
    end
  end

  // client data register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid_q <= '0;
      data_bad_q   <= 1'b0;
      data_last_q  <= 1'b0;
      data_tag_q   <= '0;
    end else begin
      for (int c = 0; c < NumRdClients; c++) begin
        data_valid_q[c] <= beat && (tag_head.client == ClientW'(c));
      end
      if (beat) begin
        data_bad_q  <= beat_error || burst_bad_q;
        data_last_q <= burst_end && tag_head.req_last;
        data_tag_q  <= tag_head.tag;
      end
    end
  end

  // the data register loads in every cycle, so the beat strobe does not fan out
  // to its 128 enables
  always_ff @(posedge clk) begin
    data_q <= axi.rdata;
  end

  // beats of a flushing client are dropped here, also the one registered as flush rises
  assign src_rd.data_valid = data_valid_q[RD_CLIENT_SRC] && !flush[RD_CLIENT_SRC] && rst_n;
  assign ref_rd.data_valid = data_valid_q[RD_CLIENT_REF] && !flush[RD_CLIENT_REF] && rst_n;
  assign roi_rd.data_valid = data_valid_q[RD_CLIENT_ROI] && !flush[RD_CLIENT_ROI] && rst_n;
  assign hist_rd.data_valid = data_valid_q[RD_CLIENT_MMAP] && !flush[RD_CLIENT_MMAP] && rst_n;
  assign src_rd.data = data_q;
  assign ref_rd.data = data_q;
  assign roi_rd.data = data_q;
  assign hist_rd.data = data_q;
  assign src_rd.data_bad = data_bad_q;
  assign ref_rd.data_bad = data_bad_q;
  assign roi_rd.data_bad = data_bad_q;
  assign hist_rd.data_bad = data_bad_q;
  assign src_rd.data_last = data_last_q;
  assign ref_rd.data_last = data_last_q;
  assign roi_rd.data_last = data_last_q;
  assign hist_rd.data_last = data_last_q;
  assign src_rd.data_tag = data_tag_q;
  assign ref_rd.data_tag = data_tag_q;
  assign roi_rd.data_tag = data_tag_q;
  assign hist_rd.data_tag = data_tag_q;
  assign src_rd.flush_done = flush_done_q[RD_CLIENT_SRC] && flush[RD_CLIENT_SRC] && rst_n;
  assign ref_rd.flush_done = flush_done_q[RD_CLIENT_REF] && flush[RD_CLIENT_REF] && rst_n;
  assign roi_rd.flush_done = flush_done_q[RD_CLIENT_ROI] && flush[RD_CLIENT_ROI] && rst_n;
  assign hist_rd.flush_done = flush_done_q[RD_CLIENT_MMAP] && flush[RD_CLIENT_MMAP] && rst_n;

  // error capture, one report per failing burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err.err     <= '0;
    end else begin
      err_valid_q <= beat && beat_error && !burst_bad_q;
      if (beat && beat_error && !burst_bad_q) begin
        err.err.is_write <= 1'b0;
        err.err.client <= tag_head.client;
        err.err.resp <= axi_resp_e'(axi.rresp);
        err.err.addr <= tag_head.addr;
      end
    end
  end

  assign err.valid = err_valid_q && rst_n;

  assign idle = (busy == '0) && (tag_count == '0) && (data_valid_q == '0);

endmodule
