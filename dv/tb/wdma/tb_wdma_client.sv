module tb_wdma_client
  import gv_pkg::*;
#(
    parameter int unsigned Client = 0,
    parameter logic [AddrW-1:0] RegionBase = 32'h0010_0000,
    parameter int unsigned RegionPages = 4
) (
    input logic           clk,
    input logic           rst_n,
          gv_wr_if.client port,
    input logic           err_valid,
    input gv_bus_err_t    err_report
);

  localparam int unsigned PageBeats = 4096 / BeatBytes;

  typedef struct {
    logic [AddrW-1:0]    addr;
    int unsigned         beats;
    logic [AxiDataW-1:0] data[MaxWriteBurstBeats];
    logic [AxiStrbW-1:0] strb[MaxWriteBurstBeats];
    logic [1:0]          resp;
  } burst_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } beat_t;

  typedef struct {
    logic [AddrW-1:0] lo;
    logic [AddrW-1:0] hi;
    logic [1:0]       resp;
    bit               persistent;
  } error_range_t;

  // settings
  int unsigned budget = 0;
  int unsigned req_gap = 0;
  int unsigned data_gap = 0;
  int unsigned full_burst_percent = 30;
  int unsigned max_beats = MaxWriteBurstBeats;
  bit hold_data = 1'b0;
  logic [AddrW-1:0] directed[$];
  error_range_t error_ranges[$];

  // results
  int unsigned errors = 0;
  int unsigned bursts_done = 0;
  int unsigned bus_errors = 0;
  int unsigned beats_sent = 0;
  int unsigned reset_accepts = 0;

  // expected memory image of the region
  logic [7:0] image[logic [AddrW-1:0]];
  bit unknown[logic [AddrW-1:0]];

  burst_t next_req;
  burst_t responses[$];
  beat_t beats[$];
  bit first_after_reset = 1'b0;

  function automatic int unsigned pick(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic burst_t make_burst();
    burst_t burst;
    int unsigned page;
    int unsigned offset;
    burst.beats = ($urandom % 100 < full_burst_percent) ? MaxWriteBurstBeats : pick(1, max_beats);
    if (directed.size() != 0) begin
      burst.addr = directed.pop_front();
      offset = int'(burst.addr[11:4]);
      if (offset + burst.beats > PageBeats) burst.beats = PageBeats - offset;
    end else begin
      page = pick(0, RegionPages - 1);
      offset = pick(0, PageBeats - burst.beats);
      burst.addr = RegionBase + AddrW'(page * 4096 + offset * BeatBytes);
    end
    for (int unsigned i = 0; i < burst.beats; i++) begin
      burst.data[i] = {$urandom, $urandom, $urandom, $urandom};
      burst.strb[i] = ($urandom % 100 < 70) ? '1 : AxiStrbW'($urandom);
    end
    burst.resp = AXI_RESP_OKAY;
    return burst;
  endfunction

  // first error range hit, in the order the memory sees the bursts
  function automatic logic [1:0] predict_resp(input logic [AddrW-1:0] addr,
                                              input int unsigned beats_in_burst);
    logic [AddrW-1:0] last = addr + AddrW'(beats_in_burst * BeatBytes - 1);
    foreach (error_ranges[i]) begin
      if (addr <= error_ranges[i].hi && last >= error_ranges[i].lo) begin
        logic [1:0] resp = error_ranges[i].resp;
        if (!error_ranges[i].persistent) error_ranges.delete(i);
        return resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic void add_error(input logic [AddrW-1:0] lo, input logic [AddrW-1:0] hi,
                                    input logic [1:0] resp, input bit persistent);
    error_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    range.persistent = persistent;
    error_ranges.push_back(range);
  endfunction

  function automatic void clear_errors();
    error_ranges.delete();
  endfunction

  function automatic void start(input int unsigned bursts, input int unsigned req_gap_percent,
                                input int unsigned data_gap_percent);
    budget   = bursts;
    req_gap  = req_gap_percent;
    data_gap = data_gap_percent;
  endfunction

  function automatic int unsigned unanswered();
    return responses.size();
  endfunction

  function automatic bit done();
    return budget == 0 && !port.req_valid && responses.size() == 0 && beats.size() == 0;
  endfunction

  function automatic logic [7:0] expected_byte(input logic [AddrW-1:0] addr);
    return image.exists(addr) ? image[addr] : 8'h00;
  endfunction

  function automatic bit byte_known(input logic [AddrW-1:0] addr);
    return !unknown.exists(addr);
  endfunction

  function automatic void fail(input string message);
    errors++;
    $display("ERROR client %0d at %0t: %s", Client, $time, message);
  endfunction

  function automatic void forget(input burst_t burst);
    for (int unsigned i = 0; i < burst.beats; i++) begin
      for (int unsigned b = 0; b < BeatBytes; b++) begin
        if (burst.strb[i][b]) unknown[burst.addr+AddrW'(i*BeatBytes+b)] = 1'b1;
      end
    end
  endfunction

  function automatic void apply(input burst_t burst);
    for (int unsigned i = 0; i < burst.beats; i++) begin
      for (int unsigned b = 0; b < BeatBytes; b++) begin
        if (burst.strb[i][b]) begin
          logic [AddrW-1:0] addr = burst.addr + AddrW'(i * BeatBytes + b);
          image[addr] = burst.data[i][8*b+:8];
          if (unknown.exists(addr)) unknown.delete(addr);
        end
      end
    end
  endfunction

  function automatic void load_request();
    next_req = make_burst();
    budget--;
  endfunction

  initial begin
    port.req_valid = 1'b0;
    port.req = '0;
    port.wvalid = 1'b0;
    port.wdata = '0;
    port.wstrb = '0;
    port.wlast = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      // bursts in flight may or may not have reached memory
      foreach (responses[i]) forget(responses[i]);
      responses.delete();
      beats.delete();
      port.wvalid <= 1'b0;
      first_after_reset = 1'b1;
      if (!port.req_valid && budget != 0) begin
        load_request();
        port.req_valid <= 1'b1;
        port.req <= '{addr: next_req.addr, beats: 5'(next_req.beats)};
      end
    end else begin
      automatic bit req_busy = port.req_valid;
      automatic bit w_busy = port.wvalid;

      // response
      if (port.bvalid) begin
        if (responses.size() == 0) begin
          fail("bvalid with no burst outstanding");
        end else begin
          automatic burst_t burst = responses.pop_front();
          automatic bit expect_error = burst.resp != AXI_RESP_OKAY;
          if (port.berr != expect_error) begin
            fail($sformatf(
                 "burst at %08h berr %0b, expected %0b", burst.addr, port.berr, expect_error));
          end
          if (expect_error) begin
            bus_errors++;
            if (!err_valid || err_report.client != Client[1:0] || err_report.resp != burst.resp ||
                err_report.addr != burst.addr || !err_report.is_write) begin
              fail($sformatf(
                   "error report %0b %p for burst at %08h with response %0d",
                   err_valid,
                   err_report,
                   burst.addr,
                   burst.resp
                   ));
            end
          end else begin
            apply(burst);
          end
          bursts_done++;
        end
      end

      // idle follows the accepted and unanswered bursts
      if (port.idle != (responses.size() == 0)) begin
        fail($sformatf("idle %0b with %0d bursts unanswered", port.idle, responses.size()));
      end

      // request
      if (first_after_reset && port.req_valid) begin
        if (port.req_ready) reset_accepts++;
        else fail("request in the first cycle after reset not accepted");
      end
      first_after_reset = 1'b0;
      if (port.req_valid && port.req_ready) begin
        next_req.resp = predict_resp(next_req.addr, next_req.beats);
        responses.push_back(next_req);
        for (int unsigned i = 0; i < next_req.beats; i++) begin
          beats.push_back('{data: next_req.data[i], strb: next_req.strb[i],
                          last: (i == next_req.beats - 1)});
        end
        req_busy = 1'b0;
      end
      if (!req_busy) begin
        if (budget != 0 && $urandom % 100 >= req_gap) begin
          load_request();
          port.req_valid <= 1'b1;
          port.req <= '{addr: next_req.addr, beats: 5'(next_req.beats)};
        end else begin
          port.req_valid <= 1'b0;
        end
      end

      // data
      if (port.wvalid && port.wready) begin
        void'(beats.pop_front());
        beats_sent++;
        w_busy = 1'b0;
      end
      if (!w_busy) begin
        if (beats.size() != 0 && !hold_data && $urandom % 100 >= data_gap) begin
          port.wvalid <= 1'b1;
          port.wdata  <= beats[0].data;
          port.wstrb  <= beats[0].strb;
          port.wlast  <= beats[0].last;
        end else begin
          port.wvalid <= 1'b0;
        end
      end
    end
  end

endmodule
