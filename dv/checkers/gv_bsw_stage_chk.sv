module gv_bsw_stage_chk #(
    parameter int unsigned Depth = 1024,
    localparam int unsigned AddrW = $clog2(Depth),
    localparam int unsigned PtrW = AddrW + 1,
    localparam int unsigned LaneW = 3,
    localparam int unsigned WordAddrW = AddrW - LaneW
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 commit,
    input logic                 rollback,
    input logic                 write,
    input logic                 full,
    input logic [     PtrW-1:0] tail,
    input logic [     PtrW-1:0] mark,
    input logic [     PtrW-1:0] head,
    input logic                 read_pending,
    input logic                 skid_in_ready,
    input logic                 word_loaded,
    input logic                 head_in_mark_word,
    input logic                 ram_read,
    input logic                 word_write,
    input logic [WordAddrW-1:0] word_write_addr
);

  logic [PtrW-1:0] staged;
  logic [PtrW-1:0] committed;
  assign staged = tail - head;
  assign committed = mark - head;

  a_commit_rollback_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && rollback));

  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (committed <= staged) && (staged <= PtrW'(Depth)));

  a_full_exact :
  assert property (@(posedge clk) disable iff (!rst_n) full == (staged == PtrW'(Depth)));

  a_write_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> (staged < PtrW'(Depth)));

  // reads are issued on credit, so the skid buffer takes every read byte
  a_skid_credit :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> skid_in_ready);

  // a word held at the array output is fully committed
  a_loaded_below_mark :
  assert property (@(posedge clk) disable iff (!rst_n) word_loaded |-> !head_in_mark_word);

  a_read_below_mark :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> (head != mark) &&
      !head_in_mark_word);

  // a read of the word written on the same edge would return its old value
  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_read && word_write) |-> (head[AddrW-1:LaneW] != word_write_addr));

endmodule
