package tb_rc_dpi;

  import "DPI-C" function void gv_rc_ref_reset();
  import "DPI-C" function void gv_rc_ref_config(
    input int rc_enable,
    input int target,
    input int bucket_size,
    input int bucket_high,
    input int idr_ratio,
    input int scene_threshold,
    input int qp_min,
    input int qp_max,
    input int row_step
  );
  import "DPI-C" function void gv_rc_ref_state(
    input int ref_valid,
    input int pics_since_idr,
    input int qp6,
    input int prev_sad_sum,
    input int bucket_level,
    input int scene_change,
    input int prev_still
  );
  import "DPI-C" function void gv_rc_ref_start(
    input int pic_type,
    input int pic_qp,
    input int stream,
    input int mb_cols,
    input int mb_rows,
    input int analysed
  );
  import "DPI-C" function int gv_rc_ref_acct(
    input int bits,
    input int mb_valid,
    input int mb_addr,
    input int row_end,
    input int pic_end
  );
  import "DPI-C" function int gv_rc_ref_probe(
    input int bits,
    input int mb_valid,
    input int mb_addr,
    input int row_end,
    input int pic_end
  );
  import "DPI-C" function int gv_rc_ref_commit(
    input int kind,
    input int filler,
    input int unanalysed,
    input int stream,
    input int zero_sad,
    input int still,
    input int mb_addr
  );
  import "DPI-C" function int gv_rc_ref_row_qp(input int row);
  import "DPI-C" function int gv_rc_ref_row_cause(input int row);
  import "DPI-C" function int gv_rc_ref_row_plan(input int row);
  import "DPI-C" function int gv_rc_ref_row_offset(input int row);
  import "DPI-C" function int gv_rc_ref_row_clamps(input int row);
  import "DPI-C" function int gv_rc_ref_decision_addr(input int row);
  import "DPI-C" function int gv_rc_ref_info(input int field);
  import "DPI-C" function int gv_rc_ref_result(input int field);

  // the target and picture loop rules of both C models against a check of its own,
  // which leaves the reference reset
  import "DPI-C" function int gv_rc_rules_test(input int seed);

  // returned state
  localparam int ResQp6 = 0;
  localparam int ResBucketLevel = 1;
  localparam int ResSceneChange = 2;
  localparam int ResSkipNext = 3;
  localparam int ResPrevStill = 4;

  // facts of the picture
  localparam int InfoQ6 = 0;
  localparam int InfoQi = 1;
  localparam int InfoFraction = 2;
  localparam int InfoTarget = 3;
  localparam int InfoLead = 4;
  localparam int InfoColumn = 5;
  localparam int InfoTable = 6;
  localparam int InfoFloored = 7;
  localparam int InfoHold = 8;
  localparam int InfoStill = 9;
  localparam int InfoComplete = 10;
  localparam int InfoAccepted = 11;
  localparam int InfoDropped = 12;
  localparam int InfoMean10 = 13;
  localparam int InfoSizeStep = 14;
  localparam int InfoStillHeld = 15;
  localparam int InfoRound = 16;

  // how a row QP became final
  localparam int RowOpen = 0;
  localparam int RowPlan = 1;
  localparam int RowDecided = 2;
  localparam int RowEnd = 3;

  // clamps of a decided row
  localparam int ClampRange = 1;
  localparam int ClampStep = 2;
  localparam int ClampLimit = 4;
  localparam int ClampNoRoom = 8;
  localparam int ClampStill = 16;

  // probe results that are not an offset
  localparam int ProbeNone = -1000;

endpackage
