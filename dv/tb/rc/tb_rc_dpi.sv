package tb_rc_dpi;

  import "DPI-C" function void gv_rc_ref_reset();
  import "DPI-C" function void gv_rc_ref_config(
    input int rc_enable,
    input int target,
    input int bucket_size,
    input int bucket_high,
    input int scene_threshold,
    input int qp_min,
    input int qp_max,
    input int row_step
  );
  import "DPI-C" function void gv_rc_ref_state(
    input int ref_valid,
    input int pics_since_idr,
    input int prev_qp,
    input int prev_bytes,
    input int prev_sad_sum,
    input int bucket_level,
    input int scene_change,
    input int prev_still
  );
  import "DPI-C" function int gv_rc_ref_start(
    input int pic_type,
    input int pic_qp,
    input int stream,
    input int mb_rows
  );
  import "DPI-C" function void gv_rc_ref_acct(
    input int bits,
    input int row_end,
    input int pic_end
  );
  import "DPI-C" function void gv_rc_ref_commit(
    input int kind,
    input int filler,
    input int stream,
    input int zero_sad,
    input int still
  );
  import "DPI-C" function int gv_rc_ref_row_qp(input int row);
  import "DPI-C" function int gv_rc_ref_rows_final();
  import "DPI-C" function int gv_rc_ref_share(input int row);
  import "DPI-C" function int gv_rc_ref_share_total();
  import "DPI-C" function int gv_rc_ref_shaped();
  import "DPI-C" function int gv_rc_ref_result(input int field);

  // fields of gv_rc_ref_result
  localparam int ResPrevQp = 0;
  localparam int ResPrevBytes = 1;
  localparam int ResBucketLevel = 2;
  localparam int ResSceneChange = 3;
  localparam int ResSkipNext = 4;
  localparam int ResPicQp = 5;
  localparam int ResTarget = 6;
  localparam int ResPrevStill = 7;
  localparam int ResStep = 8;
  localparam int ResMean = 9;

endpackage
