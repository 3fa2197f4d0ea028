module gv_pre_thr
  import gv_pkg::*;
  import gv_pre_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       pic_fire,
    input  logic                       start,
    input  logic [           SadW-1:0] floor_value,
    input  logic [          GainW-1:0] still_gain,
    input  logic [          GainW-1:0] motion_gain,
    input  logic [          GainW-1:0] cold_gain,
    input  logic [          GainW-1:0] level_gain,
    input  logic [           SadW-1:0] still_offset,
    input  logic [           SadW-1:0] motion_offset,
    input  logic [           SadW-1:0] cold_offset,
    input  logic [           SadW-1:0] level_offset,
    output logic                       ready,
    output logic                       table_ready,
    output logic [     ThresholdW-1:0] still_threshold,
    output logic [     ThresholdW-1:0] motion_threshold,
    output logic [     ThresholdW-1:0] cold_threshold,
    input  logic [     MmapLevelW-1:0] level,
    output logic [LevelThresholdW-1:0] level_threshold
);

  localparam int unsigned ThresholdDelay = 4;
  localparam int unsigned GainHalfW = GainW / 2;
  localparam int unsigned FloorHalfW = SadW / 2;
  localparam int unsigned QuarterW = FloorHalfW + GainHalfW;
  localparam int unsigned HalfProductW = FloorHalfW + GainW;
  localparam int unsigned Products = 3;

  logic [          GainW-1:0]                      gain       [Products];
  logic [           SadW-1:0]                      offset     [Products];
  logic [       QuarterW-1:0]                      quarter_q  [Products] [2] [2];
  logic [   HalfProductW-1:0]                      half_q     [Products] [2];
  logic [       ProductW-1:0]                      product_q  [Products];
  logic [     ThresholdW-1:0]                      threshold_q[Products];
  logic [   ThresholdDelay:0]                      pipe_q;

  logic [LevelThresholdW-1:0]                      step_q;
  logic [LevelThresholdW-1:0]                      next_q;
  logic [    LevelCountW-1:0]                      count_q;
  logic [ LevelTableSize-1:0][LevelThresholdW-1:0] table_q;

  assign gain[0]   = still_gain;
  assign gain[1]   = motion_gain;
  assign gain[2]   = cold_gain;
  assign offset[0] = still_offset;
  assign offset[1] = motion_offset;
  assign offset[2] = cold_offset;

  // Each product is formed from four 8 by 4 bit partial products of the floor
  // and gain halves, summed per floor half and then whole, because the picture
  // setup registers that feed them have a high fan-out.
  always_ff @(posedge clk) begin
    for (int p = 0; p < Products; p++) begin
      for (int f = 0; f < 2; f++) begin
        for (int g = 0; g < 2; g++) begin
          quarter_q[p][f][g] <= QuarterW'(floor_value[f*FloorHalfW+:FloorHalfW]) *
              QuarterW'(gain[p][g*GainHalfW+:GainHalfW]);
        end
        half_q[p][f] <= HalfProductW'(quarter_q[p][f][0]) +
            (HalfProductW'(quarter_q[p][f][1]) << GainHalfW);
      end
      product_q[p]   <= ProductW'(half_q[p][0]) + (ProductW'(half_q[p][1]) << FloorHalfW);
      threshold_q[p] <= ThresholdW'(product_q[p] >> GainFracW) + ThresholdW'(offset[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      pipe_q <= '0;
    end else begin
      pipe_q <= {pipe_q[ThresholdDelay-1:0], 1'b1};
    end
  end

  assign ready = pipe_q[ThresholdDelay];
  assign still_threshold = threshold_q[0];
  assign motion_threshold = threshold_q[1];
  assign cold_threshold = threshold_q[2];

  // Level table. Entry L holds ((256 * L + 128) * gain) >> 4 plus the offset,
  // which is exactly 16 * gain * L + 8 * gain + offset, so it is built by one
  // adder that steps by 16 * gain while the entries shift in from the top.
  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      count_q <= '0;
    end else if (start) begin
      count_q <= '0;
    end else if (count_q != LevelCountW'(LevelTableSize)) begin
      count_q <= count_q + LevelCountW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      next_q <= (LevelThresholdW'(level_gain) << 3) + LevelThresholdW'(level_offset);
      step_q <= LevelThresholdW'(level_gain) << 4;
    end else begin
      next_q <= next_q + step_q;
    end
    if (count_q != LevelCountW'(LevelTableSize)) begin
      table_q <= {next_q, table_q[LevelTableSize-1:1]};
    end
  end

  assign table_ready = (count_q == LevelCountW'(LevelTableSize));
  assign level_threshold = table_q[level];

endmodule
