module gv_apb_bfm #(
    parameter int unsigned MaxWait = 64
) (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int unsigned timeouts = 0;
  int unsigned last_wait = 0;
  realtime last_end = -1.0;
  semaphore bus_lock = new(1);

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // Outputs change and inputs are sampled on the falling edge only, so the
  // model has no race with the subordinate in either simulator. A call made
  // on the falling edge where the previous transfer returned starts at once,
  // so transfers can run back to back.
  task automatic transfer(input logic is_write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int unsigned waits;
    bus_lock.get(1);
    if ($realtime != last_end) begin
      @(negedge clk);
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = is_write;
    paddr   = addr;
    pwdata  = is_write ? data : 32'h0;
    pstrb   = is_write ? strb : 4'h0;
    pprot   = 3'b000;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (pready !== 1'b1 && waits <= MaxWait) begin
      @(negedge clk);
      waits++;
    end
    if (waits > MaxWait) begin
      $error("apb: PREADY low for over %0d cycles at address 0x%03h", MaxWait, addr);
      timeouts++;
    end
    rdata = prdata;
    slverr = (pslverr === 1'b1);
    last_wait = waits;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    last_end = $realtime;
    bus_lock.put(1);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, output logic slverr);
    logic [31:0] unused_rdata;
    transfer(1'b1, addr, data, strb, unused_rdata, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

endmodule
