module gv_s3_syntax
  import gv_pkg::*;
  import gv_dbf_pkg::*;
  import gv_s3_pkg::*;
(
    input  gv_mb_rec_t                     rec,
    input  logic signed     [MvW-1:0]      mv_x_in,
    input  logic signed     [MvW-1:0]      mv_y_in,
    input  logic signed     [MvW-1:0]      mvp_x,
    input  logic signed     [MvW-1:0]      mvp_y,
    input  logic signed     [MvW-1:0]      skip_x,
    input  logic signed     [MvW-1:0]      skip_y,
    input  mb_kind_e                       kind,
    input  logic            [    1:0]      i16_mode,
    input  logic            [    1:0]      chroma_mode,
    input  logic            [   15:0]      i4_prev,
    input  logic            [   15:0][2:0] i4_rem,
    input  logic            [    3:0][3:0] i4_bottom,
    input  logic            [    3:0]      cbp_luma,
    input  logic            [    1:0]      cbp_chroma,
    input  logic            [   15:0]      nz,
    input  logic                           avail_left,
    input  logic                           avail_above,
    // only the edge counts and the I_PCM flag of the entry are used
    // verilator lint_off UNUSEDSIGNAL
    input  gv_nbr_t                        nbr_above,
    // verilator lint_on UNUSEDSIGNAL
    input  gv_s3_right_tc_t                left_tc,
    input  logic            [QpW-1:0]      qp_pred,
    output gv_mb_syntax_t                  syn,
    output gv_dbf_mb_t                     dbf,
    output logic            [QpW-1:0]      qp_mb
);

  localparam logic [TcW-1:0] PcmTotal = TcW'(16);

  mb_kind_e              coded_kind;
  logic                  skip_vector;
  logic                  coded_residual;
  logic                  delta_coded;
  logic                  intra;
  logic                  residual_blocks;
  logic signed [    7:0] delta;
  logic signed [    6:0] delta_wrapped;
  logic signed [MvW-1:0] mv_x;
  logic signed [MvW-1:0] mv_y;

  // P_L0_16x16 on the P_Skip vector without residual becomes P_Skip
  assign skip_vector = (mv_x_in == skip_x) && (mv_y_in == skip_y);
  assign coded_residual = (cbp_luma != '0) || (cbp_chroma != '0);

  always_comb begin
    coded_kind = kind;
    if (kind == MB_P_L0 && skip_vector && !coded_residual) begin
      coded_kind = MB_P_SKIP;
    end
  end

  assign intra = (coded_kind == MB_I16) || (coded_kind == MB_I4) || (coded_kind == MB_I_PCM);
  assign residual_blocks = (coded_kind == MB_I16) || (coded_kind == MB_I4) ||
      (coded_kind == MB_P_L0);
  assign delta_coded = (coded_kind == MB_I16) ||
      ((coded_kind == MB_P_L0 || coded_kind == MB_I4) && coded_residual);

  // mb_qp_delta wraps into -26 to 25
  assign delta = $signed({2'b00, rec.qp}) - $signed({2'b00, qp_pred});
  always_comb begin
    delta_wrapped = 7'(delta);
    if (delta > 8'sd25) begin
      delta_wrapped = 7'(delta - 8'sd52);
    end else if (delta < -8'sd26) begin
      delta_wrapped = 7'(delta + 8'sd52);
    end
  end

  assign qp_mb = delta_coded ? rec.qp : qp_pred;

  always_comb begin
    unique case (coded_kind)
      MB_P_L0: begin
        mv_x = mv_x_in;
        mv_y = mv_y_in;
      end
      MB_P_SKIP: begin
        mv_x = skip_x;
        mv_y = skip_y;
      end
      default: begin
        mv_x = '0;
        mv_y = '0;
      end
    endcase
  end

  always_comb begin
    syn             = '0;
    syn.rec         = rec;
    syn.rec.mv_x    = mv_x;
    syn.rec.mv_y    = mv_y;
    syn.rec.qp      = qp_mb;
    syn.kind        = coded_kind;
    syn.above_avail = avail_above;
    syn.left_avail  = avail_left;
    if (coded_kind == MB_I16) begin
      syn.i16_mode    = i16_mode;
      syn.chroma_mode = chroma_mode;
    end
    if (coded_kind == MB_I4) begin
      syn.i4_prev_flag = i4_prev;
      syn.i4_rem_mode  = i4_rem;
      syn.i4_bottom    = i4_bottom;
      syn.chroma_mode  = chroma_mode;
    end
    if (coded_kind == MB_P_L0) begin
      syn.mvd_x = mv_x_in - mvp_x;
      syn.mvd_y = mv_y_in - mvp_y;
    end
    if (residual_blocks) begin
      syn.cbp_luma   = cbp_luma;
      syn.cbp_chroma = cbp_chroma;
    end
    if (delta_coded) begin
      syn.qp_delta = delta_wrapped;
    end

    // total_coeff across the MB edges, 16 for I_PCM neighbours. MBs without
    // residual blocks get zero, because the left counts of an I_PCM MB
    // replayed after a flush are not known here.
    if (avail_above && residual_blocks) begin
      for (int col = 0; col < 4; col++) begin
        syn.above_tc.luma_bottom[col] = nbr_above.pcm ? PcmTotal : nbr_above.luma_bottom[col];
      end
      for (int col = 0; col < 2; col++) begin
        syn.above_tc.cb_bottom[col] = nbr_above.pcm ? PcmTotal : nbr_above.cb_bottom[col];
        syn.above_tc.cr_bottom[col] = nbr_above.pcm ? PcmTotal : nbr_above.cr_bottom[col];
      end
    end
    if (avail_left && residual_blocks) begin
      syn.left_tc.luma_right = left_tc.luma;
      syn.left_tc.cb_right   = left_tc.cb;
      syn.left_tc.cr_right   = left_tc.cr;
    end
  end

  // deblocking record: I_PCM uses QP 0
  always_comb begin
    dbf.mb_x       = rec.mb_x;
    dbf.mb_y       = rec.mb_y;
    dbf.left_avail = (rec.mb_x != '0);
    dbf.top_avail  = (rec.mb_y != '0);
    dbf.intra      = intra;
    dbf.pcm        = (coded_kind == MB_I_PCM);
    dbf.qp         = (coded_kind == MB_I_PCM) ? '0 : qp_mb;
    dbf.nz         = residual_blocks ? nz : '0;
    dbf.mv_x       = mv_x;
    dbf.mv_y       = mv_y;
  end

endmodule
