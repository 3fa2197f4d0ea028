module gv_rc_table
  import gv_pkg::*;
  import gv_rc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    setup,
    input  stream_e                 setup_stream,
    input  logic    [     MbXW-1:0] setup_cols,
    input  logic    [  MbRowsW-1:0] setup_rows,
    input  logic    [     MbXW-1:0] setup_column,
    input  logic    [  TargetW-1:0] setup_target,
    input  logic    [  BudgetW-1:0] setup_budget,
    input  logic    [     Qp6W-1:0] setup_q6,
    input  logic                    setup_writes,
    input  logic                    setup_flat,
    input  logic                    setup_clear,
    output logic                    ready,
    output logic                    flat,
    output logic    [     Qp6W-1:0] table_q6,
    output logic    [TableSumW-1:0] total,
    input  logic                    read_valid,
    input  logic    [     MbYW-1:0] read_row,
    output logic                    read_done,
    output logic    [RowEntryW-1:0] read_head,
    output logic    [RowEntryW-1:0] read_total,
    input  logic                    head_valid,
    input  logic    [     MbYW-1:0] head_row,
    input  logic    [    BitsW-1:0] head_bits,
    input  logic    [      QpW-1:0] head_qp,
    input  logic                    tail_valid,
    input  logic    [     MbYW-1:0] tail_row,
    input  logic    [    BitsW-1:0] tail_bits,
    input  logic    [      QpW-1:0] tail_qp,
    input  logic                    finish,
    input  logic                    finish_accept,
    input  logic                    finish_spoil,
    output logic                    busy
);

  localparam int unsigned WeightShiftW = 5;
  localparam int unsigned LenW = $clog2(TargetW + 1);
  localparam int unsigned EntryMax = (1 << RowEntryW) - 1;
  localparam int unsigned WordW = 2 * RowEntryW;
  localparam int unsigned TableAddrW = 2 + MbYW;

  // weight of a row offset x in sixths of a QP, x = 18g + m with octave g
  localparam int unsigned OctaveBias = WeightClamp / WeightSteps;
  localparam int unsigned OffsetW = Qp6W + 2;
  localparam int unsigned PositionW = $clog2(2 * WeightClamp + 1);
  localparam int unsigned OctaveW = $clog2(WeightOctaves);
  localparam int unsigned StepIndexW = $clog2(WeightSteps);

  // weight multiply: row bits, saturated, times the mantissa
  localparam int unsigned RowBitsW = 24;
  localparam int unsigned WeightedW = RowBitsW + MantissaW;
  localparam int unsigned MulLatency = 4;

  // restoring walk and shift-add products of the setup and the accept
  localparam int unsigned DividendW = TableSumW;
  localparam int unsigned DivisorW = MbAddrW + 2;
  localparam int unsigned FactorW = 8;
  localparam int unsigned MultiplicandW = RowEntryW + 1;
  localparam int unsigned ProductW = MultiplicandW + FactorW;
  localparam int unsigned CountW = $clog2(DividendW);

  typedef logic [RowEntryW-1:0] entry_t;

  function automatic entry_t saturate(input logic [ProductW-1:0] value);
    return (value > ProductW'(EntryMax)) ? entry_t'(EntryMax) : entry_t'(value);
  endfunction

  function automatic logic signed [OffsetW-1:0] weight_offset(input logic [QpW-1:0] qp,
                                                              input logic [Qp6W-1:0] q6);
    logic signed [OffsetW-1:0] offset;
    offset = $signed(OffsetW'(qp) * OffsetW'(6)) - $signed(OffsetW'(q6));
    if (offset < -$signed(OffsetW'(WeightClamp))) begin
      offset = -$signed(OffsetW'(WeightClamp));
    end else if (offset > $signed(OffsetW'(WeightClamp))) begin
      offset = $signed(OffsetW'(WeightClamp));
    end
    return offset;
  endfunction

  // table of each stream: bank in use, its geometry, QP and floors
  logic    [NumStreams-1:0] table_valid;
  logic    [NumStreams-1:0] table_bank;
  logic    [      MbXW-1:0] table_cols      [NumStreams];
  logic    [   MbRowsW-1:0] table_rows      [NumStreams];
  logic    [      Qp6W-1:0] table_q6_of     [NumStreams];
  logic    [UnitShiftW-1:0] table_unit      [NumStreams];
  entry_t                   table_row_floor [NumStreams];
  entry_t                   table_head_floor[NumStreams];
  logic    [ TableSumW-1:0] table_sum       [NumStreams];

  // picture, held from its setup
  stream_e                  stream;
  logic    [      MbXW-1:0] cols;
  logic    [   MbRowsW-1:0] rows;
  logic    [      MbXW-1:0] column;
  logic    [   TargetW-1:0] target;
  logic    [   BudgetW-1:0] budget;
  logic    [      Qp6W-1:0] q6;
  logic                     writes;
  logic                     flat_asked;
  logic                     read_bank;
  logic    [UnitShiftW-1:0] unit_shift;
  logic    [   MbAddrW-1:0] cells;
  entry_t                   head_floor;
  entry_t                   row_floor;

  always_ff @(posedge clk) begin
    if (setup) begin
      stream <= setup_stream;
      cols <= setup_cols;
      rows <= setup_rows;
      column <= setup_column;
      target <= setup_target;
      budget <= setup_budget;
      q6 <= setup_q6;
      writes <= setup_writes;
      flat_asked <= setup_flat;
      read_bank <= table_bank[setup_stream];
    end
  end

  // unit e = max(len(8T) - 16, 0) and the budget Bu = Bp >> e in units
  logic [LenW-1:0] target_len;

  always_comb begin
    target_len = '0;
    for (int bit_index = 0; bit_index < TargetW; bit_index++) begin
      if (target[bit_index]) begin
        target_len = LenW'(bit_index + 1);
      end
    end
  end

  logic [  BudgetW-1:0] budget_shifted;
  logic [DividendW-1:0] budget_units;

  assign budget_shifted = budget >> unit_shift;
  assign budget_units = (budget_shifted > BudgetW'((1 << DividendW) - 1)) ? '1 :
      DividendW'(budget_shifted);

  always_ff @(posedge clk) begin
    unit_shift <= (target_len > LenW'(13)) ? UnitShiftW'(target_len - LenW'(13)) : '0;
  end

  // row writes: the head of a row waits beside its tail, head first
  logic                       head_pending;
  logic        [    MbYW-1:0] head_pending_row;
  logic        [RowBitsW-1:0] head_pending_bits;
  logic signed [ OffsetW-1:0] head_pending_offset;
  logic                       tail_pending;
  logic        [    MbYW-1:0] tail_pending_row;
  logic        [RowBitsW-1:0] tail_pending_bits;
  logic signed [ OffsetW-1:0] tail_pending_offset;
  logic                       issue;
  logic                       issue_tail;

  assign issue = head_pending || tail_pending;
  assign issue_tail = !head_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      head_pending <= 1'b0;
      tail_pending <= 1'b0;
    end else begin
      if (head_valid && writes) begin
        head_pending <= 1'b1;
      end else if (head_pending) begin
        head_pending <= 1'b0;
      end
      if (tail_valid && writes) begin
        tail_pending <= 1'b1;
      end else if (tail_pending && !head_pending) begin
        tail_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      head_pending_row <= head_row;
      head_pending_bits <= (head_bits > BitsW'((1 << RowBitsW) - 1)) ? '1 : RowBitsW'(head_bits);
      head_pending_offset <= weight_offset(head_qp, q6);
    end
    if (tail_valid) begin
      tail_pending_row <= tail_row;
      tail_pending_bits <= (tail_bits > BitsW'((1 << RowBitsW) - 1)) ? '1 : RowBitsW'(tail_bits);
      tail_pending_offset <= weight_offset(tail_qp, q6);
    end
  end

  // mantissa and octave of the issued row
  logic signed [     OffsetW-1:0] issue_offset;
  logic        [    RowBitsW-1:0] issue_bits;
  logic        [   PositionW-1:0] position;
  logic        [     OctaveW-1:0] octave;
  logic        [  StepIndexW-1:0] step_index;
  logic        [   MantissaW-1:0] mantissa;
  logic        [WeightShiftW-1:0] issue_shift;

  always_comb begin
    issue_offset = issue_tail ? tail_pending_offset : head_pending_offset;
    issue_bits = issue_tail ? tail_pending_bits : head_pending_bits;
    position = PositionW'(issue_offset + $signed(OffsetW'(WeightClamp)));
    octave = '0;
    for (int index = 1; index < WeightOctaves; index++) begin
      if (position >= PositionW'(index * WeightSteps)) begin
        octave = OctaveW'(index);
      end
    end
    step_index = StepIndexW'(position - PositionW'(octave) * PositionW'(WeightSteps));
    mantissa   = Mantissa[0];
    for (int index = 1; index < WeightSteps; index++) begin
      if (step_index == StepIndexW'(index)) begin
        mantissa = Mantissa[index];
      end
    end
    issue_shift = WeightShiftW'(WeightFracW + OctaveBias) + WeightShiftW'(unit_shift) -
        WeightShiftW'(octave);
  end

  logic [WeightedW-1:0] weighted;

  gv_rc_mul #(
      .AW        (RowBitsW),
      .BW        (MantissaW),
      .InputStage(1'b1)
  ) u_weight_mul (
      .clk    (clk),
      .a      (issue_bits),
      .b      (mantissa),
      .product(weighted)
  );

  logic [  MulLatency-1:0] mul_valid;
  logic [  MulLatency-1:0] mul_tail;
  logic [        MbYW-1:0] mul_row   [MulLatency];
  logic [WeightShiftW-1:0] mul_shift [MulLatency];

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      mul_valid <= '0;
    end else begin
      mul_valid <= {mul_valid[MulLatency-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    mul_tail <= {mul_tail[MulLatency-2:0], issue_tail};
    mul_row[0] <= issue_tail ? tail_pending_row : head_pending_row;
    mul_shift[0] <= issue_shift;
    for (int stage = 1; stage < MulLatency; stage++) begin
      mul_row[stage]   <= mul_row[stage-1];
      mul_shift[stage] <= mul_shift[stage-1];
    end
  end

  // entry: the weighted bits shifted down by the unit and the octave, saturated
  logic                   scaled_valid;
  logic                   scaled_tail;
  logic   [     MbYW-1:0] scaled_row;
  logic   [WeightedW-1:0] scaled;
  entry_t                 entry;
  entry_t                 head_entry;
  logic   [TableSumW-1:0] raw_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      scaled_valid <= 1'b0;
    end else begin
      scaled_valid <= mul_valid[MulLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    scaled_tail <= mul_tail[MulLatency-1];
    scaled_row <= mul_row[MulLatency-1];
    scaled <= weighted >> mul_shift[MulLatency-1];
  end

  assign entry = (scaled > WeightedW'(EntryMax)) ? entry_t'(EntryMax) : entry_t'(scaled);

  // the spare bank takes head and tail of a row as one word
  logic                  write_valid;
  logic [TableAddrW-1:0] write_addr;
  logic [     WordW-1:0] write_data;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= scaled_valid && scaled_tail;
    end
  end

  always_ff @(posedge clk) begin
    if (scaled_valid && !scaled_tail) begin
      head_entry <= entry;
    end
    if (scaled_valid && scaled_tail) begin
      write_addr <= {stream, !read_bank, scaled_row};
      write_data <= {head_entry, entry};
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      raw_sum <= '0;
    end else if (scaled_valid && scaled_tail) begin
      raw_sum <= raw_sum + TableSumW'(entry);
    end
  end

  logic write_busy;

  assign write_busy = head_pending || tail_pending || (|mul_valid) || scaled_valid || write_valid;

  // picture end, taken once the writes have drained
  typedef enum logic [1:0] {
    END_DISCARD,
    END_SPOIL,
    END_ACCEPT
  } end_e;

  logic end_pending;
  end_e end_kind;

  // setup and accept steps
  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_CELLS,
    STEP_UNIT,
    STEP_FLAT_ROW,
    STEP_FLAT_HEAD,
    STEP_FLAT_SUM,
    STEP_FLOOR,
    STEP_FLOOR_ROW,
    STEP_FLOOR_HEAD,
    STEP_WALK,
    STEP_WALK_END
  } step_e;

  step_e                      step;
  logic   [       CountW-1:0] count;
  logic                       last;
  logic                       walking;
  logic                       multiplying;
  logic   [    DividendW-1:0] dividend;
  logic   [     DivisorW-1:0] divisor;
  logic   [     DivisorW-1:0] remainder;
  logic   [       DivisorW:0] remainder_shifted;
  logic   [     DivisorW+1:0] trial;
  logic   [    DividendW-1:0] quotient;
  logic   [MultiplicandW-1:0] quotient_clipped;
  logic   [MultiplicandW-1:0] per_mb;
  logic   [     ProductW-1:0] multiplicand;
  logic   [      FactorW-1:0] factor;
  logic   [     ProductW-1:0] product;
  logic   [     ProductW-1:0] product_next;
  entry_t                     flat_row;
  entry_t                     flat_head;
  entry_t                     new_row_floor;
  entry_t                     new_head_floor;
  logic                       usable;

  assign last = count == '0;
  assign walking = step == STEP_UNIT || step == STEP_FLOOR;
  assign multiplying = step == STEP_CELLS || step == STEP_FLAT_ROW || step == STEP_FLAT_HEAD ||
      step == STEP_FLAT_SUM || step == STEP_FLOOR_ROW || step == STEP_FLOOR_HEAD;

  always_comb begin
    remainder_shifted = {remainder, dividend[DividendW-1]};
    trial = (DivisorW + 2)'(remainder_shifted) - (DivisorW + 2)'(divisor);
    quotient = {dividend[DividendW-2:0], !trial[DivisorW+1]};
    quotient_clipped = (quotient > DividendW'((1 << MultiplicandW) - 1)) ? '1 :
        MultiplicandW'(quotient);
    product_next = factor[0] ? product + multiplicand : product;
  end

  assign usable = !flat_asked && table_valid[stream] && table_rows[stream] == rows &&
      table_cols[stream] == cols && table_unit[stream] == unit_shift;

  // reads: decisions first, the floor walk in the free cycles
  logic                    walk_issue;
  logic   [      MbYW-1:0] walk_row;
  logic                    ram_read;
  logic                    ram_read_walk;
  logic   [TableAddrW-1:0] ram_read_addr;
  logic   [     WordW-1:0] ram_read_data;
  logic                    data_decision;
  logic                    data_walk;
  logic                    floored_valid;
  entry_t                  floored;
  logic   [ TableSumW-1:0] walk_sum;
  logic                    walk_pending;

  assign walk_issue   = step == STEP_WALK && !read_valid;
  assign walk_pending = (ram_read && ram_read_walk) || data_walk || floored_valid;

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= STEP_IDLE;
      ready <= 1'b0;
      end_pending <= 1'b0;
      table_valid <= '0;
      table_bank <= '0;
    end else begin
      if (finish) begin
        end_pending <= 1'b1;
      end

      if (setup) begin
        step  <= STEP_CELLS;
        ready <= 1'b0;
        if (setup_clear) begin
          table_valid[setup_stream] <= 1'b0;
        end
      end else begin
        unique case (step)
          STEP_IDLE: begin
            if (end_pending && !write_busy) begin
              if (end_kind == END_ACCEPT) begin
                step <= STEP_FLOOR;
              end else begin
                end_pending <= 1'b0;
              end
              if (end_kind == END_SPOIL) begin
                table_valid[stream] <= 1'b0;
              end
            end
          end
          STEP_CELLS: if (last) step <= STEP_UNIT;
          STEP_UNIT: if (last) step <= STEP_FLAT_ROW;
          STEP_FLAT_ROW: if (last) step <= STEP_FLAT_HEAD;
          STEP_FLAT_HEAD: if (last) step <= STEP_FLAT_SUM;
          STEP_FLAT_SUM: begin
            if (last) begin
              step  <= STEP_IDLE;
              ready <= 1'b1;
            end
          end
          STEP_FLOOR: if (last) step <= STEP_FLOOR_ROW;
          STEP_FLOOR_ROW: if (last) step <= STEP_FLOOR_HEAD;
          STEP_FLOOR_HEAD: if (last) step <= STEP_WALK;
          STEP_WALK: begin
            if (walk_issue && MbRowsW'(walk_row) + 1'b1 == rows) begin
              step <= STEP_WALK_END;
            end
          end
          default: begin
            if (!walk_pending) begin
              step <= STEP_IDLE;
              end_pending <= 1'b0;
              table_valid[stream] <= 1'b1;
              table_bank[stream] <= !read_bank;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      if (finish_accept) begin
        end_kind <= END_ACCEPT;
      end else if (finish_spoil) begin
        end_kind <= END_SPOIL;
      end else begin
        end_kind <= END_DISCARD;
      end
    end
  end

  // step counts and operands
  always_ff @(posedge clk) begin
    if (walking) begin
      dividend  <= quotient;
      remainder <= trial[DivisorW+1] ? DivisorW'(remainder_shifted) : DivisorW'(trial);
    end
    if (multiplying) begin
      product <= product_next;
      multiplicand <= multiplicand << 1;
      factor <= factor >> 1;
    end
    if (walking || multiplying) begin
      count <= count - 1'b1;
    end

    if (setup) begin
      count <= CountW'(FactorW - 1);
      multiplicand <= ProductW'(setup_cols);
      factor <= FactorW'(setup_rows);
      product <= '0;
    end else begin
      unique case (step)
        STEP_IDLE: begin
          if (end_pending) begin
            count <= CountW'(DividendW - 1);
            dividend <= raw_sum;
            divisor <= DivisorW'(cells) << 2;
            remainder <= '0;
          end
        end
        STEP_CELLS: begin
          if (last) begin
            cells <= MbAddrW'(product_next);
            count <= CountW'(DividendW - 1);
            dividend <= budget_units;
            divisor <= DivisorW'(product_next);
            remainder <= '0;
          end
        end
        STEP_UNIT, STEP_FLOOR: begin
          if (last) begin
            per_mb <= quotient_clipped;
            count <= CountW'(FactorW - 1);
            multiplicand <= ProductW'(quotient_clipped);
            factor <= FactorW'(cols);
            product <= '0;
          end
        end
        STEP_FLAT_ROW: begin
          if (last) begin
            flat_row <= saturate(product_next);
            count <= CountW'(FactorW - 1);
            multiplicand <= ProductW'(per_mb);
            factor <= FactorW'(column) + 1'b1;
            product <= '0;
          end
        end
        STEP_FLAT_HEAD: begin
          if (last) begin
            flat_head <= saturate(product_next);
            count <= CountW'(FactorW - 1);
            multiplicand <= ProductW'(flat_row);
            factor <= FactorW'(rows);
            product <= '0;
          end
        end
        STEP_FLOOR_ROW: begin
          if (last) begin
            new_row_floor <= saturate(product_next);
            count <= CountW'(FactorW - 1);
            multiplicand <= ProductW'(per_mb);
            factor <= FactorW'(column) + 1'b1;
            product <= '0;
          end
        end
        STEP_FLOOR_HEAD: begin
          if (last) begin
            new_head_floor <= saturate(product_next);
          end
        end
        default: begin
        end
      endcase
    end
  end

  // view of the picture: its table, or the flat one
  always_ff @(posedge clk) begin
    if (step == STEP_FLAT_SUM && last && !setup) begin
      flat <= !usable;
      table_q6 <= usable ? table_q6_of[stream] : q6;
      total <= usable ? table_sum[stream] : TableSumW'(product_next);
      head_floor <= table_head_floor[stream];
      row_floor <= table_row_floor[stream];
    end
  end

  // floor walk over the new bank
  always_ff @(posedge clk) begin
    if (step == STEP_FLOOR_HEAD) begin
      walk_row <= '0;
      walk_sum <= '0;
    end else begin
      if (walk_issue) begin
        walk_row <= walk_row + 1'b1;
      end
      if (floored_valid) begin
        walk_sum <= walk_sum + TableSumW'(floored);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step == STEP_WALK_END && !walk_pending && !setup) begin
      table_cols[stream] <= cols;
      table_rows[stream] <= rows;
      table_q6_of[stream] <= q6;
      table_unit[stream] <= unit_shift;
      table_row_floor[stream] <= new_row_floor;
      table_head_floor[stream] <= new_head_floor;
      table_sum[stream] <= walk_sum;
    end
  end

  // entries of both streams and banks
  gv_ram_1r1w #(
      .Width(WordW),
      .Depth(NumStreams * 2 * MaxMbRows)
  ) u_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_addr),
      .wdata(write_data),
      .re   (ram_read),
      .raddr(ram_read_addr),
      .rdata(ram_read_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_read <= 1'b0;
      data_decision <= 1'b0;
      data_walk <= 1'b0;
      floored_valid <= 1'b0;
      read_done <= 1'b0;
    end else begin
      ram_read <= read_valid || walk_issue;
      data_decision <= ram_read && !ram_read_walk;
      data_walk <= ram_read && ram_read_walk;
      floored_valid <= data_walk;
      read_done <= data_decision;
    end
  end

  always_ff @(posedge clk) begin
    ram_read_walk <= !read_valid;
    ram_read_addr <= read_valid ? {stream, read_bank, read_row} : {stream, !read_bank, walk_row};
  end

  // floored entries
  entry_t data_head;
  entry_t data_total;

  assign data_head  = ram_read_data[WordW-1:RowEntryW];
  assign data_total = ram_read_data[RowEntryW-1:0];

  always_ff @(posedge clk) begin
    if (data_decision) begin
      read_head  <= flat ? flat_head : (data_head > head_floor) ? data_head : head_floor;
      read_total <= flat ? flat_row : (data_total > row_floor) ? data_total : row_floor;
    end
    if (data_walk) begin
      floored <= (data_total > new_row_floor) ? data_total : new_row_floor;
    end
  end

  assign busy = finish || end_pending || write_busy || step != STEP_IDLE;

endmodule
