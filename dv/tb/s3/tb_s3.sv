module tb_s3;
  import gv_pkg::*;
  import gv_dbf_pkg::*;
  import gv_s3_pkg::*;
  import tb_s3_dpi::*;

  localparam int MaxCols = 6;
  localparam int MaxRows = 4;
  localparam int MaxMbs = MaxCols * MaxRows;
  localparam int SeqDepth = 64;
  localparam int MbSamples = 384;
  localparam int MbLevels = 432;
  localparam int StallLimit = 20000;
  localparam int BudgetCycles = 600;

  typedef enum int {
    CONTENT_NOISE,
    CONTENT_SMOOTH,
    CONTENT_FLAT,
    CONTENT_EXTREME
  } content_e;

  // knobs of one picture
  typedef struct {
    int        cols;
    int        rows;
    pic_type_e kind;
    content_e  content;
    int        qp_low;
    int        qp_high;
    int        pcm_pct;
    int        filler_pct;
    int        skip_pct;
    int        inter_pct;
    int        i4_pct;
    int        slice_at;
    int        pred_noise;
    int        flush_per_mille;
    int        stale_pct;
    int        src_ready_pct;
    int        recq_ready_pct;
    int        reader_delay;
    int        reader_gap_pct;
    int        s2_gap;
    int        reset_at;
    int        qp_rows[MaxRows];
    bit        read_levels;
  } pic_cfg_t;

  logic                          clk;
  logic                          rst_n;
  logic                          src_release;
  logic       [MbAddrW-1:0]      src_release_mb_addr;
  logic                          recq_ready;
  logic                          recq_begin;
  logic       [MbAddrW-1:0]      recq_begin_addr;
  logic       [ EpochW-1:0]      recq_begin_epoch;
  logic                          recq_blk_valid;
  logic       [        1:0]      recq_blk_plane;
  logic       [        3:0]      recq_blk_pos;
  logic       [       15:0][7:0] recq_blk_pix;
  logic                          recq_end;
  gv_dbf_mb_t                    recq_dbf;
  logic                          idle;

  gv_flush_if flush_if ();
  gv_commit_if commit_if ();
  gv_s2dec_if s2_if ();
  gv_fme_pred_if pred_if ();
  gv_srcbuf_rd_if src_if ();
  gv_rowbuf_rd_if row_if ();
  gv_nbr_rd_if nbr_if ();
  gv_mbsyn_if syn_if ();

  gv_s3 dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .flush              (flush_if),
      .commit             (commit_if),
      .s2_in              (s2_if),
      .pred               (pred_if),
      .src_rd             (src_if),
      .src_release        (src_release),
      .src_release_mb_addr(src_release_mb_addr),
      .row_rd             (row_if),
      .nbr_rd             (nbr_if),
      .recq_ready         (recq_ready),
      .recq_begin         (recq_begin),
      .recq_begin_addr    (recq_begin_addr),
      .recq_begin_epoch   (recq_begin_epoch),
      .recq_blk_valid     (recq_blk_valid),
      .recq_blk_plane     (recq_blk_plane),
      .recq_blk_pos       (recq_blk_pos),
      .recq_blk_pix       (recq_blk_pix),
      .recq_end           (recq_end),
      .recq_dbf           (recq_dbf),
      .syn_out            (syn_if),
      .idle               (idle)
  );

  int unsigned                     seed;
  int                              errors;
  longint                          cycle;
  pic_cfg_t                        cfg;

  // picture: source and the model's reconstruction
  int                              pic_cols;
  int                              pic_rows;
  int                              pic_mbs;
  int                              row_qp            [   MaxRows];
  int                              src_luma          [MaxRows*16] [MaxCols*16];
  int                              src_cb            [ MaxRows*8] [ MaxCols*8];
  int                              src_cr            [ MaxRows*8] [ MaxCols*8];
  int                              rec_luma          [MaxRows*16] [MaxCols*16];
  int                              rec_cb            [ MaxRows*8] [ MaxCols*8];
  int                              rec_cr            [ MaxRows*8] [ MaxCols*8];

  // model state per MB of the picture
  int                              qp_actual         [    MaxMbs];
  bit                              mb_pcm            [    MaxMbs];
  int                              right_tc          [    MaxMbs] [         8];
  int                              bottom_tc         [    MaxMbs] [         8];
  bit                              mb_i4             [    MaxMbs];
  int                              mb_modes          [    MaxMbs] [        16];
  mb_kind_e                        mb_coded          [    MaxMbs];

  // slice, commit and epoch state
  int                              slice_first;
  int                              commit_next;
  int                              pcm_replay;
  logic          [EpochW-1:0]      epoch;
  gv_nbr_t                         nbr_store         [   MaxCols];

  // expectations by generation number
  int                              seq_next;
  gv_mb_syntax_t                   exp_syn           [  SeqDepth];
  gv_dbf_mb_t                      exp_dbf           [  SeqDepth];
  gv_nbr_t                         exp_nbr           [  SeqDepth];
  int                              exp_addr          [  SeqDepth];
  logic          [EpochW-1:0]      exp_epoch         [  SeqDepth];
  bit                              exp_stale         [  SeqDepth];
  int                              exp_levels        [  SeqDepth] [  MbLevels];
  int                              exp_recon         [  SeqDepth] [ MbSamples];
  int                              syn_q             [         $];
  int                              recq_q            [         $];
  int                              release_q         [         $];

  // prediction buffers of the sub-pel unit
  logic          [      15:0][7:0] pred_mem          [         2] [        48];
  int                              fme_next_buf;
  int                              fme_owner         [         $];

  // S2 port
  bit                              s2_taken;
  longint                          last_progress;

  // coverage
  int                              cov_kind          [         8];
  int                              cov_i16_mode      [         4];
  int                              cov_chroma_mode   [         4];
  int                              cov_converted;
  int                              cov_filler;
  int                              cov_flush;
  int                              cov_flush_feeding;
  int                              cov_flush_i4;
  int                              cov_reset_i4;
  int                              cov_stale;
  int                              cov_qp_wrap;
  int                              cov_plane_avail;
  int                              cov_i4_mode       [         9];
  int                              cov_i4_prev;
  int                              cov_i4_no_left;
  int                              cov_i4_no_above;
  int                              cov_i4_no_corner;
  int                              cov_i4_c_avail;
  int                              cov_i4_c_edge;
  int                              cov_i4_c_slice;
  int                              cov_i4_a_kind     [         8];
  int                              cov_i4_b_kind     [         8];
  int                              cov_i4_zero_cbp;
  int                              max_i4_cycles;
  int                              max_other_cycles;
  int                              cov_mbs;
  int                              max_mb_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void report(input string text);
    $display("ERROR: %s (cycle %0d)", text, cycle);
    errors++;
  endfunction

  function automatic int clip255(input int value);
    return (value < 0) ? 0 : ((value > 255) ? 255 : value);
  endfunction

  function automatic int blk_idx(input int bx, input int by);
    return 8 * (by / 2) + 4 * (bx / 2) + 2 * (by % 2) + bx % 2;
  endfunction

  // sample k of the 4x4 block (plane, pos) inside the 384-sample MB layout
  function automatic int blk_sample_at(input int plane, input int pos, input int k);
    if (plane == 0) begin
      return 16 * (4 * (pos / 4) + k / 4) + 4 * (pos % 4) + k % 4;
    end
    return 256 + 64 * (plane - 1) + 8 * (4 * (pos / 2) + k / 4) + 4 * (pos % 2) + k % 4;
  endfunction

  // source and reconstruction of one MB in the 384-sample layout
  function automatic void read_src(input int addr, output int mb[MbSamples]);
    int x0;
    int y0;
    x0 = addr % pic_cols;
    y0 = addr / pic_cols;
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        mb[16*y+x] = src_luma[16*y0+y][16*x0+x];
      end
    end
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        mb[256+8*y+x] = src_cb[8*y0+y][8*x0+x];
        mb[320+8*y+x] = src_cr[8*y0+y][8*x0+x];
      end
    end
  endfunction

  function automatic void write_rec(input int addr, input int mb[MbSamples]);
    int x0;
    int y0;
    x0 = addr % pic_cols;
    y0 = addr / pic_cols;
    for (int y = 0; y < 16; y++) begin
      for (int x = 0; x < 16; x++) begin
        rec_luma[16*y0+y][16*x0+x] = mb[16*y+x];
      end
    end
    for (int y = 0; y < 8; y++) begin
      for (int x = 0; x < 8; x++) begin
        rec_cb[8*y0+y][8*x0+x] = mb[256+8*y+x];
        rec_cr[8*y0+y][8*x0+x] = mb[320+8*y+x];
      end
    end
  endfunction

  // picture

  task automatic make_picture();
    int base;
    int slope_x;
    int slope_y;
    pic_cols = cfg.cols;
    pic_rows = cfg.rows;
    pic_mbs  = pic_cols * pic_rows;
    base     = $urandom_range(255, 0);
    slope_x  = $urandom_range(8, 0) - 4;
    slope_y  = $urandom_range(8, 0) - 4;
    for (int y = 0; y < 16 * pic_rows; y++) begin
      for (int x = 0; x < 16 * pic_cols; x++) begin
        unique case (cfg.content)
          CONTENT_NOISE: src_luma[y][x] = $urandom_range(255, 0);
          CONTENT_SMOOTH:
          src_luma[y][x] =
              clip255(base + (slope_x * x + slope_y * y) / 2 + $urandom_range(6, 0) - 3);
          CONTENT_FLAT: src_luma[y][x] = base;
          default: src_luma[y][x] = (((x / 2) + (y / 3)) % 2) ? 255 : 0;
        endcase
      end
    end
    for (int y = 0; y < 8 * pic_rows; y++) begin
      for (int x = 0; x < 8 * pic_cols; x++) begin
        unique case (cfg.content)
          CONTENT_NOISE: begin
            src_cb[y][x] = $urandom_range(255, 0);
            src_cr[y][x] = $urandom_range(255, 0);
          end
          CONTENT_SMOOTH: begin
            src_cb[y][x] = clip255(128 + slope_x * x - slope_y * y + $urandom_range(4, 0) - 2);
            src_cr[y][x] = clip255(base - slope_y * x + $urandom_range(4, 0) - 2);
          end
          CONTENT_FLAT: begin
            src_cb[y][x] = 255 - base;
            src_cr[y][x] = base / 2;
          end
          default: begin
            src_cb[y][x] = ((x + y) % 2) ? 255 : 0;
            src_cr[y][x] = ((x + y) % 2) ? 0 : 255;
          end
        endcase
      end
    end
    for (int row = 0; row < pic_rows; row++) begin
      row_qp[row] = (cfg.qp_rows[row] >= 0) ? cfg.qp_rows[row] :
          $urandom_range(cfg.qp_high, cfg.qp_low);
    end
    for (int col = 0; col < MaxCols; col++) begin
      nbr_store[col] = '0;
    end
    slice_first = 0;
    commit_next = 0;
    pcm_replay  = -1;
  endtask

  // model

  // Intra16x16 numbers vertical 0 and DC 2, and chroma the other way round. Both use 1 for
  // horizontal and 3 for plane.
  function automatic int pick_mode(input int dc, input int vertical, input bit avail_a,
                                   input bit avail_b, input bit avail_d);
    int mode;
    do begin
      mode = $urandom_range(3, 0);
    end while (!((mode == dc) || (mode == vertical && avail_b) || (mode == 1 && avail_a) ||
                 (mode == 3 && avail_a && avail_b && avail_d)));
    return mode;
  endfunction

  function automatic void make_pred(input int src[MbSamples], input int noise,
                                    output int pred[MbSamples]);
    int style;
    style = $urandom_range(9, 0);
    for (int k = 0; k < MbSamples; k++) begin
      if (style == 0) begin
        pred[k] = src[k];
      end else if (style == 1) begin
        pred[k] = $urandom_range(255, 0);
      end else begin
        pred[k] = clip255(src[k] + $urandom_range(2 * noise, 0) - noise);
      end
    end
  endfunction

  function automatic logic [15:0][7:0] pred_word(input int pred[MbSamples], input int word);
    logic [15:0][7:0] data;
    for (int k = 0; k < 16; k++) begin
      if (word < 16) begin
        data[k] = 8'(pred[16*word+k]);
      end else begin
        data[k] = 8'(pred[256+64*(k/8)+8*(word-16)+k%8]);
      end
    end
    return data;
  endfunction

  function automatic logic signed [MvW-1:0] random_mv(input int limit);
    return MvW'($urandom_range(2 * limit, 0) - limit);
  endfunction

  // one MB of the current epoch: decision, model results and expectations
  task automatic gen_mb(input int j, output gv_mb_rec_t rec, output gv_s2_dec_t dec);
    int x;
    int y;
    bit avail_a;
    bit avail_b;
    bit avail_d;
    bit avail_c;
    int src[MbSamples];
    int chosen[MbSamples];
    int skip[MbSamples];
    int pred[MbSamples];
    int coded_src[MbSamples];
    int levels[MbLevels];
    int recon[MbSamples];
    int totals[27];
    int cbp[2];
    int nz[16];
    int above[16];
    int left[16];
    int corner;
    int above_c[8];
    int left_c[8];
    int part[256];
    int mode_l;
    int mode_c;
    mb_kind_e coded;
    int qp_pred;
    int delta;
    bit delta_coded;
    int seq;
    logic signed [MvW-1:0] final_x;
    logic signed [MvW-1:0] final_y;
    gv_mb_syntax_t syn;
    gv_dbf_mb_t dbf;
    gv_nbr_t entry;
    int i4_modes[16];
    int i4_prev[16];
    int i4_rem[16];

    x = j % pic_cols;
    y = j / pic_cols;
    if (j == cfg.slice_at) begin
      slice_first = j;
    end
    avail_a = (x > 0) && (j - 1 >= slice_first);
    avail_b = (y > 0) && (j - pic_cols >= slice_first);
    avail_d = (x > 0) && (y > 0) && (j - pic_cols - 1 >= slice_first);
    avail_c = (y > 0) && (x + 1 < pic_cols) && (j - pic_cols + 1 >= slice_first);

    rec = '0;
    rec.mb_addr = MbAddrW'(j);
    rec.mb_x = MbXW'(x);
    rec.mb_y = MbYW'(y);
    rec.slice_first_mb = MbAddrW'(slice_first);
    rec.qp = QpW'(row_qp[y]);
    rec.pic_type = cfg.kind;
    rec.stream = stream_e'($urandom_range(1, 0));
    rec.first_in_slice = (j == slice_first);
    rec.force_pcm = (j == pcm_replay) || ($urandom_range(99, 0) < cfg.pcm_pct);
    rec.filler = (cfg.kind == PIC_IDR) && !rec.force_pcm &&
        ($urandom_range(99, 0) < cfg.filler_pct);
    rec.still = $urandom_range(1, 0);
    rec.zero_sad = SadW'($urandom());
    rec.epoch = epoch;
    if (j == pcm_replay) begin
      pcm_replay = -1;
    end

    dec = '0;
    if (rec.force_pcm) begin
      dec.kind = MB_I_PCM;
    end else if (cfg.kind == PIC_IDR) begin
      dec.kind = (!rec.filler && $urandom_range(99, 0) < cfg.i4_pct) ? MB_I4 : MB_I16;
    end else begin
      int draw;
      draw = $urandom_range(99, 0);
      if (draw < cfg.skip_pct) begin
        dec.kind = MB_P_SKIP;
      end else if (draw < cfg.skip_pct + cfg.inter_pct) begin
        dec.kind = MB_P_L0;
      end else begin
        dec.kind = ($urandom_range(99, 0) < cfg.i4_pct) ? MB_I4 : MB_I16;
      end
    end
    dec.c_avail = avail_c;
    dec.i16_mode = 2'(pick_mode(2, 0, avail_a, avail_b, avail_d));
    dec.chroma_mode = 2'(pick_mode(0, 2, avail_a, avail_b, avail_d));
    dec.pred_valid = (cfg.kind != PIC_IDR);
    dec.mv_x = random_mv(247);
    dec.mv_y = random_mv(151);
    dec.mvp_x = random_mv(247);
    dec.mvp_y = random_mv(151);
    // the P_Skip vector equals the chosen one, or differs in one component or both
    dec.skip_mv_x = random_mv(247);
    dec.skip_mv_y = random_mv(151);
    unique case ($urandom_range(
        9, 0
    ))
      0, 1, 2, 3: begin
        dec.skip_mv_x = dec.mv_x;
        dec.skip_mv_y = dec.mv_y;
      end
      4: dec.skip_mv_x = dec.mv_x;
      5: dec.skip_mv_y = dec.mv_y;
      default: ;
    endcase

    // predictions in the sub-pel unit's buffer
    read_src(j, src);
    make_pred(src, cfg.pred_noise, chosen);
    if (dec.skip_mv_x == dec.mv_x && dec.skip_mv_y == dec.mv_y) begin
      skip = chosen;
    end else begin
      make_pred(src, cfg.pred_noise, skip);
    end

    // model
    mode_l = rec.filler ? 2 : int'(dec.i16_mode);
    mode_c = rec.filler ? 0 : int'(dec.chroma_mode);
    levels = '{default: 0};
    totals = '{default: 0};
    cbp = '{default: 0};
    nz = '{default: 0};
    unique case (dec.kind)
      MB_P_SKIP: begin
        recon = skip;
      end
      MB_P_L0: begin
        gv_s3_ref_mb(KindInter, int'(rec.qp), src, chosen, levels, recon, totals, cbp, nz);
      end
      MB_I16: begin
        for (int k = 0; k < 16; k++) begin
          above[k] = avail_b ? rec_luma[16*y-1][16*x+k] : 0;
          left[k]  = avail_a ? rec_luma[16*y+k][16*x-1] : 0;
        end
        corner = avail_d ? rec_luma[16*y-1][16*x-1] : 0;
        gv_s3_ref_i16(above, corner, left, int'(avail_a), int'(avail_b), mode_l, part);
        for (int k = 0; k < 256; k++) begin
          pred[k] = part[k];
        end
        for (int comp = 0; comp < 2; comp++) begin
          int part_c[64];
          for (int k = 0; k < 8; k++) begin
            above_c[k] = avail_b ? ((comp == 0) ? rec_cb[8*y-1][8*x+k] : rec_cr[8*y-1][8*x+k]) : 0;
            left_c[k]  = avail_a ? ((comp == 0) ? rec_cb[8*y+k][8*x-1] : rec_cr[8*y+k][8*x-1]) : 0;
          end
          corner = avail_d ? ((comp == 0) ? rec_cb[8*y-1][8*x-1] : rec_cr[8*y-1][8*x-1]) : 0;
          gv_s3_ref_chroma(above_c, corner, left_c, int'(avail_a), int'(avail_b), mode_c, part_c);
          for (int k = 0; k < 64; k++) begin
            pred[256+64*comp+k] = part_c[k];
          end
        end
        coded_src = rec.filler ? pred : src;
        gv_s3_ref_mb(KindI16, int'(rec.qp), coded_src, pred, levels, recon, totals, cbp, nz);
        cov_i16_mode[mode_l]++;
        cov_chroma_mode[mode_c]++;
        if (avail_a && avail_b && avail_d) begin
          cov_plane_avail++;
        end
        if (rec.filler) begin
          cov_filler++;
        end
      end
      MB_I4: begin
        int above_right[4];
        int a_modes[4];
        int b_modes[4];
        int luma_src[256];
        int luma_levels[256];
        int luma_totals[16];
        int luma_recon[256];
        int luma_cbp[1];
        for (int k = 0; k < 16; k++) begin
          above[k] = avail_b ? rec_luma[16*y-1][16*x+k] : 0;
          left[k]  = avail_a ? rec_luma[16*y+k][16*x-1] : 0;
        end
        for (int k = 0; k < 4; k++) begin
          above_right[k] = avail_c ? rec_luma[16*y-1][16*x+16+k] : 0;
          a_modes[k] = (avail_a && mb_i4[j-1]) ? mb_modes[j-1][blk_idx(3, k)] : 2;
          b_modes[k] = (avail_b && mb_i4[j-pic_cols]) ? mb_modes[j-pic_cols][blk_idx(k, 3)] : 2;
        end
        corner = avail_d ? rec_luma[16*y-1][16*x-1] : 0;
        for (int k = 0; k < 256; k++) begin
          luma_src[k] = src[k];
        end
        gv_s3_ref_i4(int'(rec.qp), luma_src, int'(avail_a), int'(avail_b), int'(avail_c),
                     int'(avail_d), left, above, above_right, corner, a_modes, b_modes, i4_modes,
                     i4_prev, i4_rem, luma_levels, luma_totals, luma_recon, luma_cbp);

        // chroma as for Intra16x16, luma replaced by the block loop's results
        for (int comp = 0; comp < 2; comp++) begin
          int part_c[64];
          for (int k = 0; k < 8; k++) begin
            above_c[k] = avail_b ? ((comp == 0) ? rec_cb[8*y-1][8*x+k] : rec_cr[8*y-1][8*x+k]) : 0;
            left_c[k]  = avail_a ? ((comp == 0) ? rec_cb[8*y+k][8*x-1] : rec_cr[8*y+k][8*x-1]) : 0;
          end
          corner = avail_d ? ((comp == 0) ? rec_cb[8*y-1][8*x-1] : rec_cr[8*y-1][8*x-1]) : 0;
          gv_s3_ref_chroma(above_c, corner, left_c, int'(avail_a), int'(avail_b), mode_c, part_c);
          for (int k = 0; k < 64; k++) begin
            pred[256+64*comp+k] = part_c[k];
          end
        end
        for (int k = 0; k < 256; k++) begin
          pred[k] = src[k];
        end
        gv_s3_ref_mb(KindI16, int'(rec.qp), src, pred, levels, recon, totals, cbp, nz);
        for (int k = 0; k < 16; k++) begin
          levels[k] = 0;
        end
        for (int k = 0; k < 256; k++) begin
          levels[16+k] = luma_levels[k];
          recon[k] = luma_recon[k];
        end
        for (int blk = 0; blk < 16; blk++) begin
          int bx;
          int by;
          bx = 2 * ((blk / 4) % 2) + blk % 2;
          by = 2 * (blk / 8) + (blk % 4) / 2;
          totals[1+blk] = luma_totals[blk];
          nz[4*by+bx] = (luma_totals[blk] != 0);
          cov_i4_mode[i4_modes[blk]]++;
          if (i4_prev[blk] != 0) begin
            cov_i4_prev++;
          end
          if (bx == 0 && !avail_a) begin
            cov_i4_no_left++;
          end
          if (by == 0 && !avail_b) begin
            cov_i4_no_above++;
          end
          if (bx == 0 && by == 0 && !avail_d) begin
            cov_i4_no_corner++;
          end
        end
        cbp[0] = luma_cbp[0];
        if (cbp[0] == 0 && cbp[1] == 0) begin
          cov_i4_zero_cbp++;
        end
        if (avail_c) begin
          cov_i4_c_avail++;
        end else if (avail_b && x + 1 == pic_cols) begin
          cov_i4_c_edge++;
        end else if (y > 0 && x + 1 < pic_cols) begin
          cov_i4_c_slice++;
        end
        if (avail_a) begin
          cov_i4_a_kind[int'(mb_coded[j-1])]++;
        end
        if (avail_b) begin
          cov_i4_b_kind[int'(mb_coded[j-pic_cols])]++;
        end
      end
      default: begin
        recon = src;
        for (int k = 0; k < MbSamples; k++) begin
          levels[k] = src[k];
        end
      end
    endcase

    // coding rules
    coded = dec.kind;
    if (dec.kind == MB_P_L0 && dec.mv_x == dec.skip_mv_x && dec.mv_y == dec.skip_mv_y &&
        cbp[0] == 0 && cbp[1] == 0) begin
      coded = MB_P_SKIP;
      cov_converted++;
    end
    qp_pred = (j == slice_first) ? int'(rec.qp) : qp_actual[j-1];
    delta_coded = (coded == MB_I16) ||
        ((coded == MB_P_L0 || coded == MB_I4) && (cbp[0] != 0 || cbp[1] != 0));
    delta = int'(rec.qp) - qp_pred;
    if (delta > 25) begin
      delta -= 52;
    end else if (delta < -26) begin
      delta += 52;
    end
    if (delta_coded && delta != int'(rec.qp) - qp_pred) begin
      cov_qp_wrap++;
    end
    qp_actual[j] = delta_coded ? int'(rec.qp) : qp_pred;
    final_x = '0;
    final_y = '0;
    if (coded == MB_P_L0 || (coded == MB_P_SKIP && dec.kind == MB_P_L0)) begin
      final_x = dec.mv_x;
      final_y = dec.mv_y;
    end else if (coded == MB_P_SKIP) begin
      final_x = dec.skip_mv_x;
      final_y = dec.skip_mv_y;
    end

    // edge total_coeff of this MB for its right and lower neighbours
    mb_pcm[j] = (coded == MB_I_PCM);
    mb_coded[j] = coded;
    mb_i4[j] = (coded == MB_I4);
    for (int blk = 0; blk < 16; blk++) begin
      mb_modes[j][blk] = (coded == MB_I4) ? i4_modes[blk] : 2;
    end
    for (int k = 0; k < 4; k++) begin
      right_tc[j][k]  = totals[1+blk_idx(3, k)];
      bottom_tc[j][k] = totals[1+blk_idx(k, 3)];
    end
    for (int k = 0; k < 2; k++) begin
      right_tc[j][4+k]  = totals[19+2*k+1];
      right_tc[j][6+k]  = totals[23+2*k+1];
      bottom_tc[j][4+k] = totals[19+2+k];
      bottom_tc[j][6+k] = totals[23+2+k];
    end
    if (coded == MB_I_PCM) begin
      for (int k = 0; k < 8; k++) begin
        right_tc[j][k] = 16;
      end
    end

    // syntax record
    syn = '0;
    syn.rec = rec;
    syn.rec.mv_x = final_x;
    syn.rec.mv_y = final_y;
    syn.rec.qp = QpW'(qp_actual[j]);
    syn.kind = coded;
    syn.above_avail = avail_b;
    syn.left_avail = avail_a;
    if (coded == MB_I16) begin
      syn.i16_mode = 2'(mode_l);
      syn.chroma_mode = 2'(mode_c);
    end
    if (coded == MB_I4) begin
      for (int blk = 0; blk < 16; blk++) begin
        syn.i4_prev_flag[blk] = i4_prev[blk][0];
        syn.i4_rem_mode[blk]  = 3'(i4_rem[blk]);
      end
      for (int k = 0; k < 4; k++) begin
        syn.i4_bottom[k] = 4'(i4_modes[blk_idx(k, 3)]);
      end
      syn.chroma_mode = 2'(mode_c);
    end
    if (coded == MB_P_L0) begin
      syn.mvd_x = dec.mv_x - dec.mvp_x;
      syn.mvd_y = dec.mv_y - dec.mvp_y;
    end
    if (coded == MB_P_L0 || coded == MB_I16 || coded == MB_I4) begin
      syn.cbp_luma   = 4'(cbp[0]);
      syn.cbp_chroma = 2'(cbp[1]);
    end
    if (delta_coded) begin
      syn.qp_delta = 7'(delta);
    end
    if (avail_b && (coded == MB_I16 || coded == MB_P_L0 || coded == MB_I4)) begin
      for (int k = 0; k < 4; k++) begin
        syn.above_tc.luma_bottom[k] = TcW'(mb_pcm[j-pic_cols] ? 16 : bottom_tc[j-pic_cols][k]);
      end
      for (int k = 0; k < 2; k++) begin
        syn.above_tc.cb_bottom[k] = TcW'(mb_pcm[j-pic_cols] ? 16 : bottom_tc[j-pic_cols][4+k]);
        syn.above_tc.cr_bottom[k] = TcW'(mb_pcm[j-pic_cols] ? 16 : bottom_tc[j-pic_cols][6+k]);
      end
    end
    if (avail_a && (coded == MB_I16 || coded == MB_P_L0 || coded == MB_I4)) begin
      for (int k = 0; k < 4; k++) begin
        syn.left_tc.luma_right[k] = TcW'(right_tc[j-1][k]);
      end
      for (int k = 0; k < 2; k++) begin
        syn.left_tc.cb_right[k] = TcW'(right_tc[j-1][4+k]);
        syn.left_tc.cr_right[k] = TcW'(right_tc[j-1][6+k]);
      end
    end

    // deblocking record
    dbf.mb_x = MbXW'(x);
    dbf.mb_y = MbYW'(y);
    dbf.left_avail = (x != 0);
    dbf.top_avail = (y != 0);
    dbf.intra = (coded == MB_I16 || coded == MB_I4 || coded == MB_I_PCM);
    dbf.pcm = (coded == MB_I_PCM);
    dbf.qp = (coded == MB_I_PCM) ? '0 : QpW'(qp_actual[j]);
    dbf.nz = '0;
    if (coded == MB_P_L0 || coded == MB_I16 || coded == MB_I4) begin
      for (int k = 0; k < 16; k++) begin
        dbf.nz[k] = (nz[k] != 0);
      end
    end
    dbf.mv_x = final_x;
    dbf.mv_y = final_y;

    // neighbour entry written at commit; an I_PCM entry keeps zero counts
    // because the unit supplies 16 itself
    entry = '0;
    entry.inter = (coded == MB_P_L0 || coded == MB_P_SKIP);
    entry.intra = !entry.inter;
    entry.pcm = (coded == MB_I_PCM);
    entry.i4 = (coded == MB_I4);
    if (coded == MB_I4) begin
      for (int k = 0; k < 4; k++) begin
        entry.i4_bottom[k] = 4'(i4_modes[blk_idx(k, 3)]);
      end
    end
    entry.mv_x = final_x;
    entry.mv_y = final_y;
    entry.qp   = QpW'(qp_actual[j]);
    if (coded != MB_I_PCM) begin
      for (int k = 0; k < 4; k++) begin
        entry.luma_bottom[k] = TcW'(bottom_tc[j][k]);
      end
      for (int k = 0; k < 2; k++) begin
        entry.cb_bottom[k] = TcW'(bottom_tc[j][4+k]);
        entry.cr_bottom[k] = TcW'(bottom_tc[j][6+k]);
      end
    end

    write_rec(j, recon);
    cov_kind[int'(coded)]++;

    seq = seq_next % SeqDepth;
    seq_next++;
    exp_syn[seq] = syn;
    exp_dbf[seq] = dbf;
    exp_nbr[seq] = entry;
    exp_addr[seq] = j;
    exp_epoch[seq] = epoch;
    exp_stale[seq] = 1'b0;
    exp_levels[seq] = levels;
    exp_recon[seq] = recon;
    syn_q.push_back(seq);
    recq_q.push_back(seq);
    release_q.push_back(j);

    // the sub-pel unit fills its next buffer for a P picture MB
    if (dec.pred_valid) begin
      dec.buf_id = fme_next_buf[0];
      for (int word = 0; word < 16; word++) begin
        pred_mem[fme_next_buf][word]    = pred_word(chosen, word);
        pred_mem[fme_next_buf][16+word] = pred_word(skip, word);
      end
      for (int word = 0; word < 8; word++) begin
        pred_mem[fme_next_buf][32+word] = pred_word(chosen, 16 + word);
        pred_mem[fme_next_buf][40+word] = pred_word(skip, 16 + word);
      end
      fme_owner.push_back(fme_next_buf);
      fme_next_buf ^= 1;
    end
  endtask

  // a record of an epoch that is over, which the unit must drop unseen
  function automatic void make_stale(output gv_mb_rec_t rec, output gv_s2_dec_t dec);
    rec = '0;
    rec.mb_addr = MbAddrW'(commit_next);
    rec.mb_x = MbXW'(commit_next % pic_cols);
    rec.mb_y = MbYW'(commit_next / pic_cols);
    rec.slice_first_mb = MbAddrW'(slice_first);
    rec.qp = QpW'($urandom_range(51, 0));
    rec.pic_type = cfg.kind;
    rec.epoch = epoch - 1'b1;
    dec = '0;
    dec.kind = mb_kind_e'($urandom_range(4, 0));
    dec.pred_valid = $urandom_range(1, 0);
    dec.buf_id = $urandom_range(1, 0);
  endfunction

  // stubs

  always @(posedge clk) begin
    s2_taken <= rst_n && s2_if.valid && s2_if.ready;
  end

  // sub-pel unit prediction buffers: reads, releases, flush
  always @(posedge clk) begin
    if (!rst_n || flush_if.flush) begin
      fme_owner.delete();
      fme_next_buf = 0;
    end else begin
      if (pred_if.rd_valid) begin
        if (fme_owner.size() == 0 || pred_if.rd_buf != fme_owner[0][0]) begin
          report($sformatf(
                 "prediction read of buffer %0d, which the unit does not hold", pred_if.rd_buf));
        end
        if (pred_if.rd_word > 47) begin
          report($sformatf("prediction read of word %0d", pred_if.rd_word));
        end
        pred_if.rd_data <= pred_mem[pred_if.rd_buf][pred_if.rd_word];
      end
      if (pred_if.release_buf) begin
        if (fme_owner.size() == 0) begin
          report("prediction buffer released while none is held");
        end else begin
          void'(fme_owner.pop_front());
        end
      end
    end
  end

  // source buffer
  int cur_seq;
  bit recq_open;
  logic [23:0] recq_seen;
  longint recq_begin_cycle;

  always @(posedge clk) begin
    src_if.rsp_valid <= 1'b0;
    if (rst_n && src_if.req_valid && src_if.req_ready) begin
      int addr;
      int x0;
      int y0;
      int row;
      addr = int'(src_if.req_mb_addr);
      row  = int'(src_if.req_row);
      if (!recq_open || addr != exp_addr[cur_seq]) begin
        report($sformatf("source read of MB %0d outside its MB", addr));
      end
      if (row > 23) begin
        report($sformatf("source read of row %0d", row));
      end
      x0 = addr % pic_cols;
      y0 = addr / pic_cols;
      src_if.rsp_valid <= 1'b1;
      for (int k = 0; k < 16; k++) begin
        if (row < 16) begin
          src_if.rsp_row[k] <= 8'(src_luma[16*y0+row][16*x0+k]);
        end else if (k % 2 == 0) begin
          src_if.rsp_row[k] <= 8'(src_cb[8*y0+row-16][8*x0+k/2]);
        end else begin
          src_if.rsp_row[k] <= 8'(src_cr[8*y0+row-16][8*x0+k/2]);
        end
      end
    end
  end

  always @(negedge clk) begin
    src_if.req_ready = rst_n && ($urandom_range(99, 0) < cfg.src_ready_pct);
    recq_ready = rst_n && ($urandom_range(99, 0) < cfg.recq_ready_pct);
  end

  // committed bottom rows and neighbour entries
  always @(posedge clk) begin
    if (rst_n && row_if.req_valid) begin
      int x0;
      int y0;
      x0 = int'(row_if.req_mb_x);
      y0 = int'(row_if.req_mb_y) - 1;
      if (y0 < 0 || x0 >= pic_cols || y0 * pic_cols + x0 >= commit_next) begin
        report($sformatf("row buffer read above MB (%0d, %0d), not committed", x0, y0 + 1));
      end else begin
        for (int k = 0; k < 16; k++) begin
          if (!row_if.req_word) begin
            row_if.rsp_row[k] <= 8'(rec_luma[16*y0+15][16*x0+k]);
          end else if (k % 2 == 0) begin
            row_if.rsp_row[k] <= 8'(rec_cb[8*y0+7][8*x0+k/2]);
          end else begin
            row_if.rsp_row[k] <= 8'(rec_cr[8*y0+7][8*x0+k/2]);
          end
        end
      end
    end
    if (rst_n && nbr_if.req_valid) begin
      nbr_if.rsp <= nbr_store[nbr_if.req_mb_x];
    end
  end

  // reconstruction queue
  always @(posedge clk) begin
    if (!rst_n || flush_if.flush) begin
      recq_open = 1'b0;
    end else begin
      if (recq_begin) begin
        if (recq_open) begin
          report("recq_begin inside an MB");
        end
        if (recq_q.size() == 0) begin
          report($sformatf("unexpected recq_begin of MB %0d", recq_begin_addr));
        end else begin
          cur_seq = recq_q.pop_front();
          if (int'(recq_begin_addr) != exp_addr[cur_seq] || recq_begin_epoch != exp_epoch[cur_seq])
          begin
            report($sformatf(
                   "recq_begin MB %0d epoch %0d, expected MB %0d epoch %0d",
                   recq_begin_addr,
                   recq_begin_epoch,
                   exp_addr[cur_seq],
                   exp_epoch[cur_seq]
                   ));
          end
        end
        recq_open = 1'b1;
        recq_seen = '0;
        recq_begin_cycle = cycle;
      end
      if (recq_blk_valid) begin
        int plane;
        int pos;
        int slot;
        plane = int'(recq_blk_plane);
        pos   = int'(recq_blk_pos);
        slot  = (plane == 0) ? pos : 12 + 4 * plane + pos;
        if (!recq_open) begin
          report("reconstructed block outside an MB");
        end else begin
          recq_seen[slot] = 1'b1;
          for (int k = 0; k < 16; k++) begin
            if (int'(recq_blk_pix[k]) != exp_recon[cur_seq][blk_sample_at(plane, pos, k)]) begin
              report($sformatf(
                     "MB %0d block plane %0d pos %0d sample %0d: %0d, expected %0d",
                     exp_addr[cur_seq],
                     plane,
                     pos,
                     k,
                     recq_blk_pix[k],
                     exp_recon[cur_seq][blk_sample_at(
                         plane, pos, k
                     )]
                     ));
              break;
            end
          end
        end
      end
      if (recq_end) begin
        if (!recq_open || recq_seen != '1) begin
          report("recq_end without a complete MB");
        end else if (recq_dbf != exp_dbf[cur_seq]) begin
          report($sformatf(
                 "MB %0d deblocking record %h, expected %h",
                 exp_addr[cur_seq],
                 recq_dbf,
                 exp_dbf[cur_seq]
                 ));
        end
        if (cycle - recq_begin_cycle > longint'(max_mb_cycles)) begin
          max_mb_cycles = int'(cycle - recq_begin_cycle);
        end
        if (exp_syn[cur_seq].kind == MB_I4 && cycle - recq_begin_cycle > longint'(max_i4_cycles))
        begin
          max_i4_cycles = int'(cycle - recq_begin_cycle);
        end
        if (exp_syn[cur_seq].kind != MB_I4 && cycle - recq_begin_cycle > longint'(max_other_cycles))
        begin
          max_other_cycles = int'(cycle - recq_begin_cycle);
        end
        recq_open = 1'b0;
      end
    end
    if (rst_n && src_release) begin
      if (release_q.size() == 0) begin
        report($sformatf("unexpected source release of MB %0d", src_release_mb_addr));
      end else if (int'(src_release_mb_addr) != release_q[0]) begin
        report($sformatf("source release of MB %0d, expected %0d", src_release_mb_addr, release_q[0]
               ));
        void'(release_q.pop_front());
      end else begin
        void'(release_q.pop_front());
      end
    end
  end

  // CAVLC reader: syntax, then the levels of the coded blocks in coding order
  typedef enum int {
    R_IDLE,
    R_DELAY,
    R_READ
  } reader_e;

  reader_e reader;
  int      read_seq;
  int      read_delay;
  int      read_list    [$];
  int      read_pending;

  function automatic void plan_reads(input int seq);
    gv_mb_syntax_t syn;
    syn = exp_syn[seq];
    read_list.delete();
    if (syn.kind == MB_I_PCM) begin
      for (int addr = 0; addr < MbSamples; addr++) begin
        read_list.push_back(addr);
      end
      return;
    end
    if (syn.kind == MB_P_SKIP) begin
      return;
    end
    if (syn.kind == MB_I16) begin
      for (int k = 15; k >= 0; k--) begin
        read_list.push_back(k);
      end
      if (syn.cbp_luma == 4'hf) begin
        for (int blk = 0; blk < 16; blk++) begin
          for (int k = 15; k >= 1; k--) begin
            read_list.push_back(16 * (1 + blk) + k);
          end
        end
      end
    end else begin
      for (int blk = 0; blk < 16; blk++) begin
        if (syn.cbp_luma[blk/4]) begin
          for (int k = 15; k >= 0; k--) begin
            read_list.push_back(16 * (1 + blk) + k);
          end
        end
      end
    end
    if (syn.cbp_chroma != 0) begin
      for (int blk = 17; blk <= 18; blk++) begin
        for (int k = 3; k >= 0; k--) begin
          read_list.push_back(16 * blk + k);
        end
      end
    end
    if (syn.cbp_chroma == 2) begin
      for (int blk = 19; blk <= 26; blk++) begin
        for (int k = 15; k >= 1; k--) begin
          read_list.push_back(16 * blk + k);
        end
      end
    end
  endfunction

  function automatic void compare_syntax(input gv_mb_syntax_t got, input int seq);
    gv_mb_syntax_t want;
    want = exp_syn[seq];
    if (got != want) begin
      report($sformatf("MB %0d syntax differs", exp_addr[seq]));
      $display("  kind %0d/%0d modes %0d,%0d/%0d,%0d mvd %0d,%0d/%0d,%0d cbp %h,%0d/%h,%0d",
               got.kind, want.kind, got.i16_mode, got.chroma_mode, want.i16_mode, want.chroma_mode,
               got.mvd_x, got.mvd_y, want.mvd_x, want.mvd_y, got.cbp_luma, got.cbp_chroma,
               want.cbp_luma, want.cbp_chroma);
      $display("  qp_delta %0d/%0d avail %0d%0d/%0d%0d mv %0d,%0d/%0d,%0d rec %h/%h", got.qp_delta,
               want.qp_delta, got.above_avail, got.left_avail, want.above_avail, want.left_avail,
               got.rec.mv_x, got.rec.mv_y, want.rec.mv_x, want.rec.mv_y, got.rec, want.rec);
      $display("  above_tc %h/%h left_tc %h/%h", got.above_tc, want.above_tc, got.left_tc,
               want.left_tc);
    end
  endfunction

  always @(negedge clk) begin
    syn_if.ready = 1'b0;
    if (!rst_n) begin
      reader = R_IDLE;
      read_pending = -1;
      syn_if.lvl_addr = '0;
    end else begin
      unique case (reader)
        R_IDLE: begin
          if (syn_if.valid) begin
            if (syn_q.size() == 0) begin
              report("syntax offered with none expected");
            end else begin
              read_seq = syn_q[0];
              compare_syntax(syn_if.syn, read_seq);
              plan_reads(read_seq);
              if (!cfg.read_levels) begin
                read_list.delete();
              end
              read_delay = $urandom_range(cfg.reader_delay, 0);
              read_pending = -1;
              reader = R_DELAY;
            end
          end
        end
        R_DELAY: begin
          if (read_delay > 0) begin
            read_delay--;
          end else if (read_list.size() == 0) begin
            syn_if.ready = 1'b1;
            reader = R_IDLE;
          end else begin
            reader = R_READ;
          end
        end
        default: ;
      endcase
      if (reader == R_READ) begin
        if (read_pending >= 0) begin
          int want;
          want = exp_levels[read_seq][read_pending];
          if (int'($signed(syn_if.lvl_data)) != want) begin
            report($sformatf(
                   "MB %0d level address %0d: %0d, expected %0d",
                   exp_addr[read_seq],
                   read_pending,
                   $signed(
                       syn_if.lvl_data
                   ),
                   want
                   ));
          end
          read_pending = -1;
          if (read_list.size() == 0) begin
            syn_if.ready = 1'b1;
            reader = R_IDLE;
          end
        end
        if (reader == R_READ && read_list.size() != 0 && $urandom_range(
                99, 0
            ) >= cfg.reader_gap_pct) begin
          read_pending = read_list.pop_front();
          syn_if.lvl_addr = LevelAddrW'(read_pending);
        end
      end
    end
  end

  // an MB taken by the reader commits, unless its epoch has ended, and the
  // commit carries the model's QP of the MB
  always @(posedge clk) begin
    commit_if.valid <= 1'b0;
    if (rst_n && syn_if.valid && syn_if.ready) begin
      int seq;
      seq = syn_q.pop_front();
      if (!exp_stale[seq]) begin
        gv_commit_t report_of_commit;
        report_of_commit = '0;
        report_of_commit.rec = exp_syn[seq].rec;
        report_of_commit.kind = COMMIT_OK;
        report_of_commit.mb_kind = exp_syn[seq].kind;
        commit_if.valid  <= 1'b1;
        commit_if.commit <= report_of_commit;
        if (exp_addr[seq] != commit_next) begin
          report($sformatf("MB %0d committed, expected %0d", exp_addr[seq], commit_next));
        end
        nbr_store[exp_addr[seq]%pic_cols] = exp_nbr[seq];
        commit_next = exp_addr[seq] + 1;
        last_progress = cycle;
        cov_mbs++;
      end
    end
  end

  // sequences

  task automatic flush_now();
    int replay;
    replay = commit_next;
    s2_if.valid = 1'b0;
    flush_if.flush = 1'b1;
    epoch = epoch + 1'b1;
    flush_if.epoch = epoch;
    cov_flush++;
    if (dut.feed_busy) begin
      cov_flush_feeding++;
    end
    if (dut.i4_busy) begin
      cov_flush_i4++;
    end

    // the MB on offer to the reader stays there and is taken in the old epoch
    if (syn_if.valid && syn_q.size() != 0) begin
      int front;
      front = syn_q[0];
      exp_stale[front] = 1'b1;
      syn_q.delete();
      syn_q.push_back(front);
    end else begin
      syn_q.delete();
    end
    recq_q.delete();
    release_q.delete();

    // replay after a slice cap or as I_PCM
    if ($urandom_range(1, 0) == 0) begin
      slice_first = replay;
    end else begin
      pcm_replay = replay;
    end
    @(negedge clk);
    flush_if.flush = 1'b0;
  endtask

  // run the current picture to its last commit; returns early on a reset
  task automatic run_picture();
    int j;
    int gap;
    int flushed_at;
    bit stale_pending;
    gv_mb_rec_t rec;
    gv_s2_dec_t dec;
    longint start;

    make_picture();
    j = 0;
    gap = 0;
    stale_pending = 1'b0;
    flushed_at = -1;
    start = cycle;
    last_progress = cycle;
    while (commit_next < pic_mbs) begin
      if (s2_if.valid && s2_taken) begin
        s2_if.valid = 1'b0;
        gap = $urandom_range(cfg.s2_gap, 0);
      end

      // the reset waits for an Intra4x4 loop for a while
      if (cfg.reset_at > 0 && cycle - start >= cfg.reset_at &&
          (dut.i4_busy || cycle - start >= cfg.reset_at + 3000)) begin
        return;
      end

      // a replay needs one commit since the last flush, as in the writer
      if (commit_next < j && commit_next > flushed_at && $urandom_range(
              999, 0
          ) < cfg.flush_per_mille) begin
        flushed_at = commit_next;
        flush_now();
        j = commit_next;
        stale_pending = ($urandom_range(99, 0) < cfg.stale_pct);
        continue;
      end

      if (!s2_if.valid) begin
        if (gap > 0) begin
          gap--;
        end else if (stale_pending) begin
          make_stale(rec, dec);
          s2_if.rec = rec;
          s2_if.dec = dec;
          s2_if.valid = 1'b1;
          stale_pending = 1'b0;
          cov_stale++;
        end else if (j < pic_mbs && (j - pic_cols + 1 < commit_next ||
                                     j - pic_cols + 1 < slice_first) &&
                     (cfg.kind == PIC_IDR || fme_owner.size() < 2)) begin
          gen_mb(j, rec, dec);
          s2_if.rec   = rec;
          s2_if.dec   = dec;
          s2_if.valid = 1'b1;
          j++;
        end
      end

      if (cycle - last_progress > StallLimit) begin
        report($sformatf("no commit for %0d cycles, MB %0d of %0d", StallLimit, commit_next, pic_mbs
               ));
        $display("  unit state %0d, feed busy %0d, offer %0d, reader state %0d with %0d reads left",
                 dut.u_ctrl.state, dut.feed_busy, syn_if.valid, reader, read_list.size());
        finish_test();
      end
      @(negedge clk);
    end
    s2_if.valid = 1'b0;
  endtask

  task automatic do_reset(input int cycles);
    if (dut.i4_busy) begin
      cov_reset_i4++;
    end
    rst_n = 1'b0;
    s2_if.valid = 1'b0;
    flush_if.flush = 1'b0;
    repeat (cycles) @(negedge clk);
    syn_q.delete();
    recq_q.delete();
    release_q.delete();
    rst_n = 1'b1;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (!(idle && syn_q.size() == 0) && guard < StallLimit) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= StallLimit) begin
      report("unit not idle after the picture");
    end
  endtask

  function automatic void default_cfg(input pic_type_e kind);
    cfg.cols = $urandom_range(MaxCols, 4);
    cfg.rows = $urandom_range(MaxRows, 2);
    cfg.kind = kind;
    cfg.content = content_e'($urandom_range(3, 0));
    cfg.qp_low = 0;
    cfg.qp_high = 51;
    cfg.pcm_pct = 5;
    cfg.filler_pct = 8;
    cfg.skip_pct = 25;
    cfg.inter_pct = 45;
    cfg.i4_pct = 40;
    cfg.slice_at = -1;
    cfg.pred_noise = $urandom_range(12, 1);
    cfg.flush_per_mille = 0;
    cfg.stale_pct = 0;
    cfg.src_ready_pct = 70;
    cfg.recq_ready_pct = 80;
    cfg.reader_delay = 20;
    cfg.reader_gap_pct = 15;
    cfg.s2_gap = 8;
    cfg.reset_at = 0;
    cfg.qp_rows = '{default: -1};
    cfg.read_levels = 1'b1;
  endfunction

  function automatic void fast_cfg();
    cfg.src_ready_pct = 100;
    cfg.recq_ready_pct = 100;
    cfg.reader_delay = 0;
    cfg.reader_gap_pct = 0;
    cfg.s2_gap = 0;
    cfg.read_levels = 1'b0;
  endfunction

  function automatic void finish_test();
    errors += gv_chk_pkg::failures;
    $display(
        "MBs %0d: P_Skip %0d, P_L0 %0d, I16 %0d, I4 %0d, I_PCM %0d, converted %0d, fillers %0d",
        cov_mbs, cov_kind[MB_P_SKIP], cov_kind[MB_P_L0], cov_kind[MB_I16], cov_kind[MB_I4],
        cov_kind[MB_I_PCM], cov_converted, cov_filler);
    $display("I16 modes %0d %0d %0d %0d, chroma modes %0d %0d %0d %0d, all neighbours %0d",
             cov_i16_mode[0], cov_i16_mode[1], cov_i16_mode[2], cov_i16_mode[3], cov_chroma_mode[0],
             cov_chroma_mode[1], cov_chroma_mode[2], cov_chroma_mode[3], cov_plane_avail);
    $display(
        "flushes %0d (%0d during the residual path, %0d in the Intra4x4 loop), stale records %0d, QP wraps %0d",
        cov_flush, cov_flush_feeding, cov_flush_i4, cov_stale, cov_qp_wrap);
    $display("I4 modes %0d %0d %0d %0d %0d %0d %0d %0d %0d, predicted %0d, zero cbp MBs %0d",
             cov_i4_mode[0], cov_i4_mode[1], cov_i4_mode[2], cov_i4_mode[3], cov_i4_mode[4],
             cov_i4_mode[5], cov_i4_mode[6], cov_i4_mode[7], cov_i4_mode[8], cov_i4_prev,
             cov_i4_zero_cbp);
    $display(
        "I4 blocks without left %0d, above %0d, corner %0d; C available %0d, at the edge %0d, by slice %0d",
        cov_i4_no_left, cov_i4_no_above, cov_i4_no_corner, cov_i4_c_avail, cov_i4_c_edge,
        cov_i4_c_slice);
    $display("I4 A kinds P_Skip %0d P_L0 %0d I16 %0d I4 %0d I_PCM %0d, B kinds %0d %0d %0d %0d %0d",
             cov_i4_a_kind[MB_P_SKIP], cov_i4_a_kind[MB_P_L0], cov_i4_a_kind[MB_I16],
             cov_i4_a_kind[MB_I4], cov_i4_a_kind[MB_I_PCM], cov_i4_b_kind[MB_P_SKIP],
             cov_i4_b_kind[MB_P_L0], cov_i4_b_kind[MB_I16], cov_i4_b_kind[MB_I4],
             cov_i4_b_kind[MB_I_PCM]);
    $display("resets in the Intra4x4 loop %0d", cov_reset_i4);
    $display("longest MB from recq_begin to recq_end without stalls: %0d cycles", max_mb_cycles);
    $display("longest Intra4x4 MB from recq_begin to recq_end without stalls: %0d cycles",
             max_i4_cycles);
    $display("longest other MB from recq_begin to recq_end without stalls: %0d cycles",
             max_other_cycles);
    gv_tb_pkg::end_run(errors);
  endfunction

  initial begin
    longint start;
    int mbs;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    epoch = '0;
    seq_next = 0;
    fme_next_buf = 0;
    max_mb_cycles = 0;
    cov_kind = '{default: 0};
    cov_i16_mode = '{default: 0};
    cov_chroma_mode = '{default: 0};
    cov_converted = 0;
    cov_filler = 0;
    cov_flush = 0;
    cov_flush_feeding = 0;
    cov_flush_i4 = 0;
    cov_reset_i4 = 0;
    cov_stale = 0;
    cov_qp_wrap = 0;
    cov_plane_avail = 0;
    cov_i4_mode = '{default: 0};
    cov_i4_prev = 0;
    cov_i4_no_left = 0;
    cov_i4_no_above = 0;
    cov_i4_no_corner = 0;
    cov_i4_c_avail = 0;
    cov_i4_c_edge = 0;
    cov_i4_c_slice = 0;
    cov_i4_a_kind = '{default: 0};
    cov_i4_b_kind = '{default: 0};
    cov_i4_zero_cbp = 0;
    max_i4_cycles = 0;
    max_other_cycles = 0;
    cov_mbs = 0;
    flush_if.flush = 1'b0;
    flush_if.epoch = epoch;
    commit_if.valid = 1'b0;
    commit_if.commit = '0;
    s2_if.valid = 1'b0;
    s2_if.rec = '0;
    s2_if.dec = '0;
    pred_if.rd_data = '0;
    default_cfg(PIC_IDR);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // an MB in the first cycle after reset, then IDR and P pictures
    for (int pic = 0; pic < 4; pic++) begin
      default_cfg(PIC_IDR);
      run_picture();
      wait_idle();
    end
    for (int pic = 0; pic < 8; pic++) begin
      default_cfg(($urandom_range(3, 0) == 0) ? PIC_IDR : PIC_P);
      run_picture();
      wait_idle();
    end

    // Intra4x4 pictures, some with a slice that starts inside a row
    for (int pic = 0; pic < 6; pic++) begin
      default_cfg((pic < 3) ? PIC_IDR : PIC_P);
      cfg.i4_pct = 80;
      cfg.skip_pct = 15;
      cfg.inter_pct = 25;
      if (pic % 3 != 0) begin
        cfg.slice_at = $urandom_range(cfg.cols * 2 - 1, 1);
      end
      run_picture();
      wait_idle();
    end

    // QP 0 on checkered content and QP 51 on noise
    for (int pic = 0; pic < 6; pic++) begin
      default_cfg((pic % 2) ? PIC_P : PIC_IDR);
      cfg.content = (pic % 4 < 2) ? CONTENT_EXTREME : CONTENT_NOISE;
      cfg.qp_high = (pic % 4 < 2) ? 0 : 51;
      cfg.qp_low  = (pic % 4 < 2) ? 0 : 51;
      cfg.i4_pct  = (pic < 4) ? 40 : 100;
      run_picture();
      wait_idle();
    end

    // full-height P pictures, whose random row QPs wrap mb_qp_delta now and then
    for (int pic = 0; pic < 3; pic++) begin
      default_cfg(PIC_P);
      cfg.rows = MaxRows;
      run_picture();
      wait_idle();
    end

    // row QPs whose differences sit at both ends of the mb_qp_delta range
    for (int pic = 0; pic < 2; pic++) begin
      default_cfg(PIC_IDR);
      cfg.rows = 4;
      cfg.pcm_pct = 0;
      cfg.filler_pct = 0;
      cfg.qp_rows = (pic == 0) ? '{10, 36, 9, 35} : '{20, 45, 19, 44};
      run_picture();
      wait_idle();
    end

    // flushes with cap and I_PCM replays, and records of an old epoch
    for (int pic = 0; pic < 10; pic++) begin
      default_cfg(($urandom_range(2, 0) == 0) ? PIC_IDR : PIC_P);
      cfg.flush_per_mille = 6;
      cfg.stale_pct = 40;
      run_picture();
      wait_idle();
    end

    // resets in mid-picture, each followed by an MB in the first cycle after it
    for (int trial = 0; trial < 3; trial++) begin
      default_cfg(PIC_P);
      cfg.flush_per_mille = 3;
      cfg.i4_pct = 100;
      cfg.reset_at = $urandom_range(2000, 30);
      run_picture();
      do_reset($urandom_range(4, 1));
      default_cfg(PIC_IDR);
      cfg.i4_pct = (trial == 0) ? 0 : 100;
      cfg.pcm_pct = 0;
      cfg.filler_pct = 0;
      run_picture();
      wait_idle();
    end

    // throughput with every neighbour ready: Intra16x16, P_L0_16x16 and
    // Intra4x4 pictures
    max_mb_cycles = 0;
    max_i4_cycles = 0;
    max_other_cycles = 0;
    for (int kind = 0; kind < 3; kind++) begin
      default_cfg((kind == 1) ? PIC_P : PIC_IDR);
      fast_cfg();
      cfg.i4_pct = (kind == 2) ? 100 : 0;
      cfg.cols = MaxCols;
      cfg.rows = MaxRows;
      cfg.pcm_pct = 0;
      cfg.filler_pct = 0;
      cfg.skip_pct = 0;
      cfg.inter_pct = 100;
      start = cycle;
      mbs = cov_mbs;
      run_picture();
      wait_idle();
      $display("%s picture: %0d cycles per MB", (kind == 0) ? "IDR" : ((kind == 1) ? "P" : "I4"),
               (cycle - start) / (cov_mbs - mbs));
    end

    if (max_mb_cycles > BudgetCycles) begin
      report($sformatf("an MB took %0d cycles", max_mb_cycles));
    end
    finish_test();
  end

endmodule
