module gv_dbf_tile
  import gv_pkg::*;
  import gv_dbf_pkg::*;
(
    input  logic                     clk,
    input  logic                     shift,
    input  logic                     load_valid,
    input  logic [ PixRowW-1:0]      load_row,
    input  logic [AxiDataW-1:0]      load_data,
    input  logic                     top_valid,
    input  logic                     top_chroma,
    input  logic [         1:0]      top_row,
    input  logic [AxiDataW-1:0]      top_data,
    input  logic                     rd_valid,
    input  logic [         1:0]      rd_plane,
    input  logic                     rd_vertical,
    input  logic [         1:0]      rd_edge,
    input  logic [         3:0]      rd_line,
    output logic [         3:0][7:0] rd_p,
    output logic [         3:0][7:0] rd_q,
    input  logic                     wr_valid,
    input  logic [         1:0]      wr_plane,
    input  logic                     wr_vertical,
    input  logic [         1:0]      wr_edge,
    input  logic [         3:0]      wr_line,
    input  logic [         2:0][7:0] wr_p,
    input  logic [         2:0][7:0] wr_q,
    input  logic                     out_chroma,
    input  logic [         1:0]      out_region,
    input  logic [         3:0]      out_row,
    output logic [AxiDataW-1:0]      out_data
);

  localparam logic [1:0] PlaneLuma = 2'd0;
  localparam logic [1:0] PlaneCb = 2'd1;
  localparam logic [1:0] RegionTop = 2'd0;
  localparam logic [1:0] RegionLeft = 2'd1;
  localparam int LumaCur = 16;
  localparam int ChromaCur = 8;

  // left MB in the lower columns, current MB in the upper ones
  logic [7:0] luma[LumaRows][2*LumaCur];
  logic [7:0] luma_top[4][LumaCur];
  logic [7:0] cb[ChromaRows][2*ChromaCur];
  logic [7:0] cr[ChromaRows][2*ChromaCur];
  logic [7:0] cb_top[2][ChromaCur];
  logic [7:0] cr_top[2][ChromaCur];

  // sample positions across an edge, k counted away from the edge
  function automatic logic [4:0] luma_col(input logic [1:0] edge_index, input logic q_side,
                                          input logic [1:0] k);
    logic [4:0] edge_col;
    edge_col = {1'b1, edge_index, 2'b00};
    return q_side ? edge_col + 5'(k) : edge_col - 5'(k) - 5'd1;
  endfunction

  function automatic logic [3:0] luma_row(input logic [1:0] edge_index, input logic q_side,
                                          input logic [1:0] k);
    logic [3:0] edge_row;
    edge_row = {edge_index, 2'b00};
    return q_side ? edge_row + 4'(k) : edge_row - 4'(k) - 4'd1;
  endfunction

  function automatic logic [3:0] chroma_col(input logic edge_index, input logic q_side,
                                            input logic k);
    logic [3:0] edge_col;
    edge_col = {1'b1, edge_index, 2'b00};
    return q_side ? edge_col + 4'(k) : edge_col - 4'(k) - 4'd1;
  endfunction

  function automatic logic [2:0] chroma_row(input logic edge_index, input logic q_side,
                                            input logic k);
    logic [2:0] edge_row;
    edge_row = {edge_index, 2'b00};
    return q_side ? edge_row + 3'(k) : edge_row - 3'(k) - 3'd1;
  endfunction

  // line select
  logic [3:0][7:0] luma_p;
  logic [3:0][7:0] luma_q;
  logic [1:0][7:0] cb_p;
  logic [1:0][7:0] cb_q;
  logic [1:0][7:0] cr_p;
  logic [1:0][7:0] cr_q;
  logic [4:0] rd_col;
  logic [2:0] rd_chroma_line;

  assign rd_col = {1'b1, rd_line};
  assign rd_chroma_line = rd_line[2:0];

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      if (rd_vertical) begin
        luma_p[k] = luma[rd_line][luma_col(rd_edge, 1'b0, 2'(k))];
        luma_q[k] = luma[rd_line][luma_col(rd_edge, 1'b1, 2'(k))];
      end else begin
        if (rd_edge == 2'd0) begin
          luma_p[k] = luma_top[2'(3-k)][rd_line];
        end else begin
          luma_p[k] = luma[luma_row(rd_edge, 1'b0, 2'(k))][rd_col];
        end
        luma_q[k] = luma[luma_row(rd_edge, 1'b1, 2'(k))][rd_col];
      end
    end
    for (int unsigned k = 0; k < 2; k++) begin
      if (rd_vertical) begin
        cb_p[k] = cb[rd_chroma_line][chroma_col(rd_edge[0], 1'b0, 1'(k))];
        cb_q[k] = cb[rd_chroma_line][chroma_col(rd_edge[0], 1'b1, 1'(k))];
        cr_p[k] = cr[rd_chroma_line][chroma_col(rd_edge[0], 1'b0, 1'(k))];
        cr_q[k] = cr[rd_chroma_line][chroma_col(rd_edge[0], 1'b1, 1'(k))];
      end else begin
        if (!rd_edge[0]) begin
          cb_p[k] = cb_top[1'(1-k)][rd_chroma_line];
          cr_p[k] = cr_top[1'(1-k)][rd_chroma_line];
        end else begin
          cb_p[k] = cb[chroma_row(1'b1, 1'b0, 1'(k))][{1'b1, rd_chroma_line}];
          cr_p[k] = cr[chroma_row(1'b1, 1'b0, 1'(k))][{1'b1, rd_chroma_line}];
        end
        cb_q[k] = cb[chroma_row(rd_edge[0], 1'b1, 1'(k))][{1'b1, rd_chroma_line}];
        cr_q[k] = cr[chroma_row(rd_edge[0], 1'b1, 1'(k))][{1'b1, rd_chroma_line}];
      end
    end
  end

  // chroma lines fill the unused outer samples with p1 and q1
  always_ff @(posedge clk) begin
    if (rd_valid) begin
      case (rd_plane)
        PlaneLuma: begin
          rd_p <= luma_p;
          rd_q <= luma_q;
        end
        PlaneCb: begin
          rd_p <= {cb_p[1], cb_p[1], cb_p};
          rd_q <= {cb_q[1], cb_q[1], cb_q};
        end
        default: begin
          rd_p <= {cr_p[1], cr_p[1], cr_p};
          rd_q <= {cr_q[1], cr_q[1], cr_q};
        end
      endcase
    end
  end

  // sample updates
  always_ff @(posedge clk) begin
    if (shift) begin
      for (int r = 0; r < LumaRows; r++) begin
        for (int c = 0; c < LumaCur; c++) begin
          luma[r][c] <= luma[r][LumaCur+c];
        end
      end
      for (int r = 0; r < ChromaRows; r++) begin
        for (int c = 0; c < ChromaCur; c++) begin
          cb[r][c] <= cb[r][ChromaCur+c];
          cr[r][c] <= cr[r][ChromaCur+c];
        end
      end
    end

    if (load_valid) begin
      if (load_row < PixRowW'(LumaRows)) begin
        for (int c = 0; c < LumaCur; c++) begin
          luma[load_row[3:0]][LumaCur+c] <= load_data[8*c+:8];
        end
      end else begin
        for (int c = 0; c < ChromaCur; c++) begin
          cb[load_row[2:0]][ChromaCur+c] <= load_data[16*c+:8];
          cr[load_row[2:0]][ChromaCur+c] <= load_data[16*c+8+:8];
        end
      end
    end

    if (top_valid) begin
      if (!top_chroma) begin
        for (int c = 0; c < LumaCur; c++) begin
          luma_top[top_row][c] <= top_data[8*c+:8];
        end
      end else begin
        for (int c = 0; c < ChromaCur; c++) begin
          cb_top[top_row[0]][c] <= top_data[16*c+:8];
          cr_top[top_row[0]][c] <= top_data[16*c+8+:8];
        end
      end
    end

    if (wr_valid) begin
      case (wr_plane)
        PlaneLuma: begin
          for (int unsigned k = 0; k < 3; k++) begin
            if (wr_vertical) begin
              luma[wr_line][luma_col(wr_edge, 1'b0, 2'(k))] <= wr_p[k];
              luma[wr_line][luma_col(wr_edge, 1'b1, 2'(k))] <= wr_q[k];
            end else begin
              if (wr_edge == 2'd0) begin
                luma_top[2'(3-k)][wr_line] <= wr_p[k];
              end else begin
                luma[luma_row(wr_edge, 1'b0, 2'(k))][{1'b1, wr_line}] <= wr_p[k];
              end
              luma[luma_row(wr_edge, 1'b1, 2'(k))][{1'b1, wr_line}] <= wr_q[k];
            end
          end
        end
        PlaneCb: begin
          if (wr_vertical) begin
            cb[wr_line[2:0]][chroma_col(wr_edge[0], 1'b0, 1'b0)] <= wr_p[0];
            cb[wr_line[2:0]][chroma_col(wr_edge[0], 1'b1, 1'b0)] <= wr_q[0];
          end else begin
            if (!wr_edge[0]) begin
              cb_top[1][wr_line[2:0]] <= wr_p[0];
            end else begin
              cb[3][{1'b1, wr_line[2:0]}] <= wr_p[0];
            end
            cb[chroma_row(wr_edge[0], 1'b1, 1'b0)][{1'b1, wr_line[2:0]}] <= wr_q[0];
          end
        end
        default: begin
          if (wr_vertical) begin
            cr[wr_line[2:0]][chroma_col(wr_edge[0], 1'b0, 1'b0)] <= wr_p[0];
            cr[wr_line[2:0]][chroma_col(wr_edge[0], 1'b1, 1'b0)] <= wr_q[0];
          end else begin
            if (!wr_edge[0]) begin
              cr_top[1][wr_line[2:0]] <= wr_p[0];
            end else begin
              cr[3][{1'b1, wr_line[2:0]}] <= wr_p[0];
            end
            cr[chroma_row(wr_edge[0], 1'b1, 1'b0)][{1'b1, wr_line[2:0]}] <= wr_q[0];
          end
        end
      endcase
    end
  end

  // output rows, chroma interleaved as in memory
  always_comb begin
    out_data = '0;
    if (!out_chroma) begin
      for (int c = 0; c < LumaCur; c++) begin
        case (out_region)
          RegionTop: out_data[8*c+:8] = luma_top[out_row[1:0]][c];
          RegionLeft: out_data[8*c+:8] = luma[out_row][c];
          default: out_data[8*c+:8] = luma[out_row][LumaCur+c];
        endcase
      end
    end else begin
      for (int c = 0; c < ChromaCur; c++) begin
        case (out_region)
          RegionTop: begin
            out_data[16*c+:8]   = cb_top[out_row[0]][c];
            out_data[16*c+8+:8] = cr_top[out_row[0]][c];
          end
          RegionLeft: begin
            out_data[16*c+:8]   = cb[out_row[2:0]][c];
            out_data[16*c+8+:8] = cr[out_row[2:0]][c];
          end
          default: begin
            out_data[16*c+:8]   = cb[out_row[2:0]][ChromaCur+c];
            out_data[16*c+8+:8] = cr[out_row[2:0]][ChromaCur+c];
          end
        endcase
      end
    end
  end

endmodule
