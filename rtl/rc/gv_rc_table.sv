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

  // weight multiply: row bits, saturated, or an entry of the bank in use,
  // times the mantissa
  localparam int unsigned RowBitsW = 24;
  localparam int unsigned BlendW = RowEntryW + MantissaW - (WeightFracW - OctaveBias);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = QueuePtrW + 1;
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

  // x = a - b sixths of a QP, clamped, and its octave and mantissa step
  function automatic logic signed [OffsetW-1:0] weight_offset(input logic [Qp6W-1:0] a,
                                                              input logic [Qp6W-1:0] b);
    logic signed [OffsetW-1:0] offset;
    offset = $signed(OffsetW'(a)) - $signed(OffsetW'(b));
    if (offset < -$signed(OffsetW'(WeightClamp))) begin
      offset = -$signed(OffsetW'(WeightClamp));
    end else if (offset > $signed(OffsetW'(WeightClamp))) begin
      offset = $signed(OffsetW'(WeightClamp));
    end
    return offset;
  endfunction

  function automatic logic [OctaveW-1:0] weight_octave(input logic signed [OffsetW-1:0] offset);
    logic [PositionW-1:0] position;
    logic [  OctaveW-1:0] octave;
    position = PositionW'(offset + $signed(OffsetW'(WeightClamp)));
    octave   = '0;
    for (int index = 1; index < WeightOctaves; index++) begin
      if (position >= PositionW'(index * WeightSteps)) begin
        octave = OctaveW'(index);
      end
    end
    return octave;
  endfunction

  function automatic logic [MantissaW-1:0] mantissa_of(input logic [StepIndexW-1:0] step);
    logic [MantissaW-1:0] mantissa;
    mantissa = Mantissa[0];
    for (int index = 1; index < WeightSteps; index++) begin
      if (step == StepIndexW'(index)) begin
        mantissa = Mantissa[index];
      end
    end
    return mantissa;
  endfunction

  function automatic logic [StepIndexW-1:0] weight_step(input logic signed [OffsetW-1:0] offset);
    logic [PositionW-1:0] position;
    position = PositionW'(offset + $signed(OffsetW'(WeightClamp)));
    return StepIndexW'(position - PositionW'(weight_octave(offset)) * PositionW'(WeightSteps));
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

  // use of the table in use, known two cycles after the setup
  logic                        usable;
  logic                        use_table;
  logic        [          1:0] setup_delay;
  logic signed [  OffsetW-1:0] blend_offset;
  logic        [  OctaveW-1:0] blend_octave;
  logic        [MantissaW-1:0] blend_mantissa;

  assign usable = !flat_asked && table_valid[stream] && table_rows[stream] == rows &&
      table_cols[stream] == cols && table_unit[stream] == unit_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_delay <= '0;
    end else begin
      setup_delay <= {setup_delay[0], setup};
    end
  end

  always_ff @(posedge clk) begin
    if (setup_delay[1]) begin
      use_table <= usable;
      blend_octave <= weight_octave(blend_offset);
      blend_mantissa <= mantissa_of(weight_step(blend_offset));
    end
  end

  always_ff @(posedge clk) begin
    if (setup_delay[0]) begin
      blend_offset <= weight_offset(table_q6_of[stream], q6);
    end
  end

  // row writes, taken in order: head then tail of each row
  typedef struct packed {
    logic                  tail;
    logic [MbYW-1:0]       row;
    logic [RowBitsW-1:0]   bits;
    logic [OctaveW-1:0]    octave;
    logic [StepIndexW-1:0] step;
  } row_write_t;

  logic                       head_taken;
  logic                       tail_taken;
  logic        [    MbYW-1:0] head_taken_row;
  logic        [    MbYW-1:0] tail_taken_row;
  logic        [RowBitsW-1:0] head_taken_bits;
  logic        [RowBitsW-1:0] tail_taken_bits;
  logic signed [ OffsetW-1:0] head_taken_offset;
  logic signed [ OffsetW-1:0] tail_taken_offset;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      head_taken <= 1'b0;
      tail_taken <= 1'b0;
    end else begin
      head_taken <= head_valid && writes;
      tail_taken <= tail_valid && writes;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      head_taken_row <= head_row;
      head_taken_bits <= (head_bits > BitsW'((1 << RowBitsW) - 1)) ? '1 : RowBitsW'(head_bits);
      head_taken_offset <= weight_offset(Qp6W'(head_qp) * Qp6W'(6), q6);
    end
    if (tail_valid) begin
      tail_taken_row <= tail_row;
      tail_taken_bits <= (tail_bits > BitsW'((1 << RowBitsW) - 1)) ? '1 : RowBitsW'(tail_bits);
      tail_taken_offset <= weight_offset(Qp6W'(tail_qp) * Qp6W'(6), q6);
    end
  end

  row_write_t                   queue       [QueueDepth];
  logic       [  QueuePtrW-1:0] queue_read;
  logic       [  QueuePtrW-1:0] queue_write;
  logic       [QueueCountW-1:0] queue_count;
  row_write_t                   front;
  logic                         pop;

  assign front = queue[queue_read];

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      queue_read  <= '0;
      queue_write <= '0;
      queue_count <= '0;
    end else begin
      queue_read <= queue_read + QueuePtrW'(pop);
      queue_write <= queue_write + QueuePtrW'(head_taken) + QueuePtrW'(tail_taken);
      queue_count <= queue_count + QueueCountW'(head_taken) + QueueCountW'(tail_taken) -
          QueueCountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (head_taken) begin
      queue[queue_write] <= '{
          tail: 1'b0,
          row: head_taken_row,
          bits: head_taken_bits,
          octave: weight_octave(head_taken_offset),
          step: weight_step(head_taken_offset)
      };
    end
    if (tail_taken) begin
      queue[queue_write+QueuePtrW'(head_taken)] <= '{
          tail: 1'b1,
          row: tail_taken_row,
          bits: tail_taken_bits,
          octave: weight_octave(tail_taken_offset),
          step: weight_step(tail_taken_offset)
      };
    end
  end

  // Entries of a picture on the table in use are blended with the word of
  // that bank: its weighted entry goes through the multiplier in the cycle
  // before the row's own bits, so the two come out one cycle apart.
  logic               queue_any;
  logic   [WordW-1:0] ram_read_data;
  logic               data_blend;
  logic               word_valid;
  logic               word_reading;
  logic   [ MbYW-1:0] word_row;
  entry_t             word_head;
  entry_t             word_total;
  logic               word_hit;
  logic               blend_read;
  logic               blend_issued;
  logic               issue_blend;
  logic               issue_own;

  assign queue_any = queue_count != '0;
  assign word_hit = word_valid && word_row == front.row;
  assign blend_read = use_table && queue_any && !word_hit && !word_reading && !read_valid;
  assign issue_blend = use_table && queue_any && word_hit && !blend_issued;
  assign issue_own = queue_any && (!use_table || (word_hit && blend_issued));
  assign pop = issue_own;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      blend_issued <= 1'b0;
      word_valid   <= 1'b0;
      word_reading <= 1'b0;
    end else begin
      blend_issued <= issue_blend;
      if (blend_read) begin
        word_valid   <= 1'b0;
        word_reading <= 1'b1;
      end else if (data_blend) begin
        word_valid   <= 1'b1;
        word_reading <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blend_read) begin
      word_row <= front.row;
    end
    if (data_blend) begin
      word_head  <= ram_read_data[WordW-1:RowEntryW];
      word_total <= ram_read_data[RowEntryW-1:0];
    end
  end

  // multiplier operands
  logic [    RowBitsW-1:0] issue_bits;
  logic [   MantissaW-1:0] issue_mantissa;
  logic [WeightShiftW-1:0] issue_shift;

  always_comb begin
    if (issue_blend) begin
      issue_bits = RowBitsW'(front.tail ? word_total : word_head);
      issue_mantissa = blend_mantissa;
      issue_shift = WeightShiftW'(WeightFracW + OctaveBias) - WeightShiftW'(blend_octave);
    end else begin
      issue_bits = front.bits;
      issue_mantissa = mantissa_of(front.step);
      issue_shift = WeightShiftW'(WeightFracW + OctaveBias) + WeightShiftW'(unit_shift) -
          WeightShiftW'(front.octave);
    end
  end

  logic [WeightedW-1:0] weighted;

  gv_rc_mul #(
      .AW        (RowBitsW),
      .BW        (MantissaW),
      .InputStage(1'b1)
  ) u_weight_mul (
      .clk    (clk),
      .a      (issue_bits),
      .b      (issue_mantissa),
      .product(weighted)
  );

  logic [  MulLatency-1:0] mul_valid;
  logic [  MulLatency-1:0] mul_blend;
  logic [  MulLatency-1:0] mul_tail;
  logic [        MbYW-1:0] mul_row   [MulLatency];
  logic [WeightShiftW-1:0] mul_shift [MulLatency];

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      mul_valid <= '0;
    end else begin
      mul_valid <= {mul_valid[MulLatency-2:0], issue_blend || issue_own};
    end
  end

  always_ff @(posedge clk) begin
    mul_blend <= {mul_blend[MulLatency-2:0], issue_blend};
    mul_tail <= {mul_tail[MulLatency-2:0], front.tail};
    mul_row[0] <= front.row;
    mul_shift[0] <= issue_shift;
    for (int stage = 1; stage < MulLatency; stage++) begin
      mul_row[stage]   <= mul_row[stage-1];
      mul_shift[stage] <= mul_shift[stage-1];
    end
  end

  // products shifted down by the unit and the octave
  logic                 scaled_valid;
  logic                 scaled_blend;
  logic                 scaled_tail;
  logic [     MbYW-1:0] scaled_row;
  logic [WeightedW-1:0] scaled;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      scaled_valid <= 1'b0;
    end else begin
      scaled_valid <= mul_valid[MulLatency-1];
    end
  end

  always_ff @(posedge clk) begin
    scaled_blend <= mul_blend[MulLatency-1];
    scaled_tail <= mul_tail[MulLatency-1];
    scaled_row <= mul_row[MulLatency-1];
    scaled <= weighted >> mul_shift[MulLatency-1];
  end

  // own entry clamped, blend kept whole for the mean
  logic                own_valid;
  logic                own_tail;
  logic   [  MbYW-1:0] own_row;
  entry_t              own_entry;
  logic   [BlendW-1:0] blend_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      own_valid <= 1'b0;
    end else begin
      own_valid <= scaled_valid && !scaled_blend;
    end
  end

  always_ff @(posedge clk) begin
    if (scaled_valid && scaled_blend) begin
      blend_entry <= BlendW'(scaled);
    end
    if (scaled_valid && !scaled_blend) begin
      own_tail  <= scaled_tail;
      own_row   <= scaled_row;
      own_entry <= (scaled > WeightedW'(EntryMax)) ? entry_t'(EntryMax) : entry_t'(scaled);
    end
  end

  logic   [     BlendW:0] blend_sum;
  entry_t                 entry;
  entry_t                 head_entry;
  logic   [TableSumW-1:0] raw_sum;

  assign blend_sum = ((BlendW + 1)'(own_entry) + (BlendW + 1)'(blend_entry)) >> 1;
  assign entry = !use_table ? own_entry :
      (blend_sum > (BlendW + 1)'(EntryMax)) ? entry_t'(EntryMax) : entry_t'(blend_sum);

  // the spare bank takes head and tail of a row as one word
  logic                  write_valid;
  logic [TableAddrW-1:0] write_addr;
  logic [     WordW-1:0] write_data;

  always_ff @(posedge clk) begin
    if (!rst_n || setup) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= own_valid && own_tail;
    end
  end

  always_ff @(posedge clk) begin
    if (own_valid && !own_tail) begin
      head_entry <= entry;
    end
    if (own_valid && own_tail) begin
      write_addr <= {stream, !read_bank, own_row};
      write_data <= {head_entry, entry};
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      raw_sum <= '0;
    end else if (own_valid && own_tail) begin
      raw_sum <= raw_sum + TableSumW'(entry);
    end
  end

  logic write_busy;

  assign write_busy = head_taken || tail_taken || queue_any || (|mul_valid) || scaled_valid ||
      own_valid || write_valid;

  // an accept waits for the writes to drain, a spoil clears the flag at once
  logic accept_pending;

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

  // reads: decisions first, then the words to blend, the floor walk in the
  // free cycles
  logic                    walk_issue;
  logic   [      MbYW-1:0] walk_row;
  logic                    ram_read;
  logic                    ram_read_walk;
  logic                    ram_read_blend;
  logic   [TableAddrW-1:0] ram_read_addr;
  logic                    data_decision;
  logic                    data_walk;
  logic                    floored_valid;
  entry_t                  floored;
  logic   [ TableSumW-1:0] walk_sum;
  logic                    walk_pending;

  assign walk_issue   = step == STEP_WALK && !read_valid && !blend_read;
  assign walk_pending = (ram_read && ram_read_walk) || data_walk || floored_valid;

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= STEP_IDLE;
      ready <= 1'b0;
      accept_pending <= 1'b0;
      table_valid <= '0;
      table_bank <= '0;
    end else begin
      if (finish && finish_accept) begin
        accept_pending <= 1'b1;
      end
      if (finish && finish_spoil && !finish_accept) begin
        table_valid[stream] <= 1'b0;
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
            if (accept_pending && !write_busy) begin
              step <= STEP_FLOOR;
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
              accept_pending <= 1'b0;
              table_valid[stream] <= 1'b1;
              table_bank[stream] <= !read_bank;
            end
          end
        endcase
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
          if (accept_pending) begin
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
      flat <= !use_table;
      table_q6 <= use_table ? table_q6_of[stream] : q6;
      total <= use_table ? table_sum[stream] : TableSumW'(product_next);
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
      data_blend <= 1'b0;
      data_walk <= 1'b0;
      floored_valid <= 1'b0;
      read_done <= 1'b0;
    end else begin
      ram_read <= read_valid || blend_read || walk_issue;
      data_decision <= ram_read && !ram_read_walk && !ram_read_blend;
      data_blend <= ram_read && ram_read_blend;
      data_walk <= ram_read && ram_read_walk;
      floored_valid <= data_walk;
      read_done <= data_decision;
    end
  end

  always_ff @(posedge clk) begin
    ram_read_walk  <= !read_valid && !blend_read;
    ram_read_blend <= !read_valid && blend_read;
    if (read_valid) begin
      ram_read_addr <= {stream, read_bank, read_row};
    end else if (blend_read) begin
      ram_read_addr <= {stream, read_bank, front.row};
    end else begin
      ram_read_addr <= {stream, !read_bank, walk_row};
    end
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

  // A picture that ends at once can be followed by a setup before the last
  // one is ready, which then starts again, so planning does not count here.
  assign busy = finish || accept_pending || write_busy;

endmodule
