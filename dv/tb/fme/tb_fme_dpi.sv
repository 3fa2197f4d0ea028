package tb_fme_dpi;

  import "DPI-C" function void gv_fme_model_picture(
    input int width,
    input int height,
    input int kind,
    input int seed,
    input int shift_x,
    input int shift_y
  );
  import "DPI-C" function int gv_fme_model_sample(
    input int plane,
    input int x,
    input int y
  );
  import "DPI-C" function int gv_fme_model_arg(
    input int index,
    input int value
  );
  import "DPI-C" function int gv_fme_model_run();
  import "DPI-C" function int gv_fme_model_res(input int index);
  import "DPI-C" function int gv_fme_model_pred(
    input int word,
    input int sample
  );

  // planes
  localparam int PlaneLuma = 0;
  localparam int PlaneCb = 1;
  localparam int PlaneCr = 2;
  localparam int PlaneSrc = 3;

endpackage
