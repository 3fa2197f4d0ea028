module gv_dbf
  import gv_pkg::*;
  import gv_dbf_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           gv_pic_if.dst    pic,
           gv_dbf_in_if.dst mb,
           gv_wr_if.client  wr,
    output logic            pic_done,
    output logic            pic_err,
    output logic            idle
);

  localparam int unsigned IssueCountW = 8;
  localparam int unsigned FilterLines = 192;
  localparam int unsigned FilterDrain = 5;
  localparam int unsigned SetupSteps = MbRowsW;
  localparam logic [LoadCountW-1:0] LoadLast = LoadCountW'(PixRows);
  localparam logic [1:0] PlaneLuma = 2'd0;
  localparam logic [1:0] PlaneCb = 2'd1;
  localparam logic [1:0] PlaneCr = 2'd2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_WAIT,
    ST_LOAD,
    ST_FILTER,
    ST_OUT,
    ST_DRAIN
  } state_e;

  state_e state;
  logic done_pulse;
  logic err_pulse;
  seg_e seg;
  logic seg_primed;
  logic seg_started;

  // picture geometry and addresses
  logic [MbXW-1:0] last_col;
  logic [MbYW-1:0] last_row;
  logic [StrideW-1:0] stride;
  logic [AddrW-1:0] luma_row_addr;
  logic [AddrW-1:0] luma_top_addr;
  logic [AddrW-1:0] chroma_row_addr;
  logic [AddrW-1:0] chroma_top_addr;
  logic [$clog2(SetupSteps+1)-1:0] setup_count;

  // current MB
  // the I_PCM flag of the record is read by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  gv_dbf_mb_t cur;
  // verilator lint_on UNUSEDSIGNAL
  gv_dbf_edge_t left_info;
  gv_dbf_edge_t top_info;
  gv_dbf_edge_t cur_info;
  logic cur_has_top;
  logic cur_first_col;
  logic cur_last_col;
  logic cur_last_row;
  logic [LoadCountW-1:0] load_count;
  logic [IssueCountW-1:0] issue_count;

  // writes
  logic out_chroma;
  logic [1:0] out_region;
  logic [3:0] tile_row;
  logic [AxiDataW-1:0] out_data;
  logic stage_line_we;
  logic stage_line_chroma;
  logic [LumaLineAddrW-1:0] stage_luma_addr;
  logic [ChromaLineAddrW-1:0] stage_chroma_addr;
  logic [AxiDataW-1:0] stage_data;
  logic pipe_empty;
  logic wr_error;

  assign cur_has_top = (cur.mb_y != '0);
  assign cur_first_col = (cur.mb_x == '0);
  assign cur_last_col = (cur.mb_x == last_col);
  assign cur_last_row = (cur.mb_y == last_row);

  assign cur_info.intra = cur.intra;
  assign cur_info.qp = cur.qp;
  assign cur_info.nz = cur.nz[15:12];
  assign cur_info.mv_x = cur.mv_x;
  assign cur_info.mv_y = cur.mv_y;

  // segment order of the output phase
  function automatic logic seg_enabled(input seg_e s, input logic has_top, input logic first_col,
                                       input logic last_col_flag);
    logic enabled;
    case (s)
      SEG_TOP_LUMA, SEG_TOP_CHROMA: enabled = has_top;
      SEG_LEFT_LUMA, SEG_LEFT_CHROMA, SEG_LINE_LEFT: enabled = !first_col;
      SEG_CUR_LUMA, SEG_CUR_CHROMA, SEG_LINE_CUR: enabled = last_col_flag;
      default: enabled = 1'b1;
    endcase
    return enabled;
  endfunction

  function automatic seg_e seg_after(input seg_e s, input logic has_top, input logic first_col,
                                     input logic last_col_flag);
    seg_e next;
    next = SEG_EDGE;
    for (int i = int'(SEG_EDGE); i > int'(s); i--) begin
      if (seg_enabled(seg_e'(i), has_top, first_col, last_col_flag)) begin
        next = seg_e'(i);
      end
    end
    return next;
  endfunction

  // control
  logic mb_start;
  logic filter_done;
  logic out_seg_done;
  logic edge_write;

  // registers clear only at the first edge of reset, so their outputs are gated
  assign pic.ready = rst_n && (state == ST_IDLE);
  assign pic_done = rst_n && done_pulse;
  assign pic_err = rst_n && err_pulse;
  assign mb_start = (state == ST_WAIT) && mb.valid;
  assign filter_done = (issue_count == IssueCountW'(FilterLines + FilterDrain - 1));
  assign edge_write = (state == ST_OUT) && (seg == SEG_EDGE) && seg_started;
  assign idle = (state == ST_IDLE) && pipe_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      seg <= SEG_TOP_LUMA;
      seg_primed <= 1'b0;
      seg_started <= 1'b0;
      load_count <= '0;
      issue_count <= '0;
      setup_count <= '0;
      done_pulse <= 1'b0;
      err_pulse <= 1'b0;
      wr_error <= 1'b0;
    end else begin
      done_pulse <= 1'b0;
      err_pulse  <= 1'b0;
      if (wr.bvalid && wr.berr) begin
        wr_error <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (pic.valid) begin
            state <= ST_SETUP;
            setup_count <= '0;
            wr_error <= 1'b0;
          end
        end

        ST_SETUP: begin
          setup_count <= setup_count + 1'b1;
          if (setup_count == ($clog2(SetupSteps + 1))'(SetupSteps)) begin
            state <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (mb.valid) begin
            state <= ST_LOAD;
            load_count <= '0;
          end
        end

        ST_LOAD: begin
          load_count <= load_count + 1'b1;
          if (load_count == LoadLast) begin
            state <= ST_FILTER;
            issue_count <= '0;
          end
        end

        ST_FILTER: begin
          issue_count <= issue_count + 1'b1;
          if (filter_done) begin
            state <= ST_OUT;
            seg <= seg_enabled(
                SEG_TOP_LUMA, cur_has_top, cur_first_col, cur_last_col
            ) ? SEG_TOP_LUMA : seg_after(
                SEG_TOP_LUMA, cur_has_top, cur_first_col, cur_last_col
            );
            seg_primed <= 1'b0;
            seg_started <= 1'b0;
          end
        end

        // a segment spends one cycle on its start address and one on loading it
        ST_OUT: begin
          if (!seg_primed) begin
            seg_primed <= 1'b1;
          end else if (!seg_started) begin
            seg_started <= 1'b1;
          end else if (out_seg_done) begin
            seg_primed  <= 1'b0;
            seg_started <= 1'b0;
            if (seg == SEG_EDGE) begin
              state <= (cur_last_col && cur_last_row) ? ST_DRAIN : ST_WAIT;
            end else begin
              seg <= seg_after(seg, cur_has_top, cur_first_col, cur_last_col);
            end
          end
        end

        ST_DRAIN: begin
          if (pipe_empty) begin
            state <= ST_IDLE;
            done_pulse <= 1'b1;
            err_pulse <= wr_error || (wr.bvalid && wr.berr);
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  gv_dbf_geom u_geom (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept         (pic.valid && pic.ready),
      .mb_cols        (pic.pic.mb_cols),
      .mb_rows        (pic.pic.mb_rows),
      .recon_base     (pic.pic.recon_base),
      .recon_stride   (pic.pic.recon_stride),
      .setup_active   (state == ST_SETUP),
      .setup_count    (setup_count),
      .row_advance    (mb_start && (mb.rec.mb_x == '0) && (mb.rec.mb_y != '0)),
      .last_col       (last_col),
      .last_row       (last_row),
      .stride         (stride),
      .luma_row_addr  (luma_row_addr),
      .luma_top_addr  (luma_top_addr),
      .chroma_row_addr(chroma_row_addr),
      .chroma_top_addr(chroma_top_addr)
  );

  // MB record and neighbour data
  always_ff @(posedge clk) begin
    if (mb_start) begin
      cur <= mb.rec;
    end
    if (edge_write) begin
      left_info.intra <= cur.intra;
      left_info.qp <= cur.qp;
      left_info.nz <= {cur.nz[15], cur.nz[11], cur.nz[7], cur.nz[3]};
      left_info.mv_x <= cur.mv_x;
      left_info.mv_y <= cur.mv_y;
    end
  end

  // sample loads, line buffer and edge row reads
  logic load_phase;
  logic top_valid;
  logic top_chroma;
  logic [1:0] top_row;
  logic [AxiDataW-1:0] top_data;

  assign load_phase = (state == ST_LOAD);
  assign mb.pix_re  = rst_n && load_phase && (load_count < LoadCountW'(PixRows));
  assign mb.pix_row = PixRowW'(load_count);
  assign mb.ready   = rst_n && load_phase && (load_count == LoadLast);

  gv_dbf_lines u_lines (
      .clk        (clk),
      .load_phase (load_phase),
      .load_count (load_count),
      .has_top    (cur_has_top),
      .mb_x       (cur.mb_x),
      .edge_write (edge_write),
      .cur_info   (cur_info),
      .line_we    (stage_line_we),
      .line_chroma(stage_line_chroma),
      .luma_addr  (stage_luma_addr),
      .chroma_addr(stage_chroma_addr),
      .line_data  (stage_data),
      .top_valid  (top_valid),
      .top_chroma (top_chroma),
      .top_row    (top_row),
      .top_data   (top_data),
      .top_info   (top_info)
  );

  // boundary strength and QP
  logic [3:0][3:0][BsW-1:0] bs_vertical;
  logic [3:0][3:0][BsW-1:0] bs_horizontal;
  logic [QpW-1:0] luma_inner;
  logic [QpW-1:0] luma_left;
  logic [QpW-1:0] luma_top;
  logic [QpW-1:0] chroma_inner;
  logic [QpW-1:0] chroma_left;
  logic [QpW-1:0] chroma_top;

  gv_dbf_bs u_bs (
      .clk          (clk),
      .load         (load_phase && (load_count == LoadLast)),
      .cur_intra    (cur.intra),
      .cur_qp       (cur.qp),
      .cur_nz       (cur.nz),
      .cur_mv_x     (cur.mv_x),
      .cur_mv_y     (cur.mv_y),
      .left_avail   (cur.left_avail),
      .top_avail    (cur.top_avail),
      .left         (left_info),
      .top          (top_info),
      .bs_vertical  (bs_vertical),
      .bs_horizontal(bs_horizontal),
      .luma_inner   (luma_inner),
      .luma_left    (luma_left),
      .luma_top     (luma_top),
      .chroma_inner (chroma_inner),
      .chroma_left  (chroma_left),
      .chroma_top   (chroma_top)
  );

  // line schedule: luma vertical, luma horizontal, then Cb and Cr each vertical then horizontal
  typedef struct packed {
    logic [1:0]     plane;
    logic           vertical;
    logic [1:0]     edge_index;
    logic [3:0]     line;
    logic [BsW-1:0] bs;
    logic [QpW-1:0] index;
  } line_t;

  logic issue_valid;
  line_t issue;
  logic line_valid;
  line_t line_pipe[4:1];

  assign issue_valid = (state == ST_FILTER) && (issue_count < IssueCountW'(FilterLines));

  always_comb begin
    issue = '0;
    if (issue_count[7:6] == 2'd0 || issue_count[7:6] == 2'd1) begin
      issue.plane = PlaneLuma;
      issue.vertical = (issue_count[7:6] == 2'd0);
      issue.edge_index = issue_count[5:4];
      issue.line = issue_count[3:0];
      issue.bs = issue.vertical ? bs_vertical[issue.edge_index][issue.line[3:2]]
          : bs_horizontal[issue.edge_index][issue.line[3:2]];
      if (issue.edge_index != 2'd0) begin
        issue.index = luma_inner;
      end else begin
        issue.index = issue.vertical ? luma_left : luma_top;
      end
    end else begin
      issue.plane = issue_count[5] ? PlaneCr : PlaneCb;
      issue.vertical = !issue_count[4];
      issue.edge_index = {1'b0, issue_count[3]};
      issue.line = {1'b0, issue_count[2:0]};
      issue.bs = issue.vertical ? bs_vertical[{issue_count[3], 1'b0}][issue_count[2:1]]
          : bs_horizontal[{issue_count[3], 1'b0}][issue_count[2:1]];
      if (issue_count[3]) begin
        issue.index = chroma_inner;
      end else begin
        issue.index = issue.vertical ? chroma_left : chroma_top;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else begin
      line_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    line_pipe[1] <= issue;
    for (int s = 2; s <= 4; s++) begin
      line_pipe[s] <= line_pipe[s-1];
    end
  end

  // tile and edge filter
  logic [3:0][7:0] line_p;
  logic [3:0][7:0] line_q;
  logic filtered_valid;
  logic [2:0][7:0] filtered_p;
  logic [2:0][7:0] filtered_q;

  gv_dbf_tile u_tile (
      .clk        (clk),
      .shift      (mb_start),
      .load_valid (load_phase && (load_count != '0)),
      .load_row   (PixRowW'(load_count - 1'b1)),
      .load_data  (mb.pix_data),
      .top_valid  (top_valid),
      .top_chroma (top_chroma),
      .top_row    (top_row),
      .top_data   (top_data),
      .rd_valid   (issue_valid),
      .rd_plane   (issue.plane),
      .rd_vertical(issue.vertical),
      .rd_edge    (issue.edge_index),
      .rd_line    (issue.line),
      .rd_p       (line_p),
      .rd_q       (line_q),
      .wr_valid   (filtered_valid),
      .wr_plane   (line_pipe[4].plane),
      .wr_vertical(line_pipe[4].vertical),
      .wr_edge    (line_pipe[4].edge_index),
      .wr_line    (line_pipe[4].line),
      .wr_p       (filtered_p),
      .wr_q       (filtered_q),
      .out_chroma (out_chroma),
      .out_region (out_region),
      .out_row    (tile_row),
      .out_data   (out_data)
  );

  gv_dbf_edge u_edge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (line_valid),
      .in_chroma(line_pipe[1].plane != PlaneLuma),
      .in_bs    (line_pipe[1].bs),
      .in_index (line_pipe[1].index),
      .in_p     (line_p),
      .in_q     (line_q),
      .out_valid(filtered_valid),
      .out_p    (filtered_p),
      .out_q    (filtered_q)
  );

  // output rows and writes
  gv_dbf_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .active           (state == ST_OUT),
      .seg              (seg),
      .seg_started      (seg_started),
      .mb_x             (cur.mb_x),
      .last_row         (cur_last_row),
      .stride           (stride),
      .luma_row_addr    (luma_row_addr),
      .luma_top_addr    (luma_top_addr),
      .chroma_row_addr  (chroma_row_addr),
      .chroma_top_addr  (chroma_top_addr),
      .out_data         (out_data),
      .out_chroma       (out_chroma),
      .out_region       (out_region),
      .tile_row         (tile_row),
      .seg_done         (out_seg_done),
      .stage_line_we    (stage_line_we),
      .stage_line_chroma(stage_line_chroma),
      .stage_luma_addr  (stage_luma_addr),
      .stage_chroma_addr(stage_chroma_addr),
      .stage_data       (stage_data),
      .empty            (pipe_empty),
      .wr               (wr)
  );

endmodule
