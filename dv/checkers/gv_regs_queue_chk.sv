module gv_regs_queue_chk
  import gv_pkg::*;
  import gv_regs_pkg::*;
#(
    localparam int unsigned PtrW   = $clog2(QueueDepth),
    localparam int unsigned CountW = $clog2(QueueDepth + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input gv_job_t                    push_job,
    input logic                       pop,
    input logic                       head_valid,
    input gv_job_t                    head_job,
    input logic          [CountW-1:0] count,
    input logic                       full,
    input logic                       abort_request,
    input logic          [JobIdW-1:0] abort_job_id,
    input abort_result_e              abort_result
);

  // reference queue of accepted submissions
  gv_job_t model_job[QueueDepth];
  logic [QueueDepth-1:0] model_abort;
  logic [PtrW-1:0] model_head;
  logic [PtrW-1:0] model_tail;
  logic [CountW-1:0] model_count;
  logic [JobIdW-1:0] next_id;
  logic [QueueDepth-1:0] model_hit;
  logic queued_hit;
  gv_job_t expected_head;

  always_comb begin
    for (int slot = 0; slot < QueueDepth; slot++) begin
      logic [PtrW-1:0] distance;
      distance = PtrW'(slot) - model_head;
      model_hit[slot] = (CountW'(distance) < model_count) &&
          (model_job[slot].job_id == abort_job_id) && !(pop && slot == int'(model_head));
    end
    queued_hit = abort_request && (model_hit != '0);
    expected_head = model_job[model_head];
    expected_head.abort = model_abort[model_head];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_head <= '0;
      model_tail <= '0;
      model_count <= '0;
      model_abort <= '0;
      next_id <= '0;
    end else begin
      if (queued_hit) begin
        model_abort <= model_abort | model_hit;
      end
      if (push) begin
        model_job[model_tail] <= push_job;
        model_abort[model_tail] <= 1'b0;
        model_tail <= model_tail + 1'b1;
        next_id <= next_id + 1'b1;
      end
      if (pop) begin
        model_head <= model_head + 1'b1;
      end
      model_count <= model_count + CountW'(push) - CountW'(pop);
    end
  end

  // submissions as the register file makes them
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_push_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> push_job.job_id == next_id && !push_job.abort);

  a_pop_offered :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // proved properties
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(QueueDepth));

  a_offer_backed :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (model_count != '0));

  a_handover_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_job == expected_head);

  a_abort_marked :
  assert property (@(posedge clk) disable iff (!rst_n) queued_hit |-> abort_result == ABORT_QUEUED);

endmodule
