module gv_pre_mmap
  import gv_pkg::*;
  import gv_pre_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic           [AddrW-1:0] base,
    input  logic           [ MbXW-1:0] mb_cols,
    input  logic                       in_valid,
    input  logic           [ MbXW-1:0] in_x,
    input  logic           [ MbYW-1:0] in_y,
    input  gv_pre_map_t                in_byte,
    input  logic                       drain,
    output logic                       room,
    output logic                       idle,
           gv_wr_if.client             mmap_wr
);

  localparam int unsigned GroupsW = MbXW - MmapGroupW + 1;
  localparam int unsigned GroupAddrW = MbYW + GroupsW;
  localparam int unsigned LaneW = MmapGroupW;
  localparam int unsigned DataW = AxiDataW + AxiStrbW;
  localparam int unsigned CountW = $clog2(MmapQueueDepth + 1);

  logic        [     AddrW-1:0] base_q;
  logic        [   GroupsW-1:0] groups_q;
  logic        [      MbXW-1:0] last_col_q;

  // stage 1: row times groups per row
  logic                         s1_valid_q;
  logic        [GroupAddrW-1:0] s1_row_group_q;
  logic        [   GroupsW-1:0] s1_group_q;
  logic        [     LaneW-1:0] s1_lane_q;
  logic                         s1_last_q;
  gv_pre_map_t                  s1_byte_q;

  // stage 2: beat address
  logic                         s2_valid_q;
  logic        [     AddrW-1:0] s2_addr_q;
  logic        [GroupAddrW-1:0] s1_index;
  logic        [GroupAddrW-1:0] s2_index_q;
  logic                         s2_same_q;
  logic        [     LaneW-1:0] s2_lane_q;
  logic                         s2_last_q;
  gv_pre_map_t                  s2_byte_q;

  // open group
  logic                         open_q;
  logic        [     AddrW-1:0] open_addr_q;
  logic        [GroupAddrW-1:0] open_index_q;
  logic        [  AxiDataW-1:0] open_data_q;
  logic        [  AxiStrbW-1:0] open_strb_q;

  logic        [  AxiDataW-1:0] lane_data;
  logic        [  AxiStrbW-1:0] lane_strb;
  logic        [  AxiDataW-1:0] merged_data;
  logic        [  AxiStrbW-1:0] merged_strb;
  logic                         new_group;
  logic                         push;
  logic        [     AddrW-1:0] push_addr;
  logic        [  AxiStrbW-1:0] push_strb;
  logic        [  AxiDataW-1:0] push_data;

  // the queue never fills at the pipeline's commit rate, the bound checker watches it
  // verilator lint_off UNUSEDSIGNAL
  logic                         addr_ready;
  logic                         data_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                         addr_out_valid;
  logic        [     AddrW-1:0] addr_out;
  logic                         data_out_valid;
  logic        [     DataW-1:0] data_out;
  logic        [    CountW-1:0] addr_count;
  logic        [    CountW-1:0] data_count;
  logic        [    CountW-1:0] granted_q;
  logic                         req_fire;
  logic                         beat_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q     <= '0;
      groups_q   <= '0;
      last_col_q <= '0;
    end else if (start) begin
      base_q     <= base;
      groups_q   <= GroupsW'((MbXW + 1)'(mb_cols) + (MbXW + 1)'(2 ** MmapGroupW - 1) >> MmapGroupW);
      last_col_q <= mb_cols - MbXW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  // Groups are told apart by their index, which is compared one stage ahead
  // with the index that the open group will hold, to keep the compare off the
  // queue's write path.
  assign s1_index = s1_row_group_q + GroupAddrW'(s1_group_q);

  always_ff @(posedge clk) begin
    s1_row_group_q <= GroupAddrW'(in_y) * GroupAddrW'(groups_q);
    s1_group_q     <= GroupsW'(in_x >> MmapGroupW);
    s1_lane_q      <= in_x[LaneW-1:0];
    s1_last_q      <= (in_x[LaneW-1:0] == '1) || (in_x == last_col_q);
    s1_byte_q      <= in_byte;

    s2_addr_q      <= base_q + (AddrW'(s1_index) << MmapGroupW);
    s2_index_q     <= s1_index;
    s2_same_q      <= (s1_index == (s2_valid_q ? s2_index_q : open_index_q));
    s2_lane_q      <= s1_lane_q;
    s2_last_q      <= s1_last_q;
    s2_byte_q      <= s1_byte_q;
  end

  // merge into the open group
  always_comb begin
    lane_data = '0;
    lane_strb = '0;
    lane_data[s2_lane_q*8+:8] = s2_byte_q;
    lane_strb[s2_lane_q] = 1'b1;
    new_group = open_q && !s2_same_q;
    if (new_group || !open_q) begin
      merged_data = lane_data;
      merged_strb = lane_strb;
    end else begin
      merged_data = (open_data_q & ~(AxiDataW'(8'hff) << (s2_lane_q * 8))) | lane_data;
      merged_strb = open_strb_q | lane_strb;
    end

    push = 1'b0;
    push_addr = open_addr_q;
    push_data = open_data_q;
    push_strb = open_strb_q;
    if (s2_valid_q) begin
      if (new_group) begin
        push = (open_strb_q != '0);
      end else if (s2_last_q) begin
        push = (merged_strb != '0);
        push_addr = s2_addr_q;
        push_data = merged_data;
        push_strb = merged_strb;
      end
    end else if (drain) begin
      push = open_q && (open_strb_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      open_q      <= 1'b0;
      open_strb_q <= '0;
    end else if (s2_valid_q) begin
      open_q      <= new_group || !s2_last_q;
      open_strb_q <= (new_group || !s2_last_q) ? merged_strb : '0;
    end else if (drain) begin
      open_q      <= 1'b0;
      open_strb_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      open_addr_q  <= s2_addr_q;
      open_index_q <= s2_index_q;
      open_data_q  <= merged_data;
    end
  end

  // beat queues, one burst per beat
  gv_fifo #(
      .Width(AddrW),
      .Depth(MmapQueueDepth)
  ) u_addr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (push),
      .in_ready (addr_ready),
      .in_data  (push_addr),
      .out_valid(addr_out_valid),
      .out_ready(mmap_wr.req_ready),
      .out_data (addr_out),
      .count    (addr_count)
  );

  gv_fifo #(
      .Width(DataW),
      .Depth(MmapQueueDepth)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (push),
      .in_ready (data_ready),
      .in_data  ({push_strb, push_data}),
      .out_valid(data_out_valid),
      .out_ready(beat_fire),
      .out_data (data_out),
      .count    (data_count)
  );

  assign mmap_wr.req_valid = rst_n && addr_out_valid;
  assign mmap_wr.req.addr = addr_out;
  assign mmap_wr.req.beats = 5'd1;
  assign req_fire = mmap_wr.req_valid && mmap_wr.req_ready;

  // data follows its accepted request
  assign mmap_wr.wvalid = rst_n && data_out_valid && (granted_q != '0);
  assign mmap_wr.wdata = data_out[AxiDataW-1:0];
  assign mmap_wr.wstrb = data_out[DataW-1:AxiDataW];
  assign mmap_wr.wlast = 1'b1;
  assign beat_fire = mmap_wr.wvalid && mmap_wr.wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      case ({
        req_fire, beat_fire
      })
        2'b10:   granted_q <= granted_q + CountW'(1);
        2'b01:   granted_q <= granted_q - CountW'(1);
        default: granted_q <= granted_q;
      endcase
    end
  end

  // Room for a byte that enters now. It and the bytes ahead of it in the two
  // stages push at most two beats, because a push needs the last column of a
  // group or a new group.
  assign room = (data_count < CountW'(MmapQueueDepth - 2));

  assign idle = !s1_valid_q && !s2_valid_q && (data_count == '0) && (addr_count == '0);

endmodule
