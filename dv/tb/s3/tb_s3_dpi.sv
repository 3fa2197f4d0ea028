package tb_s3_dpi;

  import "DPI-C" function void gv_s3_ref_i16(
    input  int above16[ 16],
    input  int corner,
    input  int left16 [ 16],
    input  int avail_a,
    input  int avail_b,
    input  int mode,
    output int pred256[256]
  );
  import "DPI-C" function void gv_s3_ref_chroma(
    input  int above8 [ 8],
    input  int corner,
    input  int left8  [ 8],
    input  int avail_a,
    input  int avail_b,
    input  int mode,
    output int pred64 [64]
  );
  import "DPI-C" function void gv_s3_ref_mb(
    input  int kind,
    input  int qp,
    input  int src384   [384],
    input  int pred384  [384],
    output int levels432[432],
    output int recon384 [384],
    output int totals27 [ 27],
    output int cbp2     [  2],
    output int nz16     [ 16]
  );

  localparam int KindInter = 1;
  localparam int KindI16 = 2;

endpackage
