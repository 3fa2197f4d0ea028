module gv_rc_table_chk
  import gv_pkg::*;
  import gv_rc_pkg::*;
#(
    parameter  int unsigned QueueDepth   = 4,
    localparam int unsigned QueueCountW  = $clog2(QueueDepth) + 1,
    localparam int unsigned TableAddrW   = 2 + MbYW,
    localparam int unsigned ReadLatency  = 3,
    localparam int unsigned ReadyLatency = 56,
    localparam int unsigned AcceptBound  = 600
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      setup,
    input stream_e                   setup_stream,
    input logic    [    MbRowsW-1:0] setup_rows,
    input logic                      setup_writes,
    input logic                      ready,
    input logic                      flat,
    input logic                      read_valid,
    input logic    [       MbYW-1:0] read_row,
    input logic                      read_done,
    input logic                      head_valid,
    input logic    [       MbYW-1:0] head_row,
    input logic                      tail_valid,
    input logic    [       MbYW-1:0] tail_row,
    input logic                      finish,
    input logic                      finish_accept,
    input logic                      finish_spoil,
    input logic                      busy,
    input logic                      head_taken,
    input logic                      tail_taken,
    input logic    [QueueCountW-1:0] queue_count,
    input logic                      pop,
    input logic                      write_valid,
    input logic    [ TableAddrW-1:0] write_addr,
    input logic                      ram_read,
    input logic                      ram_read_walk,
    input logic    [ TableAddrW-1:0] ram_read_addr,
    input logic    [ NumStreams-1:0] table_bank,
    input logic    [ NumStreams-1:0] table_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // picture since the last setup, followed from the ports
  logic                         started;
  stream_e                      stream;
  logic                         read_bank;
  int unsigned                  rows;
  logic                         writes;
  int unsigned                  tails;
  logic                         head_seen;
  logic        [      MbYW-1:0] last_head_row;
  logic                         accept_owed;
  logic        [NumStreams-1:0] bank_q;
  logic        [NumStreams-1:0] valid_q;
  logic                         run_q;

  logic                         write_stream;
  logic                         write_bank;
  logic                         read_stream;
  logic                         read_bank_addr;

  assign write_stream   = write_addr[TableAddrW-1];
  assign write_bank     = write_addr[TableAddrW-2];
  assign read_stream    = ram_read_addr[TableAddrW-1];
  assign read_bank_addr = ram_read_addr[TableAddrW-2];

  // a reset moves the bank and clears the flags, so the cycle after it has no previous value
  always_ff @(posedge clk) begin
    bank_q  <= table_bank;
    valid_q <= table_valid;
    run_q   <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
      tails <= 0;
      head_seen <= 1'b0;
      accept_owed <= 1'b0;
    end else begin
      if (setup) begin
        started <= 1'b1;
        stream <= setup_stream;
        read_bank <= table_bank[setup_stream];
        rows <= int'(setup_rows);
        writes <= setup_writes;
        tails <= 0;
        head_seen <= 1'b0;
      end else begin
        if (tail_valid && writes) begin
          tails <= tails + 1;
        end
        if (head_valid && writes) begin
          head_seen <= 1'b1;
          last_head_row <= head_row;
        end
      end
      if (finish && finish_accept) begin
        accept_owed <= 1'b1;
      end else if (table_bank != bank_q) begin
        accept_owed <= 1'b0;
      end
    end
  end

  // the host side keeps to the handshake
  a_setup_idle :
  assert property (setup |-> !busy)
  else $error("setup while the table is busy");

  a_read_ready :
  assert property (read_valid |-> ready && !setup && started)
  else $error("decision read before the table is ready");

  a_read_row :
  assert property (read_valid |-> int'(read_row) < rows)
  else $error("decision read of row %0d of %0d", read_row, rows);

  a_read_one :
  assert property (read_valid |=> !read_valid [* (ReadLatency - 1)])
  else $error("decision read while another is in flight");

  a_finish_started :
  assert property (finish |-> started && !setup)
  else $error("picture end without a setup");

  a_rows_after_setup :
  assert property (setup |-> !(head_valid || tail_valid) ##1 !(head_valid || tail_valid))
  else $error("row write within a cycle of the setup");

  a_finish_kind :
  assert property (finish |-> !(finish_accept && finish_spoil))
  else $error("finish both accepts and spoils");

  a_accept_complete :
  assert property (finish && finish_accept |-> writes && tails + int'(tail_valid) == rows)
  else $error("accept of a picture with %0d of %0d rows written", tails, rows);

  a_tail_after_head :
  assert property (tail_valid && writes |-> (head_valid && head_row == tail_row) ||
                                           (head_seen && last_head_row == tail_row))
  else $error("tail of row %0d without its head", tail_row);

  a_queue_room :
  assert property (int'(queue_count) + int'(head_taken) + int'(tail_taken) - int'(pop) <=
                   int'(QueueDepth))
  else $error("row writes overflow the queue of %0d", QueueDepth);

  // bank in use: never written, and the only bank that decisions read
  a_write_spare :
  assert property (write_valid |-> write_bank != table_bank[write_stream])
  else $error("write to the bank in use of stream %0d", write_stream);

  a_write_picture :
  assert property (write_valid |-> write_stream == stream && write_bank == !read_bank)
  else $error("write outside the spare bank of the picture");

  a_read_in_use :
  assert property (ram_read && !ram_read_walk |-> read_stream == stream && read_bank_addr == read_bank)
  else $error("decision read outside the bank in use at the setup");

  a_walk_spare :
  assert property (ram_read && ram_read_walk |-> read_stream == stream &&
                                                read_bank_addr == !table_bank[stream])
  else $error("floor walk outside the bank being accepted");

  // a bank is swapped, and a table made valid, only by an accept
  a_swap_accept :
  assert property (run_q && table_bank != bank_q |-> accept_owed &&
                                          table_bank == (bank_q ^ NumStreams'(1 << stream)))
  else $error("bank swap without an accept");

  a_valid_accept :
  assert property (run_q && |(table_valid & ~valid_q) |-> accept_owed)
  else $error("table made valid without an accept");

  // fixed latencies and progress
  a_read_latency :
  assert property (read_valid |-> ##ReadLatency read_done)
  else $error("decision read not answered in %0d cycles", ReadLatency);

  a_read_answer :
  assert property (read_done |-> $past(read_valid, ReadLatency))
  else $error("decision answer without a read");

  a_ready_low :
  assert property (setup |=> !ready)
  else $error("table ready in the cycle after a setup");

  a_ready_latency :
  assert property (setup ##1 !setup [* (ReadyLatency - 1)] |=> ready)
  else $error("table not ready %0d cycles after setup", ReadyLatency);

  a_ready_rise :
  assert property ($rose(ready) |-> $past(setup, ReadyLatency))
  else $error("table ready other than %0d cycles after a setup", ReadyLatency);

  a_finish_progress :
  assert property (finish |-> ##[0:AcceptBound] !busy)
  else $error("table busy %0d cycles after the picture end", AcceptBound);

  c_accept :
  cover property (finish && finish_accept);

  c_spoil :
  cover property (finish && finish_spoil);

  c_flat :
  cover property (ready && flat);

  c_table :
  cover property (ready && !flat);

  c_head_with_tail :
  cover property (head_valid && tail_valid && writes);

  c_read_in_walk :
  cover property (read_valid && busy && !setup);

endmodule
