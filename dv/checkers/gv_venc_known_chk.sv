module gv_venc_known_chk (
    input logic clk,
    input logic rst_n,
    input logic pready,
    input logic pslverr,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic irq
);

  logic [7:0] controls;
  logic [1:0] reset_cycles;

  always_comb begin
    controls = {
      pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, irq
    };
  end

  // Count two clock edges of reset from power-up, which starts unknown, and
  // expect known outputs from then on, in reset and after it.
  always_ff @(posedge clk) begin
    if (rst_n === 1'b0 && reset_cycles !== 2'd2) begin
      reset_cycles <= (reset_cycles === 2'd1) ? 2'd2 : 2'd1;
    end
  end

  a_controls_known :
  assert property (@(posedge clk) reset_cycles === 2'd2 |-> !$isunknown(controls))
  else gv_chk_pkg::fail($sformatf("%m: control outputs %b", controls));

endmodule
