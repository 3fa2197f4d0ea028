module gv_axi_mem
  import gv_pkg::*;
#(
    parameter int unsigned MaxReads  = 32,
    parameter int unsigned MaxWrites = 32
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [  AxiIdW-1:0] m_axi_awid,
    input  logic [   AddrW-1:0] m_axi_awaddr,
    input  logic [ AxiLenW-1:0] m_axi_awlen,
    input  logic [         2:0] m_axi_awsize,
    input  logic [         1:0] m_axi_awburst,
    input  logic                m_axi_awlock,
    input  logic [         3:0] m_axi_awcache,
    input  logic [         2:0] m_axi_awprot,
    input  logic [         3:0] m_axi_awqos,
    input  logic                m_axi_awvalid,
    output logic                m_axi_awready,
    input  logic [AxiDataW-1:0] m_axi_wdata,
    input  logic [AxiStrbW-1:0] m_axi_wstrb,
    input  logic                m_axi_wlast,
    input  logic                m_axi_wvalid,
    output logic                m_axi_wready,
    output logic [  AxiIdW-1:0] m_axi_bid,
    output logic [         1:0] m_axi_bresp,
    output logic                m_axi_bvalid,
    input  logic                m_axi_bready,
    input  logic [  AxiIdW-1:0] m_axi_arid,
    input  logic [   AddrW-1:0] m_axi_araddr,
    input  logic [ AxiLenW-1:0] m_axi_arlen,
    input  logic [         2:0] m_axi_arsize,
    input  logic [         1:0] m_axi_arburst,
    input  logic                m_axi_arlock,
    input  logic [         3:0] m_axi_arcache,
    input  logic [         2:0] m_axi_arprot,
    input  logic [         3:0] m_axi_arqos,
    input  logic                m_axi_arvalid,
    output logic                m_axi_arready,
    output logic [  AxiIdW-1:0] m_axi_rid,
    output logic [AxiDataW-1:0] m_axi_rdata,
    output logic [         1:0] m_axi_rresp,
    output logic                m_axi_rlast,
    output logic                m_axi_rvalid,
    input  logic                m_axi_rready
);

  localparam int unsigned BeatAddrW = AddrW - $clog2(BeatBytes);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeBeat = 3'($clog2(BeatBytes));
  localparam logic [AxiDataW-1:0] ErrorData = {(AxiDataW / 16) {16'hdead}};

  typedef struct packed {
    logic [AxiIdW-1:0]  id;
    logic [AddrW-1:0]   addr;
    logic [AxiLenW-1:0] len;
    logic [1:0]         resp;
    logic [63:0]        due;
  } burst_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } wbeat_t;

  typedef struct packed {
    logic        is_write;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [1:0]  resp;
    logic        persistent;
  } error_range_t;

  // sparse storage of whole beats
  logic [AxiDataW-1:0] storage[logic [BeatAddrW-1:0]];

  // statistics
  int unsigned rd_bursts = 0;
  int unsigned wr_bursts = 0;
  int unsigned rd_errors = 0;
  int unsigned wr_errors = 0;
  int unsigned max_rd_outstanding = 0;
  int unsigned max_wr_outstanding = 0;
  int unsigned rd_outstanding = 0;
  int unsigned wr_outstanding = 0;

  // settings
  bit [31:0] rng_state = 32'h2545_f491;
  int unsigned read_latency_min = 1;
  int unsigned read_latency_max = 1;
  int unsigned read_gap_percent = 0;
  int unsigned ar_backpressure = 0;
  int unsigned write_backpressure = 0;
  int unsigned b_latency_min = 1;
  int unsigned b_latency_max = 1;
  error_range_t errors[$];

  // transactions in flight
  burst_t read_queue[$];
  logic [AxiDataW-1:0] read_data[$];
  burst_t write_queue[$];
  wbeat_t write_beats[$];
  burst_t response_queue[$];
  int unsigned read_beat;
  int unsigned write_beat;
  longint unsigned cycle = 0;

  // random numbers
  function automatic bit [31:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned random_range(input int unsigned lo, input int unsigned hi);
    if (hi <= lo) return lo;
    return lo + (next_random() % (hi - lo + 1));
  endfunction

  function automatic bit random_percent(input int unsigned percent);
    if (percent == 0) return 1'b0;
    return (next_random() % 100) < percent;
  endfunction

  // settings tasks
  task automatic set_seed(input int unsigned seed);
    rng_state = seed ^ 32'h9e37_79b9;
    if (rng_state == 0) rng_state = 32'h2545_f491;
    repeat (4) void'(next_random());
  endtask

  task automatic set_read_latency(input int unsigned min_cycles, input int unsigned max_cycles);
    read_latency_min = (min_cycles == 0) ? 1 : min_cycles;
    read_latency_max = (max_cycles < read_latency_min) ? read_latency_min : max_cycles;
  endtask

  task automatic set_read_gaps(input int unsigned percent);
    read_gap_percent = (percent > 99) ? 99 : percent;
  endtask

  task automatic set_write_backpressure(input int unsigned percent);
    write_backpressure = (percent > 99) ? 99 : percent;
  endtask

  task automatic set_ar_backpressure(input int unsigned percent);
    ar_backpressure = (percent > 99) ? 99 : percent;
  endtask

  task automatic set_b_latency(input int unsigned min_cycles, input int unsigned max_cycles);
    b_latency_min = (min_cycles == 0) ? 1 : min_cycles;
    b_latency_max = (max_cycles < b_latency_min) ? b_latency_min : max_cycles;
  endtask

  task automatic add_error(input bit is_write, input logic [31:0] lo, input logic [31:0] hi,
                           input logic [1:0] resp, input bit persistent);
    error_range_t range;
    range.is_write = is_write;
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    range.persistent = persistent;
    errors.push_back(range);
  endtask

  task automatic clear_errors();
    errors.delete();
  endtask

  // storage access
  function automatic logic [AxiDataW-1:0] read_beat_data(input logic [AddrW-1:0] addr);
    logic [BeatAddrW-1:0] key = addr[AddrW-1:AddrW-BeatAddrW];
    return storage.exists(key) ? storage[key] : '0;
  endfunction

  task automatic write_beat_data(input logic [AddrW-1:0] addr, input logic [AxiDataW-1:0] data,
                                 input logic [AxiStrbW-1:0] strb);
    logic [BeatAddrW-1:0] key = addr[AddrW-1:AddrW-BeatAddrW];
    logic [ AxiDataW-1:0] word = storage.exists(key) ? storage[key] : '0;
    for (int lane = 0; lane < AxiStrbW; lane++) begin
      if (strb[lane]) word[lane*8+:8] = data[lane*8+:8];
    end
    storage[key] = word;
  endtask

  task automatic write_byte(input logic [31:0] addr, input logic [7:0] data);
    write_beat_data(addr, AxiDataW'(data) << (8 * addr[3:0]), AxiStrbW'(1) << addr[3:0]);
  endtask

  function automatic logic [7:0] read_byte(input logic [31:0] addr);
    logic [AxiDataW-1:0] word = read_beat_data(addr);
    return word[8*addr[3:0]+:8];
  endfunction

  task automatic load_bytes(input logic [31:0] addr, input logic [7:0] data[]);
    foreach (data[i]) write_byte(addr + 32'(i), data[i]);
  endtask

  // raw bytes of a file, such as a picture, placed at addr
  task automatic load_file(input string path, input logic [31:0] addr, output int unsigned count);
    int fd;
    int ch;
    count = 0;
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $error("gv_axi_mem: cannot open %s", path);
      return;
    end
    ch = $fgetc(fd);
    while (ch >= 0) begin
      write_byte(addr + count, ch[7:0]);
      count++;
      ch = $fgetc(fd);
    end
    $fclose(fd);
  endtask

  task automatic save_file(input string path, input logic [31:0] addr, input int unsigned length);
    int fd;
    fd = $fopen(path, "wb");
    if (fd == 0) begin
      $error("gv_axi_mem: cannot open %s", path);
      return;
    end
    for (int unsigned i = 0; i < length; i++) $fwrite(fd, "%c", read_byte(addr + i));
    $fclose(fd);
  endtask

  task automatic dump(input logic [31:0] addr, input int unsigned length);
    for (int unsigned i = 0; i < length; i += BeatBytes) begin
      $display("%08h: %032h", addr + i, read_beat_data(addr + i));
    end
  endtask

  // the data of every beat of a failed read burst
  function automatic logic [AxiDataW-1:0] error_beat();
    return ErrorData;
  endfunction

  // error ranges
  function automatic logic [1:0] lookup_error(input bit is_write, input logic [AddrW-1:0] addr,
                                              input logic [AxiLenW-1:0] len);
    logic [AddrW-1:0] last = addr + (AddrW'(len) + 1) * BeatBytes - 1;
    foreach (errors[i]) begin
      if (errors[i].is_write == is_write && addr <= errors[i].hi && last >= errors[i].lo) begin
        logic [1:0] resp = errors[i].resp;
        if (!errors[i].persistent) errors.delete(i);
        return resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // what a subordinate can see of the burst
  function automatic void check_burst(input string kind, input logic [AddrW-1:0] addr,
                                      input logic [AxiLenW-1:0] len, input logic [2:0] size,
                                      input logic [1:0] burst);
    logic [AddrW-1:0] last = addr + (AddrW'(len) + 1) * BeatBytes - 1;
    if (burst != BurstIncr) $error("gv_axi_mem: %s burst type %0d is not INCR", kind, burst);
    if (size != SizeBeat) $error("gv_axi_mem: %s size %0d is not %0d", kind, size, SizeBeat);
    if (addr[AddrW-1:12] != last[AddrW-1:12]) begin
      $error("gv_axi_mem: %s burst at %08h of %0d beats crosses 4 KB", kind, addr, len + 1);
    end
  endfunction

  // read channels
  logic arready_q;
  logic rvalid_q;
  logic [AxiIdW-1:0] rid_q;
  logic [AxiDataW-1:0] rdata_q;
  logic [1:0] rresp_q;
  logic rlast_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      read_data.delete();
      read_beat = 0;
      rd_outstanding = 0;
      arready_q <= 1'b0;
      rvalid_q <= 1'b0;
      rlast_q <= 1'b0;
      rid_q <= '0;
      rdata_q <= '0;
      rresp_q <= '0;
    end else begin
      automatic bit r_free = !rvalid_q;

      // beat taken
      if (rvalid_q && m_axi_rready) begin
        void'(read_data.pop_front());
        r_free = 1'b1;
        if (rlast_q) begin
          void'(read_queue.pop_front());
          read_beat = 0;
          rd_outstanding--;
        end else begin
          read_beat++;
        end
      end

      // address accepted
      if (m_axi_arvalid && arready_q) begin
        burst_t burst;
        check_burst("read", m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst);
        burst.id   = m_axi_arid;
        burst.addr = m_axi_araddr;
        burst.len  = m_axi_arlen;
        burst.resp = lookup_error(1'b0, m_axi_araddr, m_axi_arlen);
        burst.due  = cycle + 64'(random_range(read_latency_min, read_latency_max)) - 1;
        for (int unsigned i = 0; i <= m_axi_arlen; i++) begin
          read_data.push_back((burst.resp == AXI_RESP_OKAY) ? read_beat_data(
                              m_axi_araddr + i * BeatBytes) : ErrorData);
        end
        read_queue.push_back(burst);
        rd_bursts++;
        if (burst.resp != AXI_RESP_OKAY) rd_errors++;
        rd_outstanding++;
        if (rd_outstanding > max_rd_outstanding) max_rd_outstanding = rd_outstanding;
      end
      arready_q <= (rd_outstanding < MaxReads) && !random_percent(ar_backpressure);

      // next beat
      if (r_free) begin
        if (read_queue.size() != 0 && read_queue[0].due <= cycle && !random_percent(
                read_gap_percent
            )) begin
          rvalid_q <= 1'b1;
          rid_q <= read_queue[0].id;
          rdata_q <= read_data[0];
          rresp_q <= read_queue[0].resp;
          rlast_q <= (read_beat == int'(read_queue[0].len));
        end else begin
          rvalid_q <= 1'b0;
          rlast_q  <= 1'b0;
        end
      end
    end
  end

  assign m_axi_arready = arready_q && rst_n;
  assign m_axi_rvalid = rvalid_q && rst_n;
  assign m_axi_rid = rid_q;
  assign m_axi_rdata = rdata_q;
  assign m_axi_rresp = rresp_q;
  assign m_axi_rlast = rlast_q;

  // write channels
  logic awready_q;
  logic wready_q;
  logic bvalid_q;
  logic [AxiIdW-1:0] bid_q;
  logic [1:0] bresp_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_queue.delete();
      write_beats.delete();
      response_queue.delete();
      write_beat = 0;
      wr_outstanding = 0;
      awready_q <= 1'b0;
      wready_q <= 1'b0;
      bvalid_q <= 1'b0;
      bid_q <= '0;
      bresp_q <= '0;
    end else begin
      automatic bit b_free = !bvalid_q;

      // response taken
      if (bvalid_q && m_axi_bready) begin
        void'(response_queue.pop_front());
        wr_outstanding--;
        b_free = 1'b1;
      end

      // address accepted
      if (m_axi_awvalid && awready_q) begin
        burst_t burst;
        check_burst("write", m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst);
        burst.id   = m_axi_awid;
        burst.addr = m_axi_awaddr;
        burst.len  = m_axi_awlen;
        burst.resp = lookup_error(1'b1, m_axi_awaddr, m_axi_awlen);
        burst.due  = 0;
        write_queue.push_back(burst);
        wr_bursts++;
        if (burst.resp != AXI_RESP_OKAY) wr_errors++;
        wr_outstanding++;
        if (wr_outstanding > max_wr_outstanding) max_wr_outstanding = wr_outstanding;
      end

      // data accepted, possibly ahead of its address
      if (m_axi_wvalid && wready_q) begin
        wbeat_t beat;
        beat.data = m_axi_wdata;
        beat.strb = m_axi_wstrb;
        beat.last = m_axi_wlast;
        write_beats.push_back(beat);
      end

      // data matched to addresses in order
      while (write_queue.size() != 0 && write_beats.size() != 0) begin
        automatic wbeat_t beat = write_beats.pop_front();
        automatic burst_t burst = write_queue[0];
        automatic bit expect_last = (write_beat == int'(burst.len));
        if (beat.last != expect_last) begin
          $error("gv_axi_mem: write burst at %08h of %0d beats has WLAST on beat %0d", burst.addr,
                 burst.len + 1, beat.last ? write_beat : int'(burst.len));
        end
        if (burst.resp == AXI_RESP_OKAY) begin
          write_beat_data(burst.addr + write_beat * BeatBytes, beat.data, beat.strb);
        end
        if (expect_last) begin
          burst.due = cycle + 64'(random_range(b_latency_min, b_latency_max)) - 1;
          response_queue.push_back(burst);
          void'(write_queue.pop_front());
          write_beat = 0;
        end else begin
          write_beat++;
        end
      end

      awready_q <= (wr_outstanding < MaxWrites) && !random_percent(write_backpressure);
      wready_q <= (write_beats.size() < 4 * MaxWriteBurstBeats) && !random_percent(
          write_backpressure
      );

      // next response
      if (b_free) begin
        if (response_queue.size() != 0 && response_queue[0].due <= cycle) begin
          bvalid_q <= 1'b1;
          bid_q <= response_queue[0].id;
          bresp_q <= response_queue[0].resp;
        end else begin
          bvalid_q <= 1'b0;
        end
      end
    end
  end

  assign m_axi_awready = awready_q && rst_n;
  assign m_axi_wready = wready_q && rst_n;
  assign m_axi_bvalid = bvalid_q && rst_n;
  assign m_axi_bid = bid_q;
  assign m_axi_bresp = bresp_q;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

endmodule
