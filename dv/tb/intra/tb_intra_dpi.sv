package tb_intra_dpi;

  import "DPI-C" function void gv_intra_ref_picture(
    input int width,
    input int height,
    input int kind,
    input int seed
  );
  import "DPI-C" function int gv_intra_ref_sample(
    input int plane,
    input int x,
    input int y
  );
  import "DPI-C" function void gv_intra_ref_mb(
    input int mb_addr,
    input int mb_x,
    input int mb_y,
    input int slice_first_mb,
    input int mb_cols,
    input int qp,
    input int pic_type,
    input int force_pcm,
    input int still,
    input int filler
  );
  import "DPI-C" function int gv_intra_ref_res(input int index);
  import "DPI-C" function int gv_intra_ref_decide(
    input int force_pcm,
    input int pic_type,
    input int filler,
    input int moving,
    input int res_inter,
    input int res_forced,
    input int res_forced_kind,
    input int res_cost,
    input int costed,
    input int cost16,
    input int cost4
  );
  import "DPI-C" function int tb_intra_i4_estimate(
    input int mb_x,
    input int mb_y,
    input int qp,
    input int avail_a,
    input int avail_b
  );
  import "DPI-C" function int tb_intra_i4_block(
    input int bx,
    input int by
  );
  import "DPI-C" function int tb_intra_i4_satd();

  // picture kinds
  localparam int PicRandom = 0;
  localparam int PicSmooth = 1;
  localparam int PicStripes = 2;
  localparam int PicFlat = 3;
  localparam int PicExtreme = 4;
  localparam int PicDiagonal = 5;
  localparam int PicTexture = 6;
  localparam int PicLevel = 7;

  // planes
  localparam int SrcY = 0;
  localparam int SrcCb = 1;
  localparam int SrcCr = 2;
  localparam int RecY = 3;
  localparam int RecCb = 4;
  localparam int RecCr = 5;

  // result slots
  localparam int ResCosted = 0;
  localparam int ResAvailA = 1;
  localparam int ResAvailB = 2;
  localparam int ResAvailD = 3;
  localparam int ResSatd16 = 4;
  localparam int ResIntraCost = 5;
  localparam int ResI16Mode = 6;
  localparam int ResChromaMode = 7;
  localparam int ResLumaSatd = 8;
  localparam int ResChromaSatd = 12;
  localparam int ResAvailC = 16;

endpackage
