module gv_s3_lvlbuf
  import gv_pkg::*;
  import gv_s3_pkg::*;
(
    input  logic                  clk,
    input  logic                  we,
    input  logic [     LvlBlkW:0] waddr,
    input  logic [  LvlWordW-1:0] wdata,
    input  logic                  rbank,
    input  logic [LevelAddrW-1:0] raddr,
    output logic [    LevelW-1:0] rdata
);

  logic [LvlWordW-1:0] word;
  logic [         3:0] lane;

  // one word per block and one bank per MB, so that the reader and the
  // writer never share a bank
  gv_ram_1r1w #(
      .Width(LvlWordW),
      .Depth(LvlDepth)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (1'b1),
      .raddr({rbank, raddr[LevelAddrW-1:4]}),
      .rdata(word)
  );

  always_ff @(posedge clk) begin
    lane <= raddr[3:0];
  end

  assign rdata = LevelW'($signed(word[StoredLevelW*lane+:StoredLevelW]));

endmodule
