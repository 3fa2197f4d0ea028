module gv_regs_queue_formal
  import gv_pkg::*;
  import gv_regs_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 push,
    input gv_job_t              push_job,
    input logic                 pop,
    input logic                 abort_request,
    input logic    [JobIdW-1:0] abort_job_id,
    input logic                 cpl_fire,
    input logic    [JobIdW-1:0] cpl_job_id,
    input logic                 pick
);

  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned FlightW = 4;

  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_QUEUED,
    WATCH_DONE
  } watch_e;

  logic head_valid;
  gv_job_t head_job;
  logic [CountW-1:0] count;
  logic full;
  abort_result_e abort_result;
  logic [FlightW-1:0] in_flight;
  logic [JobIdW-1:0] oldest_job_id;

  gv_regs_queue u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (push),
      .push_job     (push_job),
      .pop          (pop),
      .head_valid   (head_valid),
      .head_job     (head_job),
      .count        (count),
      .full         (full),
      .abort_request(abort_request),
      .abort_job_id (abort_job_id),
      .abort_result (abort_result),
      .cpl_fire     (cpl_fire),
      .cpl_job_id   (cpl_job_id),
      .in_flight    (in_flight),
      .oldest_job_id(oldest_job_id)
  );

  // submissions accepted and not yet handed over, and the next job id
  logic [CountW-1:0] pending;
  logic [JobIdW-1:0] next_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      next_id <= '0;
    end else begin
      pending <= pending + CountW'(push) - CountW'(pop);
      if (push) begin
        next_id <= next_id + 1'b1;
      end
    end
  end

  // one submission, chosen freely, followed through the queue
  watch_e watch_state;
  gv_job_t watch_job;
  logic [CountW-1:0] watch_ahead;
  logic watch_abort;
  logic watch_leaves;
  logic watch_aborted;

  assign watch_leaves = (watch_state == WATCH_QUEUED) && pop && (watch_ahead == '0);
  assign watch_aborted = (watch_state == WATCH_QUEUED) && abort_request &&
      (abort_job_id == watch_job.job_id) && !watch_leaves;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_state <= WATCH_IDLE;
      watch_ahead <= '0;
      watch_abort <= 1'b0;
    end else begin
      case (watch_state)
        WATCH_IDLE: begin
          if (push && pick) begin
            watch_state <= WATCH_QUEUED;
            watch_job   <= push_job;
            watch_ahead <= count - CountW'(pop);
            watch_abort <= 1'b0;
          end
        end
        WATCH_QUEUED: begin
          if (watch_leaves) begin
            watch_state <= WATCH_DONE;
          end else if (pop) begin
            watch_ahead <= watch_ahead - 1'b1;
          end
          if (watch_aborted) begin
            watch_abort <= 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // environment, as the register file drives the queue
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    assume (!first_cycle || !rst_n);
    assume (!push || !full);
    assume (!pop || head_valid);
    assume (!push || push_job.job_id == next_id);
    assume (!push || !push_job.abort);
    assume (!cpl_fire || in_flight != '0);
  end

  // properties, each also in the bound checker
  gv_job_t expected_job;
  logic count_bound;
  logic offer_backed;
  logic handover_match;
  logic abort_marked;

  always_comb begin
    expected_job = watch_job;
    expected_job.abort = watch_abort;
    count_bound = count <= CountW'(QueueDepth);
    offer_backed = head_valid == (pending != '0);
    handover_match = !watch_leaves || head_job == expected_job;
    abort_marked = !watch_aborted || abort_result == ABORT_QUEUED;
  end

  // proof helpers: pointers, the watched slot and consecutive ids
  logic [PtrW-1:0] watch_slot;
  logic pointers_agree;
  logic watch_held;
  logic ids_consecutive;

  always_comb begin
    watch_slot = u_dut.head_ptr + PtrW'(watch_ahead);
    pointers_agree = count == pending && u_dut.tail_ptr == u_dut.head_ptr + PtrW'(count);
    watch_held = watch_state != WATCH_QUEUED || (watch_ahead < count &&
        u_dut.entries[watch_slot] == watch_job && u_dut.entry_abort[watch_slot] == watch_abort &&
        !watch_job.abort);
    ids_consecutive = 1'b1;
    for (int i = 0; i < QueueDepth; i++) begin
      if (CountW'(i) < count) begin
        ids_consecutive = ids_consecutive &&
            u_dut.entries[u_dut.head_ptr+PtrW'(i)].job_id ==
            next_id - JobIdW'(count) + JobIdW'(i);
      end
    end
  end

  wire safe = count_bound && offer_backed && handover_match && abort_marked && pointers_agree &&
      watch_held && ids_consecutive;

  always_comb begin
    if (!first_cycle && rst_n) begin
      queue_properties : assert (safe);
    end
  end

  // reachability
  always_comb begin
    if (!first_cycle && rst_n) begin
      queue_full : cover (full);
      push_and_pop : cover (count == CountW'(3) && pop && push);
      aborted_handover : cover (watch_leaves && watch_abort);
      late_handover :
      cover (watch_leaves && watch_job.job_id == JobIdW'(3) && next_id == JobIdW'(7));
    end
  end

endmodule
