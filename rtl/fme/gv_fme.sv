module gv_fme
  import gv_pkg::*;
  import gv_ime_pkg::*;
  import gv_fme_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
           gv_mb_if.dst          mb_in,
    // only the vector of the integer result is refined, its costs are SAD based
    /* verilator lint_off UNUSEDSIGNAL */
    input  gv_ime_res_t          ime_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gv_fme_ctx_t          ctx_in,
           gv_mb_if.src          mb_out,
    output gv_fme_res_t          res_out,
    input  logic                 dec_valid,
    input  gv_fme_dec_t          dec,
           gv_win_rd_if.client   win,
           gv_win_crd_if.client  cwin,
           gv_src_rd_if.client   src,
           gv_fme_pred_if.buffer pred,
           gv_flush_if.dst       flush,
    output logic                 idle
);

  localparam int unsigned PassIdxW = 4;
  localparam int unsigned HalfPasses = 10;
  localparam int unsigned QuarterPasses = 8;
  localparam int unsigned PendW = 3;
  localparam int unsigned OwedW = 3;

  typedef enum logic [3:0] {
    S_IDLE,
    S_WAIT,
    S_SRC,
    S_PASS1,
    S_WAIT1,
    S_PASS2,
    S_WAIT2,
    S_FINAL,
    S_WAIT3,
    S_CHROMA0,
    S_CHROMA1,
    S_DONE
  } state_e;

  // neighbour offsets in raster order
  function automatic logic signed [MvW-1:0] offset_x(input logic [2:0] index);
    unique case (index)
      3'd0, 3'd3, 3'd5: return -MvW'(1);
      3'd1, 3'd6: return '0;
      default: return MvW'(1);
    endcase
  endfunction

  function automatic logic signed [MvW-1:0] offset_y(input logic [2:0] index);
    unique case (index)
      3'd0, 3'd1, 3'd2: return -MvW'(1);
      3'd3, 3'd4: return '0;
      default: return MvW'(1);
    endcase
  endfunction

  state_e state;
  logic   out_valid;
  logic   result_push;
  logic   clear;
  logic   in_fire;
  logic   out_fire;
  logic   bypass_in;

  assign clear = flush.flush;
  assign in_fire = mb_in.valid && mb_in.ready;
  assign out_fire = mb_out.valid && mb_out.ready;
  assign mb_in.ready = rst_n && (state == S_IDLE) && !flush.flush;
  assign bypass_in = (mb_in.rec.pic_type != PIC_P) && (mb_in.rec.pic_type != PIC_P_SKIP);

  // MB in the unit
  gv_mb_rec_t rec;
  logic signed [MvW-1:0] ime_x;
  logic signed [MvW-1:0] ime_y;
  gv_fme_ctx_t ctx;
  logic refine;
  logic forced_skip;
  logic forced;
  logic needs_left;

  always_ff @(posedge clk) begin
    if (in_fire) begin
      rec   <= mb_in.rec;
      ime_x <= ime_in.mv_x;
      ime_y <= ime_in.mv_y;
      ctx   <= ctx_in;
    end
  end

  assign forced_skip = rec.filler || (rec.pic_type == PIC_P_SKIP);
  assign forced = forced_skip || rec.still;
  assign refine = !forced;
  assign needs_left = (rec.mb_x != '0) && (rec.mb_addr != rec.slice_first_mb);

  // left neighbour and decisions still owed
  gv_fme_dec_t left;
  logic [OwedW-1:0] owed;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      left <= '0;
      owed <= '0;
    end else begin
      if (dec_valid) begin
        left <= dec;
      end
      owed <= owed + OwedW'(out_fire) - OwedW'(dec_valid);
    end
  end

  // prediction buffers
  logic [1:0] free_bufs;
  logic next_buf;
  logic cur_buf;
  logic start;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      free_bufs <= 2'd2;
      next_buf  <= 1'b0;
    end else begin
      free_bufs <= free_bufs - 2'(start) + 2'(pred.release_buf);
      if (start) begin
        next_buf <= !next_buf;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cur_buf <= next_buf;
    end
  end

  assign start = (state == S_WAIT) && (free_bufs != '0)
      && (!needs_left || (!out_valid && (owed == '0) && !dec_valid));

  // predictor and P_Skip vector
  gv_ime_nbr_t left_nbr;
  logic signed [MvW-1:0] mvp_x;
  logic signed [MvW-1:0] mvp_y;
  logic signed [MvW-1:0] skip_x;
  logic signed [MvW-1:0] skip_y;

  assign left_nbr = gv_ime_nbr_t'{needs_left, left.inter, left.mv_x, left.mv_y};

  gv_fme_mvp u_mvp (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .left       (left_nbr),
      .above      (ctx.above),
      .above_right(ctx.above_right),
      .above_left (ctx.above_left),
      .mvp_x      (mvp_x),
      .mvp_y      (mvp_y),
      .skip_x     (skip_x),
      .skip_y     (skip_y)
  );

  // source rows
  logic [15:0][15:0][7:0] src_pels;
  logic [2:0] src_count;
  logic src_rsp_q;
  logic [1:0] src_group_q;

  assign src.req_valid = rst_n && (state == S_SRC) && (src_count < 3'd4);
  assign src.req_group = src_count[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      src_rsp_q <= 1'b0;
    end else begin
      src_rsp_q <= src.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    src_group_q <= src_count[1:0];
    if (src_rsp_q) begin
      for (int r = 0; r < 4; r++) begin
        src_pels[{src_group_q, 2'(r)}] <= src.rsp_pixels[r];
      end
    end
  end

  // luma passes
  logic pass_valid;
  logic pass_ready;
  gv_fme_pass_t pass;
  logic pass_fire;
  logic [PassIdxW-1:0] pass_index;
  logic signed [MvW-1:0] centre_x;
  logic signed [MvW-1:0] centre_y;
  logic signed [MvW-1:0] best_x;
  logic signed [MvW-1:0] best_y;
  logic [FmeCostW-1:0] best_cost;
  logic best_set;
  logic signed [MvW-1:0] chosen_x;
  logic signed [MvW-1:0] chosen_y;
  logic [PendW-1:0] pending;

  assign pass_fire = pass_valid && pass_ready;

  always_comb begin
    pass_valid = 1'b0;
    pass = '0;
    unique case (state)
      S_PASS1: begin
        pass_valid = 1'b1;
        if (pass_index == '0) begin
          pass = gv_fme_pass_t'{PASS_SKIP, skip_x, skip_y};
        end else if (pass_index == PassIdxW'(1)) begin
          pass = gv_fme_pass_t'{PASS_CAND, centre_x, centre_y};
        end else begin
          pass.kind = PASS_CAND;
          pass.mv_x = centre_x + (offset_x(3'(pass_index - PassIdxW'(2))) <<< 1);
          pass.mv_y = centre_y + (offset_y(3'(pass_index - PassIdxW'(2))) <<< 1);
        end
      end
      S_PASS2: begin
        pass_valid = 1'b1;
        pass.kind  = PASS_CAND;
        pass.mv_x  = centre_x + offset_x(3'(pass_index));
        pass.mv_y  = centre_y + offset_y(3'(pass_index));
      end
      S_FINAL: begin
        pass_valid = 1'b1;
        pass = gv_fme_pass_t'{PASS_FINAL, chosen_x, chosen_y};
      end
      default: ;
    endcase
  end

  gv_fme_pass_t row_pass;
  logic row_valid;
  ref_row_t row_pels;
  logic [RowIdxW-1:0] row_index;

  gv_fme_fetch u_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .pass_valid(pass_valid),
      .pass_ready(pass_ready),
      .pass_in   (pass),
      .win       (win),
      .row_valid (row_valid),
      .row_pels  (row_pels),
      .row_pass  (row_pass),
      .row_index (row_index)
  );

  logic pred_valid;
  pel_row_t pred_pels;
  gv_fme_pass_t pred_pass;
  logic [3:0] pred_row;

  gv_fme_interp u_interp (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (row_valid),
      .in_pels  (row_pels),
      .in_pass  (row_pass),
      .in_index (row_index),
      .out_valid(pred_valid),
      .out_pels (pred_pels),
      .out_pass (pred_pass),
      .out_row  (pred_row)
  );

  logic satd_valid;
  gv_fme_pass_t satd_pass;
  logic [SatdW-1:0] satd;

  gv_fme_satd u_satd (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .src_pels (src_pels),
      .in_valid (pred_valid),
      .in_pels  (pred_pels),
      .in_pass  (pred_pass),
      .in_row   (pred_row),
      .out_valid(satd_valid),
      .out_pass (satd_pass),
      .out_satd (satd)
  );

  logic cost_valid;
  gv_fme_pass_t cost_pass;
  logic [SatdW-1:0] cost_satd;
  logic [FmeCostW-1:0] cost;

  gv_fme_mvcost u_mvcost (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (satd_valid),
      .in_pass  (satd_pass),
      .in_satd  (satd),
      .mvp_x    (mvp_x),
      .mvp_y    (mvp_y),
      .lambda   (lambda_of(rec.qp)),
      .out_valid(cost_valid),
      .out_pass (cost_pass),
      .out_satd (cost_satd),
      .out_cost (cost)
  );

  // comparison, strictly lower replaces
  logic [SatdW-1:0] skip_satd;
  logic [SatdW-1:0] final_satd;
  logic [FmeCostW-1:0] final_cost;

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      best_set <= 1'b0;
    end else if (cost_valid && (cost_pass.kind == PASS_CAND)
        && (!best_set || (cost < best_cost))) begin
      best_set <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cost_valid) begin
      unique case (cost_pass.kind)
        PASS_SKIP: skip_satd <= cost_satd;
        PASS_CAND: begin
          if (!best_set || (cost < best_cost)) begin
            best_x    <= cost_pass.mv_x;
            best_y    <= cost_pass.mv_y;
            best_cost <= cost;
          end
        end
        default: begin
          final_satd <= cost_satd;
          final_cost <= cost;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending <= '0;
    end else begin
      pending <= pending + PendW'(pass_fire) - PendW'(cost_valid);
    end
  end

  // chroma
  logic chroma_start;
  logic chroma_busy;
  logic chroma_done;
  logic chroma_wr_valid;
  logic [2:0] chroma_wr_row;
  pel_row_t chroma_wr_pels;

  gv_fme_chroma u_chroma (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .start   (chroma_start),
      .mv_x    ((state == S_CHROMA0) ? chosen_x : skip_x),
      .mv_y    ((state == S_CHROMA0) ? chosen_y : skip_y),
      .cwin    (cwin),
      .wr_valid(chroma_wr_valid),
      .wr_row  (chroma_wr_row),
      .wr_pels (chroma_wr_pels),
      .done    (chroma_done)
  );

  assign chroma_start = ((state == S_CHROMA0) || (state == S_CHROMA1)) && !chroma_busy;

  // prediction RAM
  logic ram_we;
  logic [PredAddrW-1:0] ram_waddr;
  logic [127:0] ram_wdata;

  always_comb begin
    ram_we = 1'b0;
    ram_waddr = {cur_buf, PredWordW'(0)};
    ram_wdata = pred_pels;
    if (pred_valid && (pred_pass.kind != PASS_CAND)) begin
      ram_we = 1'b1;
      ram_waddr = {
        cur_buf,
        (pred_pass.kind == PASS_SKIP) ? PredWordW'(WordSkipLuma + pred_row)
                                      : PredWordW'(WordLuma + pred_row)
      };
    end else if (chroma_wr_valid) begin
      ram_we = 1'b1;
      ram_wdata = chroma_wr_pels;
      ram_waddr = {
        cur_buf,
        (state == S_CHROMA1) ? PredWordW'(WordSkipChroma + chroma_wr_row)
                             : PredWordW'(WordChroma + chroma_wr_row)
      };
    end
  end

  gv_ram_1r1w #(
      .Width(128),
      .Depth(PredDepth)
  ) u_pred_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (pred.rd_valid),
      .raddr({pred.rd_buf, pred.rd_word}),
      .rdata(pred.rd_data)
  );

  // sequence
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state       <= S_IDLE;
      src_count   <= '0;
      pass_index  <= '0;
      chroma_busy <= 1'b0;
    end else begin
      unique case (state)
        S_IDLE: begin
          if (in_fire && (mb_in.rec.epoch == flush.epoch)) begin
            state <= bypass_in ? S_DONE : S_WAIT;
          end
        end
        S_WAIT: begin
          if (start) begin
            state     <= S_SRC;
            src_count <= '0;
          end
        end
        S_SRC: begin
          if (src_count < 3'd4) begin
            src_count <= src_count + 1'b1;
          end else begin
            state      <= S_PASS1;
            pass_index <= '0;
          end
        end
        S_PASS1: begin
          if (pass_fire) begin
            pass_index <= pass_index + 1'b1;
            if (!refine || (pass_index == PassIdxW'(HalfPasses - 1))) begin
              state <= S_WAIT1;
            end
          end
        end
        S_WAIT1: begin
          if (pending == '0) begin
            state      <= refine ? S_PASS2 : S_FINAL;
            pass_index <= '0;
          end
        end
        S_PASS2: begin
          if (pass_fire) begin
            pass_index <= pass_index + 1'b1;
            if (pass_index == PassIdxW'(QuarterPasses - 1)) begin
              state <= S_WAIT2;
            end
          end
        end
        S_WAIT2: begin
          if (pending == '0) begin
            state <= S_FINAL;
          end
        end
        S_FINAL: begin
          if (pass_fire) begin
            state <= S_WAIT3;
          end
        end
        S_WAIT3: begin
          if (pending == '0) begin
            state <= S_CHROMA0;
          end
        end
        S_CHROMA0, S_CHROMA1: begin
          if (chroma_start) begin
            chroma_busy <= 1'b1;
          end
          if (chroma_done) begin
            chroma_busy <= 1'b0;
            state <= (state == S_CHROMA0) ? S_CHROMA1 : S_DONE;
          end
        end
        default: begin
          if (result_push) begin
            state <= S_IDLE;
          end
        end
      endcase
    end
  end

  // centre of each stage and the chosen vector
  always_ff @(posedge clk) begin
    if (state == S_SRC) begin
      centre_x <= ime_x;
      centre_y <= ime_y;
    end else if ((state == S_WAIT1) && (pending == '0)) begin
      centre_x <= best_x;
      centre_y <= best_y;
    end
  end

  always_comb begin
    if (refine) begin
      chosen_x = best_x;
      chosen_y = best_y;
    end else if (forced_skip) begin
      chosen_x = skip_x;
      chosen_y = skip_y;
    end else begin
      chosen_x = '0;
      chosen_y = '0;
    end
  end

  // output register
  logic bypass;

  assign mb_out.valid = rst_n && out_valid;
  assign result_push = (state == S_DONE) && (!out_valid || mb_out.ready);

  assign bypass = (rec.pic_type != PIC_P) && (rec.pic_type != PIC_P_SKIP);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (result_push) begin
      out_valid <= 1'b1;
    end else if (mb_out.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (result_push) begin
      mb_out.rec <= rec;
      res_out    <= '0;
      if (!bypass) begin
        res_out.inter <= 1'b1;
        res_out.forced <= forced;
        res_out.forced_kind <= (forced_skip || ((skip_x == '0) && (skip_y == '0)))
                               ? MB_P_SKIP : MB_P_L0;
        res_out.buf_id <= cur_buf;
        res_out.mv_x <= chosen_x;
        res_out.mv_y <= chosen_y;
        res_out.satd <= final_satd;
        res_out.cost <= final_cost;
        res_out.mvp_x <= mvp_x;
        res_out.mvp_y <= mvp_y;
        res_out.skip_mv_x <= skip_x;
        res_out.skip_mv_y <= skip_y;
        res_out.skip_cost <= skip_satd;
      end
    end
  end

  assign idle = (state == S_IDLE) && !out_valid;

endmodule
