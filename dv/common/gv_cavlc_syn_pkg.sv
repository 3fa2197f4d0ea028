package gv_cavlc_syn_pkg;
  import gv_pkg::*;

  // one MB in the arrays of the C writer
  localparam int SynSize = 59;
  localparam int SynKind = 0;
  localparam int SynSliceI = 1;
  localparam int SynI16Mode = 2;
  localparam int SynChromaMode = 3;
  localparam int SynMvdX = 4;
  localparam int SynMvdY = 5;
  localparam int SynCbpLuma = 6;
  localparam int SynCbpChroma = 7;
  localparam int SynQpDelta = 8;
  localparam int SynAboveAvail = 9;
  localparam int SynLeftAvail = 10;
  localparam int SynI4Prev = 11;
  localparam int SynI4Rem = 27;
  localparam int SynAboveTc = 43;
  localparam int SynLeftTc = 51;
  localparam int NbrCb = 4;
  localparam int NbrCr = 6;
  localparam int LevelCount = 432;
  localparam int PcmSamples = 384;
  localparam int TcSize = 16;
  localparam int InfoSize = 4;
  localparam int InfoAlignPos = 1;
  localparam int MaxBits = 16384;

  import "DPI-C" function int gv_cavlc_write(
    input int syn[SynSize],
    input int lvl[LevelCount],
    output int bits[MaxBits],
    output int tc[TcSize],
    output int info[InfoSize]
  );

  // the fields of value that the syntax array gives, the others kept
  function automatic gv_mb_syntax_t syntax_fields(input gv_mb_syntax_t value,
                                                  input int syn[SynSize], input gv_mb_rec_t rec);
    value.rec = rec;
    value.kind = mb_kind_e'(syn[SynKind]);
    value.i16_mode = 2'(syn[SynI16Mode]);
    for (int b = 0; b < 16; b++) begin
      value.i4_prev_flag[b] = syn[SynI4Prev+b][0];
      value.i4_rem_mode[b]  = 3'(syn[SynI4Rem+b]);
    end
    value.chroma_mode = 2'(syn[SynChromaMode]);
    value.mvd_x = MvW'(syn[SynMvdX]);
    value.mvd_y = MvW'(syn[SynMvdY]);
    value.cbp_luma = 4'(syn[SynCbpLuma]);
    value.cbp_chroma = 2'(syn[SynCbpChroma]);
    value.qp_delta = 7'(syn[SynQpDelta]);
    value.above_avail = syn[SynAboveAvail][0];
    value.left_avail = syn[SynLeftAvail][0];
    for (int i = 0; i < 4; i++) begin
      value.above_tc.luma_bottom[i] = TcW'(syn[SynAboveTc+i]);
      value.left_tc.luma_right[i]   = TcW'(syn[SynLeftTc+i]);
    end
    for (int i = 0; i < 2; i++) begin
      value.above_tc.cb_bottom[i] = TcW'(syn[SynAboveTc+NbrCb+i]);
      value.above_tc.cr_bottom[i] = TcW'(syn[SynAboveTc+NbrCr+i]);
      value.left_tc.cb_right[i]   = TcW'(syn[SynLeftTc+NbrCb+i]);
      value.left_tc.cr_right[i]   = TcW'(syn[SynLeftTc+NbrCr+i]);
    end
    return value;
  endfunction

endpackage
