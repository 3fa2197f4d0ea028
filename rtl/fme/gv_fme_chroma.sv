module gv_fme_chroma
  import gv_pkg::*;
  import gv_refwin_pkg::*;
  import gv_fme_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          start,
    input  logic signed         [MvW-1:0] mv_x,
    input  logic signed         [MvW-1:0] mv_y,
           gv_win_crd_if.client           cwin,
    output logic                          wr_valid,
    output logic                [    2:0] wr_row,
    output pel_row_t                      wr_pels,
    output logic                          done
);

  localparam int unsigned WeightW = 7;
  localparam int unsigned WeightCopies = 8;
  localparam int unsigned ProductW = 8 + WeightW;
  localparam int unsigned SumW = ProductW + 2;
  localparam int unsigned WeightLowW = 4;
  localparam int unsigned LowProductW = 8 + WeightLowW;
  localparam int unsigned HighProductW = ProductW - WeightLowW;
  localparam int unsigned ReqW = 3;
  localparam int unsigned Requests = 2 * ChromaGroups;

  typedef enum logic [1:0] {
    C_IDLE,
    C_READ,
    C_WAIT,
    C_CALC
  } chroma_state_e;

  chroma_state_e state;
  logic signed [ChromaOffXW-1:0] base_x;
  logic signed [ChromaOffYW-1:0] base_y;
  logic [2:0] frac_x;
  logic [2:0] frac_y;
  logic [ReqW-1:0] req_count;
  logic [ReqW-1:0] rsp_count;
  logic [2:0] calc_row;
  logic req_fire;
  logic [1:0] req_group;

  assign req_group = 2'(req_count >> 1);
  assign cwin.req_valid = rst_n && (state == C_READ);
  assign cwin.req_x = base_x + ChromaOffXW'(req_count[0]);
  assign cwin.req_y = base_y
      + ((req_group == 2'd2) ? ChromaOffYW'(ChromaLastRow) : ChromaOffYW'({req_group, 2'b00}));
  assign req_fire = cwin.req_valid && cwin.req_ready;

  // responses
  logic [WinReadLatency-1:0] rsp_valid_q;
  logic rsp_take;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= {rsp_valid_q[WinReadLatency-2:0], req_fire};
    end
  end

  assign rsp_take = rsp_valid_q[WinReadLatency-1];

  // 9 rows of 9 pairs, byte 2p is Cb and 2p+1 is Cr
  logic [ChromaSpan-1:0][ChromaSpan-1:0][1:0][7:0] area;
  logic [1:0] rsp_group;

  assign rsp_group = 2'(rsp_count >> 1);

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      for (int r = 0; r < 4; r++) begin
        logic [3:0] row;
        row = (rsp_group == 2'd2) ? 4'(ChromaLastRow + r) : 4'({rsp_group, 2'b00} + r);
        if (row < 4'(ChromaSpan) && !((rsp_group == 2'd2) && (r != 3))) begin
          if (!rsp_count[0]) begin
            for (int p = 0; p < 8; p++) begin
              area[row][p][0] <= cwin.rsp_bytes[r][2*p];
              area[row][p][1] <= cwin.rsp_bytes[r][2*p+1];
            end
          end else begin
            area[row][8][0] <= cwin.rsp_bytes[r][14];
            area[row][8][1] <= cwin.rsp_bytes[r][15];
          end
        end
      end
    end
  end

  // control
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state     <= C_IDLE;
      req_count <= '0;
      rsp_count <= '0;
      calc_row  <= '0;
    end else begin
      unique case (state)
        C_IDLE: begin
          if (start) begin
            state     <= C_READ;
            req_count <= '0;
            rsp_count <= '0;
          end
        end
        C_READ: begin
          if (req_fire) begin
            req_count <= req_count + 1'b1;
            if (req_count == ReqW'(Requests - 1)) begin
              state <= C_WAIT;
            end
          end
        end
        C_WAIT: begin
          if (rsp_count == ReqW'(Requests)) begin
            state    <= C_CALC;
            calc_row <= '0;
          end
        end
        default: begin
          calc_row <= calc_row + 1'b1;
          if (calc_row == 3'd7) begin
            state <= C_IDLE;
          end
        end
      endcase
      if (rsp_take) begin
        rsp_count <= rsp_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start && (state == C_IDLE)) begin
      base_x <= ChromaOffXW'(mv_x >>> 3);
      base_y <= ChromaOffYW'(mv_y >>> 3);
      frac_x <= mv_x[2:0];
      frac_y <= mv_y[2:0];
    end
  end

  // weights, clause 8.4.2.2.2
  logic [3:0] inv_x;
  logic [3:0] inv_y;
  logic [3:0][WeightW-1:0] weights;
  logic [WeightCopies-1:0][3:0][WeightW-1:0] weight_copies;

  assign inv_x = 4'd8 - 4'(frac_x);
  assign inv_y = 4'd8 - 4'(frac_y);
  assign weights[0] = WeightW'(inv_x) * WeightW'(inv_y);
  assign weights[1] = WeightW'(frac_x) * WeightW'(inv_y);
  assign weights[2] = WeightW'(inv_x) * WeightW'(frac_y);
  assign weights[3] = WeightW'(frac_x) * WeightW'(frac_y);

  // The weights are held in eight copies, one for each pair of output lanes,
  // to split their fan-out. Each copy follows the one before a cycle later,
  // so synthesis does not merge them. The copies agree before the first
  // product, because the six reads and their latency come first.
  always_ff @(posedge clk) begin
    weight_copies <= {weight_copies[WeightCopies-2:0], weights};
  end

  // rows of the next output row, selected a cycle ahead
  logic [2:0] next_row;
  logic [ChromaSpan-1:0][1:0][7:0] top_row;
  logic [ChromaSpan-1:0][1:0][7:0] bottom_row;

  assign next_row = (state == C_CALC) ? calc_row + 3'd1 : 3'd0;

  always_ff @(posedge clk) begin
    top_row    <= area[next_row];
    bottom_row <= area[4'(next_row)+4'd1];
  end

  // Products, one output row per cycle. Each is kept as two partial products
  // of the weight's low and high bits, which the rounding stage adds.
  logic p_valid;
  logic [2:0] p_row;
  logic [15:0][3:0][LowProductW-1:0] products_low;
  logic [15:0][3:0][HighProductW-1:0] products_high;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      p_valid <= 1'b0;
    end else begin
      p_valid <= (state == C_CALC);
    end
  end

  always_ff @(posedge clk) begin
    p_row <= calc_row;
    for (int plane = 0; plane < 2; plane++) begin
      for (int i = 0; i < 8; i++) begin
        logic [3:0][WeightW-1:0] lane_weights;
        logic [3:0][7:0] taps;
        lane_weights = weight_copies[(8*plane+i)/2];
        taps = {
          bottom_row[i+1][plane], bottom_row[i][plane], top_row[i+1][plane], top_row[i][plane]
        };
        for (int tap = 0; tap < 4; tap++) begin
          products_low[8*plane+i][tap] <= LowProductW'(taps[tap]) *
              LowProductW'(lane_weights[tap][WeightLowW-1:0]);
          products_high[8*plane+i][tap] <= HighProductW'(taps[tap]) *
              HighProductW'(lane_weights[tap][WeightW-1:WeightLowW]);
        end
      end
    end
  end

  // rounding
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= p_valid;
    end
  end

  always_ff @(posedge clk) begin
    wr_row <= p_row;
    for (int k = 0; k < 16; k++) begin
      logic [SumW-1:0] sum;
      sum = SumW'(32);
      for (int tap = 0; tap < 4; tap++) begin
        sum = sum + SumW'(products_low[k][tap]) + (SumW'(products_high[k][tap]) << WeightLowW);
      end
      wr_pels[k] <= 8'(sum >> 6);
    end
  end

  assign done = wr_valid && (wr_row == 3'd7);

endmodule
