module tb_top_drain
  import tb_top_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [31:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic        irq
);

  localparam int MaxLogged = 16;
  localparam logic [31:0] PushBits = 32'(1) << IrqDone | 32'(1) << IrqError;

  typedef struct {
    bit is_write;
    int unsigned addr;
    int beats;
    longint unsigned cycle;
  } burst_t;

  typedef struct {
    bit is_write;
    longint unsigned lo;
    longint unsigned hi;
    string name;
  } own_t;

  longint unsigned cycle = 0;

  // bursts in flight; IDs are 0, so R and B come back in issue order
  burst_t reads[$];
  burst_t writes[$];

  // a completion is first seen at an exact interrupt edge or at the CPL_INFO read that shows it
  logic [31:0] irq_enable = '0;
  longint unsigned setup_cycle = 0;
  longint unsigned last_irq_high = 0;
  bit irq_before = 1'b0;
  bit armed = 1'b0;
  bit have_rise = 1'b0;
  longint unsigned rise_cycle;
  burst_t rise_open[$];
  burst_t setup_open[$];
  burst_t since_rise[$];
  burst_t since_setup[$];
  bit identified = 1'b0;

  // what stays forbidden after the completion of the job last identified
  bit idle = 1'b0;
  bit idle_reported = 1'b0;
  string idle_what;
  own_t owned[$];
  string owned_what;
  bit owned_reported = 1'b0;

  // completions checked, at an interrupt edge and with the block idle
  int checked = 0;
  int at_edge = 0;
  int idle_checked = 0;

  function automatic void summary();
    $display(
        "tb_top: drain checked at %0d completions, %0d at the interrupt edge, %0d with no job queued behind",
        checked, at_edge, idle_checked);
  endfunction

  function automatic string burst_text(input burst_t b);
    return $sformatf(
        "%s burst at %08h of %0d beats issued at cycle %0d",
        b.is_write ? "AW" : "AR",
        b.addr,
        b.beats,
        b.cycle
    );
  endfunction

  function automatic string owner_of(input burst_t b);
    longint unsigned last = longint'(b.addr) + 16 * longint'(b.beats);
    foreach (owned[i])
    if (owned[i].is_write == b.is_write && longint'(b.addr) < owned[i].hi && last > owned[i].lo)
      return owned[i].name;
    return "";
  endfunction

  function automatic void own(input bit is_write, input longint unsigned lo,
                              input longint unsigned bytes, input string name);
    own_t range;
    range.is_write = is_write;
    range.lo = lo;
    range.hi = lo + bytes;
    range.name = name;
    owned.push_back(range);
  endfunction

  // The buffers of a completed job that no job queued behind it may touch. The one next job
  // of the stream reads the picture just written and writes over the old reference, so the
  // old reference is read and the new picture written by this job alone. A second job of
  // the stream behind it would swap the two, so then only the sources are owned.
  function automatic void own_job(input tb_job job, input int status);
    tb_stream_cfg c = job.cfg;
    int s = job.stream;
    bit coded = !(status inside {StAbortedQueued, StRingNoRoom});
    bit reference_read = tb_top.u_host.ref_valid[s];
    int reference = tb_top.u_host.ref_buf[s];
    int written = reference_read ? 1 - reference : reference;
    int same_stream = 0;
    bit shared = 1'b0;
    own(1'b0, job.src_luma, longint'(c.src_stride) * c.height, "source luma");
    own(1'b0, job.src_chroma, longint'(c.src_stride) * c.height / 2, "source chroma");
    if (!coded) return;
    for (int i = 1; i < tb_top.u_host.pending.size(); i++) begin
      tb_stream_cfg other = tb_top.u_host.pending[i].cfg;
      if (tb_top.u_host.pending[i].stream == s) begin
        same_stream++;
        if (other.recon_base[0] != c.recon_base[0] || other.recon_base[1] != c.recon_base[1])
          shared = 1'b1;
      end else begin
        for (int a = 0; a < 2; a++)
        for (int b = 0; b < 2; b++)
        if (longint'(other.recon_base[a]) < longint'(c.recon_base[b]) + c.recon_bytes() &&
            longint'(c.recon_base[b]) < longint'(other.recon_base[a]) + other.recon_bytes())
          shared = 1'b1;
      end
    end
    if (shared || same_stream > 1) return;
    if (reference_read)
      own(1'b0, c.recon_base[reference], c.recon_bytes(), $sformatf(
          "reference buffer %0d", reference));
    own(1'b1, c.recon_base[written], c.recon_bytes(), $sformatf("reconstruction buffer %0d", written
        ));
  endfunction

  // the completion of job id with status, seen at cycle seen
  function automatic void completion_seen(input int id, input int status,
                                          input longint unsigned seen, input string how,
                                          input burst_t open[$], input burst_t later[$]);
    tb_job job;
    string what;
    owned.delete();
    idle = 1'b0;
    if (tb_top.u_host.pending.size() == 0 || tb_top.u_host.pending[0].id != id) return;
    job = tb_top.u_host.pending[0];
    checked++;
    at_edge += int'(how == "interrupt");
    what = $sformatf("drain: job %0d (%s) completion seen at cycle %0d (%s)", id,
                     status_name(status), seen, how);

    // nothing queued behind, so the block is idle from the push on
    if (tb_top.u_host.pending.size() == 1) begin
      idle_what = {what, " with no job queued or running"};
      idle_checked++;
      if (open.size() != 0)
        tb_top.u_host.fail($sformatf(
                           "%s: %s still outstanding, %0d bursts in all",
                           idle_what,
                           burst_text(
                               open[0]
                           ),
                           open.size()
                           ));
      else if (later.size() != 0) tb_top.u_host.fail({idle_what, ": ", burst_text(later[0])});
      idle = 1'b1;
      idle_reported = open.size() != 0 || later.size() != 0;
      return;
    end

    // a job queued behind may run at once, so only the job's own buffers are checked
    own_job(job, status);
    owned_what = {what, " with a job queued behind"};
    owned_reported = 1'b0;
    foreach (open[i])
    if (owner_of(open[i]) != "") begin
      tb_top.u_host.fail(
          {
          owned_what, ": ", burst_text(open[i]), " to its ", owner_of(open[i]), " still outstanding"
          });
      owned_reported = 1'b1;
    end
    foreach (later[i])
    if (!owned_reported && owner_of(later[i]) != "") begin
      tb_top.u_host.fail({owned_what, ": ", burst_text(later[i]), " to its ", owner_of(later[i])});
      owned_reported = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      since_rise.delete();
      since_setup.delete();
      owned.delete();
      irq_enable = '0;
      armed = 1'b0;
      have_rise = 1'b0;
      identified = 1'b0;
      idle = 1'b0;
      irq_before = 1'b0;
      rise_open.delete();
      setup_open.delete();
    end else begin
      automatic bit apb_done = psel && penable && pready;
      automatic burst_t issued[$];
      automatic burst_t b;

      // interrupt edges that can only come from a push
      if (irq) last_irq_high = cycle;
      if (irq && !irq_before && armed) begin
        armed = 1'b0;
        have_rise = 1'b1;
        rise_cycle = cycle;
        rise_open = reads;
        foreach (writes[i]) rise_open.push_back(writes[i]);
        since_rise.delete();
      end
      irq_before = irq;
      if (psel && !penable) begin
        setup_cycle = cycle;
        if (!pwrite && paddr == RegCplInfo) begin
          setup_open = reads;
          foreach (writes[i]) setup_open.push_back(writes[i]);
          since_setup.delete();
        end
      end

      // requests of this cycle count as issued after a completion seen in it
      if (m_axi_arvalid && m_axi_arready) begin
        b = '{1'b0, m_axi_araddr, int'(m_axi_arlen) + 1, cycle};
        issued.push_back(b);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        b = '{1'b1, m_axi_awaddr, int'(m_axi_awlen) + 1, cycle};
        issued.push_back(b);
      end
      foreach (issued[i]) begin
        if (issued[i].is_write) writes.push_back(issued[i]);
        else reads.push_back(issued[i]);
        if (since_rise.size() < MaxLogged) since_rise.push_back(issued[i]);
        if (since_setup.size() < MaxLogged) since_setup.push_back(issued[i]);
        if (idle && !idle_reported) begin
          tb_top.u_host.fail({idle_what, ": ", burst_text(issued[i])});
          idle_reported = 1'b1;
        end
        if (!owned_reported && owner_of(issued[i]) != "") begin
          tb_top.u_host.fail(
              {owned_what, ": ", burst_text(issued[i]), " to its ", owner_of(issued[i])});
          owned_reported = 1'b1;
        end
      end
      if (idle && !idle_reported && (m_axi_arvalid || m_axi_awvalid)) begin
        tb_top.u_host.fail($sformatf(
                           "%s: %s at %08h asserted at cycle %0d",
                           idle_what,
                           m_axi_arvalid ? "ARVALID" : "AWVALID",
                           m_axi_arvalid ? m_axi_araddr : m_axi_awaddr,
                           cycle
                           ));
        idle_reported = 1'b1;
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast && reads.size() != 0)
        void'(reads.pop_front());
      if (m_axi_bvalid && m_axi_bready && writes.size() != 0) void'(writes.pop_front());

      // host accesses that start or end a window
      if (psel && !penable && pwrite && paddr == RegJobSubmit && pstrb[0] && pwdata[0]) begin
        idle = 1'b0;
        owned.delete();
      end
      if (apb_done && pwrite && paddr == RegIrqEnable) begin
        for (int lane = 0; lane < 4; lane++)
        if (pstrb[lane]) irq_enable[8*lane+:8] = pwdata[8*lane+:8];
        armed = 1'b0;
      end
      if (apb_done && pwrite && paddr == RegCplPop) begin
        identified = 1'b0;
        have_rise  = 1'b0;
      end
      if (apb_done && !pwrite && paddr == RegCplInfo) begin
        if (!prdata[CplValidBit]) begin
          // empty with the interrupt low since the read, so the next push raises it
          identified = 1'b0;
          have_rise = 1'b0;
          armed = irq_enable[IrqDone] && (irq_enable & ~PushBits) == 0 && last_irq_high < setup_cycle;
        end else if (!identified) begin
          identified = 1'b1;
          if (have_rise)
            completion_seen(int'(prdata[7:0]), int'(prdata[15:12]), rise_cycle, "interrupt",
                            rise_open, since_rise);
          else
            completion_seen(int'(prdata[7:0]), int'(prdata[15:12]), setup_cycle, "CPL_INFO read",
                            setup_open, since_setup);
          have_rise = 1'b0;
          armed = 1'b0;
        end
      end
    end
    cycle++;
  end

endmodule
