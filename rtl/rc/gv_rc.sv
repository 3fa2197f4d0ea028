module gv_rc
  import gv_pkg::*;
  import gv_rc_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           gv_pic_if.mon     pic_in,
           gv_acct_if.dst    acct,
           gv_commit_if.dst  commit,
           gv_rowqp_if.ctl   row_qp,
    input  gv_stream_state_t state_in,
    input  logic             pic_over,
    output logic             state_valid,
    input  logic             state_ready,
    output stream_e          state_stream,
    output logic             state_none,
    output gv_stream_state_t state_out
);

  localparam int unsigned SlotW = $clog2(QpSlots);

  // picture setup, held from the handshake to the next one
  logic                           pic_fire;
  logic                           active;
  stream_e                        stream;
  pic_type_e                      pic_type;
  logic             [    QpW-1:0] job_qp;
  logic             [MbRowsW-1:0] mb_rows;
  logic                           rc_enable;
  logic             [    QpW-1:0] qp_min;
  logic             [    QpW-1:0] qp_max;
  logic             [  StepW-1:0] row_step;
  logic             [TargetW-1:0] target;
  logic             [BucketW-1:0] bucket_size;
  logic             [  HighW-1:0] bucket_high;
  logic             [ SceneW-1:0] scene_threshold;
  gv_stream_state_t               start_state;
  logic                           analysed;
  logic                           after_idr;

  assign pic_fire = pic_in.valid && pic_in.ready;

  always_ff @(posedge clk) begin
    if (pic_fire) begin
      stream <= pic_in.pic.stream;
      pic_type <= pic_in.pic.pic_type;
      job_qp <= pic_in.pic.qp;
      mb_rows <= pic_in.pic.mb_rows;
      rc_enable <= pic_in.pic.cfg.rc_enable;
      qp_min <= pic_in.pic.cfg.qp_min;
      qp_max <= pic_in.pic.cfg.qp_max;
      row_step <= pic_in.pic.cfg.qp_row_step;
      target <= pic_in.pic.cfg.rc_target;
      bucket_size <= pic_in.pic.cfg.rc_bucket_size;
      bucket_high <= pic_in.pic.cfg.rc_bucket_high;
      scene_threshold <= pic_in.pic.cfg.scene_threshold;
      start_state <= state_in;
      analysed <= pic_in.pic.analysed;
      after_idr <= state_in.pics_since_idr == '0;
    end
  end

  // picture QP
  logic               pic_start;
  logic               pic_done;
  logic               qp_done;
  logic [    QpW-1:0] pic_qp;
  logic [TargetW-1:0] target_eff;
  logic               qp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pic_start <= 1'b0;
    end else begin
      pic_start <= pic_fire;
    end
  end

  gv_rc_pic u_pic (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (pic_start),
      .rc_enable   (rc_enable),
      .pic_type    (pic_type),
      .job_qp      (job_qp),
      .qp_min      (qp_min),
      .qp_max      (qp_max),
      .target      (target),
      .ref_valid   (start_state.ref_valid),
      .after_idr   (after_idr),
      .prev_still  (start_state.prev_still),
      .prev_qp     (start_state.prev_qp),
      .prev_bytes  (start_state.prev_bytes),
      .bucket_level(start_state.bucket_level),
      .done        (pic_done),
      .qp          (pic_qp),
      .target_eff  (target_eff)
  );

  // a picture QP that is done in the cycle after the next setup belongs to the
  // picture before
  assign qp_done = pic_done && !pic_start;

  // accounting events and commits, registered at the ports; those of the
  // setup cycle belong to no picture
  logic                    event_valid;
  stream_e                 event_stream;
  logic                    event_row_end;
  logic                    event_pic_end;
  logic    [AcctBitsW-1:0] event_bits;
  logic                    counted_valid;
  stream_e                 counted_stream;
  logic    [     SadW-1:0] counted_sad;
  logic                    counted_still;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid   <= 1'b0;
      counted_valid <= 1'b0;
    end else begin
      event_valid <= acct.valid && !pic_fire;
      counted_valid <= commit.valid && !pic_fire && commit.commit.kind == COMMIT_OK &&
          !commit.commit.rec.filler && !commit.commit.rec.unanalysed;
    end
  end

  // the sequencer's end of the picture comes after the writer's last event of it
  logic over_q;
  logic none_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over_q <= 1'b0;
    end else begin
      over_q <= pic_over;
    end
  end

  always_ff @(posedge clk) begin
    event_stream <= acct.stream;
    event_row_end <= acct.row_end;
    event_pic_end <= acct.pic_end;
    event_bits <= acct.bits;
    counted_stream <= commit.commit.rec.stream;
    counted_sad <= commit.commit.rec.zero_sad;
    counted_still <= commit.commit.rec.still;
  end

  // accounting of the picture's own stream
  logic                 acct_own;
  logic [    BitsW-1:0] pic_bits;
  logic [ BitsLowW-1:0] bits_low;
  logic                 bits_carry;
  logic [BitsHighW-1:0] bits_high;
  logic [  MbRowsW-1:0] rows_ended;
  logic                 row_event;
  logic                 row_event_decide;
  logic [     MbYW-1:0] row_event_row;
  logic                 complete_event;
  logic                 end_pending;
  logic                 end_go;

  // The next picture is set up only after this one has ended, so active is
  // already low in the cycle of a setup.
  assign acct_own = active && event_valid && event_stream == stream;

  // a picture that the writer ended without a pic_end event has no rate state
  assign none_go  = over_q && active && !(acct_own && event_pic_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      rows_ended <= '0;
      bits_low <= '0;
      bits_carry <= 1'b0;
      bits_high <= '0;
      row_event <= 1'b0;
      complete_event <= 1'b0;
      end_pending <= 1'b0;
      end_go <= 1'b0;
    end else begin
      row_event <= 1'b0;
      complete_event <= 1'b0;
      end_go <= 1'b0;

      if (pic_fire) begin
        active <= 1'b1;
        rows_ended <= '0;
        bits_low <= '0;
        bits_carry <= 1'b0;
        bits_high <= '0;
        end_pending <= 1'b0;
      end else begin
        bits_high  <= bits_high + BitsHighW'(bits_carry);
        bits_carry <= 1'b0;
        if (acct_own) begin
          {bits_carry, bits_low} <= (BitsLowW + 1)'(bits_low) + (BitsLowW + 1)'(event_bits);
          if (event_row_end && rows_ended < mb_rows) begin
            rows_ended <= rows_ended + 1'b1;
            row_event  <= 1'b1;
          end
          if (event_pic_end) begin
            complete_event <= (rows_ended + MbRowsW'(event_row_end)) == mb_rows;
            active <= 1'b0;
            end_pending <= !qp_ready;
            end_go <= qp_ready;
          end
        end
        if (none_go) begin
          active <= 1'b0;
        end

        // the report waits for the picture QP, which a picture closed at
        // once can end before
        if (end_pending && qp_ready) begin
          end_pending <= 1'b0;
          end_go <= 1'b1;
        end
      end
    end
  end

  // The bit count is kept as a low part and a pending carry, so that the
  // accumulator has no 32-bit carry chain. The sum is exact in every cycle.
  assign pic_bits = {bits_high + BitsHighW'(bits_carry), bits_low};

  // bits of the current row, kept the same way and restarted by the event
  // after a row end, so that the row table needs no wide subtraction
  logic [    BitsW-1:0] row_bits;
  logic [ BitsLowW-1:0] row_low;
  logic                 row_carry;
  logic [BitsHighW-1:0] row_high;
  logic                 row_restart;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      row_low <= '0;
      row_carry <= 1'b0;
      row_high <= '0;
      row_restart <= 1'b0;
    end else if (acct_own && row_restart) begin
      {row_carry, row_low} <= (BitsLowW + 1)'(event_bits);
      row_high <= '0;
      row_restart <= event_row_end;
    end else if (acct_own) begin
      {row_carry, row_low} <= (BitsLowW + 1)'(row_low) + (BitsLowW + 1)'(event_bits);
      row_high <= row_high + BitsHighW'(row_carry);
      row_restart <= event_row_end;
    end else begin
      row_carry <= 1'b0;
      row_high  <= row_high + BitsHighW'(row_carry);
    end
  end

  assign row_bits = {row_high + BitsHighW'(row_carry), row_low};

  always_ff @(posedge clk) begin
    if (acct_own && event_row_end) begin
      row_event_row <= MbYW'(rows_ended);
      row_event_decide <= (rows_ended + MbRowsW'(RowLead)) < mb_rows;
    end
  end

  // row end with the bits up to it, then with its share of the budget
  logic             row_go;
  logic             row_go_decide;
  logic [ MbYW-1:0] row_go_row;
  logic [BitsW-1:0] row_go_bits;
  logic [BitsW-1:0] row_go_own_bits;
  logic             row_in;
  logic [ MbYW-1:0] row_in_row;
  logic [BitsW-1:0] row_in_bits;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_fire) begin
      row_go <= 1'b0;
      row_in <= 1'b0;
    end else begin
      row_go <= row_event;
      row_in <= row_go && row_go_decide;
    end
  end

  always_ff @(posedge clk) begin
    row_go_row <= row_event_row;
    row_go_decide <= row_event_decide;
    row_go_bits <= pic_bits;
    row_go_own_bits <= row_bits;
    row_in_row <= row_go_row;
    row_in_bits <= row_go_bits;
  end

  // row table of the stream
  logic [ShareW-1:0] share_total;
  logic [ShareW-1:0] share;
  logic [   QpW-1:0] row_go_qp;
  logic              setup_writes;
  logic              setup_usable;

  assign setup_writes = pic_in.pic.cfg.rc_enable && pic_in.pic.pic_type != PIC_P_SKIP;
  assign setup_usable = setup_writes && state_in.ref_valid;

  gv_rc_table u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .setup       (pic_fire),
      .setup_stream(pic_in.pic.stream),
      .setup_rows  (pic_in.pic.mb_rows),
      .setup_target(pic_in.pic.cfg.rc_target),
      .setup_writes(setup_writes),
      .setup_usable(setup_usable),
      .share_total (share_total),
      .read        (row_event),
      .read_row    (row_event_row),
      .share       (share),
      .row_valid   (row_go),
      .row_index   (row_go_row),
      .row_bits    (row_go_own_bits),
      .row_qp      (row_go_qp),
      .pic_qp      (pic_qp),
      .complete    (complete_event)
  );

  // zero-vector SAD sum of the committed MBs, counted as pre-analysis does,
  // with a pending carry as for the bit count, and the still MBs among them
  logic                 commit_own;
  logic [  SadSumW-1:0] sad_sum;
  logic [  SadLowW-1:0] sad_low;
  logic                 sad_carry;
  logic [ SadHighW-1:0] sad_high;
  logic [SadCountW-1:0] sad_count;
  logic [SadCountW-1:0] still_count;

  assign commit_own = active && analysed && counted_valid && counted_stream == stream;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      sad_low <= '0;
      sad_carry <= 1'b0;
      sad_high <= '0;
      sad_count <= '0;
      still_count <= '0;
    end else begin
      sad_high  <= sad_high + SadHighW'(sad_carry);
      sad_carry <= 1'b0;
      if (commit_own) begin
        {sad_carry, sad_low} <= (SadLowW + 1)'(sad_low) + (SadLowW + 1)'(counted_sad);
        sad_count <= sad_count + 1'b1;
        still_count <= still_count + SadCountW'(counted_still);
      end
    end
  end

  assign sad_sum = {sad_high + SadHighW'(sad_carry), sad_low};

  // row QP
  logic            row_done;
  logic [MbYW-1:0] row_done_row;
  logic [ QpW-1:0] row_done_qp;
  logic            hold;

  assign hold = !rc_enable || pic_type == PIC_P_SKIP;

  gv_rc_row u_row (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (pic_fire),
      .load       (qp_done),
      .hold       (hold),
      .pic_qp     (pic_qp),
      .qp_min     (qp_min),
      .qp_max     (qp_max),
      .row_step   (row_step),
      .share_total(share_total),
      .target_eff (target_eff),
      .in_valid   (row_in),
      .in_row     (row_in_row),
      .in_share   (share),
      .in_bits    (row_in_bits),
      .out_valid  (row_done),
      .out_row    (row_done_row),
      .out_qp     (row_done_qp)
  );

  // final row QPs, one slot per row modulo 4
  logic [MbRowsW-1:0] rows_final;
  logic [    QpW-1:0] slot_qp    [QpSlots];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qp_ready   <= 1'b0;
      rows_final <= '0;
    end else if (pic_fire) begin
      qp_ready   <= 1'b0;
      rows_final <= '0;
    end else if (qp_done) begin
      qp_ready   <= 1'b1;
      rows_final <= (mb_rows < MbRowsW'(RowLead)) ? mb_rows : MbRowsW'(RowLead);
    end else if (row_done) begin
      rows_final <= MbRowsW'(row_done_row) + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (qp_done) begin
      slot_qp[0] <= pic_qp;
      slot_qp[1] <= pic_qp;
    end else if (row_done) begin
      slot_qp[row_done_row[SlotW-1:0]] <= row_done_qp;
    end
  end

  // sum of the row offsets from the picture QP, for the reference QP
  logic signed [RowSumW-1:0] offset_sum;

  always_ff @(posedge clk) begin
    if (pic_start) begin
      offset_sum <= '0;
    end else if (row_done) begin
      offset_sum <= offset_sum + RowSumW'($signed({1'b0, row_done_qp}) - $signed({1'b0, pic_qp}));
    end
  end

  // the rows of a picture are answered until the next setup, so a request left
  // by an early close is never stranded
  assign row_qp.req_ready = rst_n && qp_ready && (MbRowsW'(row_qp.row) < rows_final);
  assign row_qp.qp = slot_qp[row_qp.row[SlotW-1:0]];

  // QP of the row that ended
  assign row_go_qp = slot_qp[row_go_row[SlotW-1:0]];

  // rate state at picture end
  gv_rc_end u_end (
      .clk            (clk),
      .rst_n          (rst_n),
      .go             (end_go),
      .none           (none_go),
      .rc_enable      (rc_enable),
      .pic_type       (pic_type),
      .stream         (stream),
      .complete       (rows_ended == mb_rows),
      .analysed       (analysed),
      .after_idr      (after_idr),
      .pic_qp         (pic_qp),
      .offset_sum     (offset_sum),
      .mb_rows        (mb_rows),
      .qp_min         (qp_min),
      .qp_max         (qp_max),
      .pic_bits       (pic_bits),
      .sad_sum        (sad_sum),
      .sad_count      (sad_count),
      .still_count    (still_count),
      .target         (target),
      .bucket_size    (bucket_size),
      .bucket_high    (bucket_high),
      .scene_threshold(scene_threshold),
      .state_in       (start_state),
      .state_valid    (state_valid),
      .state_ready    (state_ready),
      .state_stream   (state_stream),
      .state_none     (state_none),
      .state_out      (state_out)
  );

endmodule
