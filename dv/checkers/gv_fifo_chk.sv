module gv_fifo_chk #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              in_valid,
    input logic              in_ready,
    input logic [ Width-1:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [ Width-1:0] out_data,
    input logic [CountW-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // shadow queue, kept apart from the design's pointers
  logic [Width-1:0] model[Depth];
  int unsigned model_head;
  int unsigned model_tail;
  int unsigned model_count;

  function automatic int unsigned advance(input int unsigned index);
    return (index == Depth - 1) ? 0 : index + 1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      model_head  <= 0;
      model_tail  <= 0;
      model_count <= 0;
    end else begin
      if (push) begin
        model[model_tail] <= in_data;
        model_tail <= advance(model_tail);
      end
      if (pop) begin
        model_head <= advance(model_head);
      end
      model_count <= model_count + (push ? 1 : 0) - (pop ? 1 : 0);
    end
  end

  // occupancy
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> count <= CountW'(Depth))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> int'(count) == int'(model_count))
  else gv_chk_pkg::fail($sformatf("%m"));

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (count == CountW'(Depth)) |-> !in_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (count < CountW'(Depth)) |-> in_ready)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_empty_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (count == '0) |-> !out_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  a_valid_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (count != '0) |-> out_valid)
  else gv_chk_pkg::fail($sformatf("%m"));

  // data leaves in the order it arrived
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && out_valid |-> out_data === model[model_head])
  else gv_chk_pkg::fail($sformatf("%m"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> !$isunknown(
      {in_ready, out_valid, count}
  ))
  else gv_chk_pkg::fail($sformatf("%m"));

endmodule
