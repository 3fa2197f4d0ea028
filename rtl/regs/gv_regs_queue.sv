module gv_regs_queue
  import gv_pkg::*;
  import gv_regs_pkg::*;
#(
    localparam int unsigned PtrW    = $clog2(QueueDepth),
    localparam int unsigned CountW  = $clog2(QueueDepth + 1),
    localparam int unsigned FlightW = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        push,
    input  gv_job_t                     push_job,
    input  logic                        pop,
    output logic                        head_valid,
    output gv_job_t                     head_job,
    output logic          [ CountW-1:0] count,
    output logic                        full,
    input  logic                        abort_request,
    input  logic          [ JobIdW-1:0] abort_job_id,
    output abort_result_e               abort_result,
    input  logic                        cpl_fire,
    input  logic          [ JobIdW-1:0] cpl_job_id,
    output logic          [FlightW-1:0] in_flight,
    output logic          [ JobIdW-1:0] oldest_job_id
);

  gv_job_t entries[QueueDepth];
  logic [QueueDepth-1:0] entry_abort;
  logic [QueueDepth-1:0] abort_next;
  logic [QueueDepth-1:0] entry_valid;
  logic [QueueDepth-1:0] entry_hit;
  logic [PtrW-1:0] head_ptr;
  logic [PtrW-1:0] tail_ptr;
  logic [JobIdW-1:0] flight_offset;
  logic queued_hit;
  logic head_hit_leaving;
  logic flight_hit;
  logic completing_hit;

  assign full = (count == CountW'(QueueDepth));
  assign head_valid = (count != '0);

  always_comb begin
    head_job = entries[head_ptr];
    head_job.abort = entry_abort[head_ptr];
  end

  // occupancy and id match per slot
  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      logic [PtrW-1:0] distance;
      distance = PtrW'(slot) - head_ptr;
      entry_valid[slot] = (CountW'(distance) < count);
      entry_hit[slot] = entry_valid[slot] && (entries[slot].job_id == abort_job_id);
    end
  end

  // abort classification
  // An entry that leaves for the sequencer in the cycle of the abort is
  // treated as running, so the abort goes out on the control interface.
  assign head_hit_leaving = pop && entry_hit[head_ptr];
  assign queued_hit = (|entry_hit) && !head_hit_leaving;
  assign flight_offset = abort_job_id - oldest_job_id;
  assign completing_hit = cpl_fire && (cpl_job_id == abort_job_id);
  assign flight_hit = (flight_offset < JobIdW'(in_flight)) && !completing_hit;

  always_comb begin
    if (queued_hit) begin
      abort_result = ABORT_QUEUED;
    end else if (head_hit_leaving || flight_hit) begin
      abort_result = ABORT_RUNNING;
    end else begin
      abort_result = ABORT_NONE;
    end
  end

  always_comb begin
    abort_next = entry_abort;
    if (abort_request && queued_hit) begin
      abort_next = abort_next | entry_hit;
    end
    if (push) begin
      abort_next[tail_ptr] = 1'b0;
    end
  end

  // pointers and flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr <= '0;
      tail_ptr <= '0;
      count <= '0;
      entry_abort <= '0;
    end else begin
      entry_abort <= abort_next;
      if (push) begin
        tail_ptr <= tail_ptr + 1'b1;
      end
      if (pop) begin
        head_ptr <= head_ptr + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - 1'b1;
        default: count <= count;
      endcase
    end
  end

  // entry payload needs no reset, a slot is read only after its push
  always_ff @(posedge clk) begin
    if (push) begin
      entries[tail_ptr] <= push_job;
    end
  end

  // jobs held by the sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
      oldest_job_id <= '0;
    end else begin
      case ({
        pop, cpl_fire
      })
        2'b10:   in_flight <= in_flight + 1'b1;
        2'b01:   in_flight <= in_flight - 1'b1;
        default: in_flight <= in_flight;
      endcase
      if (cpl_fire) begin
        oldest_job_id <= oldest_job_id + 1'b1;
      end
    end
  end

endmodule
