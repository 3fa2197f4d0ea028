module tb_dbf;
  import gv_pkg::*;
  import gv_dbf_pkg::*;

  import "DPI-C" function int gv_dbf_model_open(
    input int mb_cols,
    input int mb_rows
  );
  import "DPI-C" function void gv_dbf_model_set_sample(
    input int plane,
    input int x,
    input int y,
    input int value
  );
  import "DPI-C" function int gv_dbf_model_get_sample(
    input int plane,
    input int x,
    input int y
  );
  import "DPI-C" function void gv_dbf_model_set_mb(
    input int mb_x,
    input int mb_y,
    input int intra,
    input int pcm,
    input int qp,
    input int nz,
    input int mv_x,
    input int mv_y
  );
  import "DPI-C" function void gv_dbf_model_run();
  import "DPI-C" function int gv_dbf_model_bs(
    input int mb_x,
    input int mb_y,
    input int vertical,
    input int bx,
    input int by
  );
  import "DPI-C" function int gv_dbf_model_stat(input int which);
  import "DPI-C" function int gv_dbf_alpha(input int index_a);
  import "DPI-C" function int gv_dbf_beta(input int index_b);

  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam logic [AddrW-1:0] ReconBase = 32'h0040_0000;
  localparam int unsigned MaxOutstanding = 16;
  localparam int unsigned MaxPrints = 12;
  localparam int PlaneY = 0;
  localparam int PlaneCb = 1;
  localparam int PlaneCr = 2;

  typedef enum int {
    KIND_RANDOM,
    KIND_INTRA_ABOVE,
    KIND_FLAT_STEPS,
    KIND_TC0_STRIPES
  } pic_kind_e;

  typedef enum int {
    MB_INTRA,
    MB_PCM,
    MB_INTER,
    MB_SKIP
  } mb_kind_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic pic_done;
  logic pic_err;
  logic idle;
  int unsigned seed = 1;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  gv_pic_if pic ();
  gv_dbf_in_if mb ();
  gv_wr_if wr ();

  gv_dbf u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .pic     (pic),
      .mb      (mb),
      .wr      (wr),
      .pic_done(pic_done),
      .pic_err (pic_err),
      .idle    (idle)
  );

  function automatic void fail(input string message);
    errors++;
    if (errors <= 40) $display("ERROR at %0t: %s", $time, message);
  endfunction

  // picture under test
  int cols = 4;
  int rows = 2;
  int stride = 64;
  logic [AddrW-1:0] base = ReconBase;
  int buf_bytes = 0;
  byte unsigned src_y[];
  byte unsigned src_cb[];
  byte unsigned src_cr[];
  byte unsigned expect_buf[];
  byte unsigned mem_buf[];
  int unsigned write_count[];
  gv_dbf_mb_t recs[];
  int mb_base[];

  int tc0_qp = 40;

  // responder settings and state
  int unsigned req_stall_pct = 0;
  int unsigned data_stall_pct = 0;
  int unsigned resp_lat_min = 1;
  int unsigned resp_lat_max = 4;
  int unsigned berr_pct = 0;
  bit berr_seen = 1'b0;
  logic [AddrW-1:0] data_queue[$];
  longint unsigned resp_time[$];
  bit resp_err[$];
  longint unsigned last_resp_time = 0;
  int unsigned outside_writes = 0;
  int unsigned bad_bursts = 0;

  // producer and monitor state
  int unsigned reset_cycles = 0;
  bit picture_open = 1'b0;
  longint unsigned open_cycle = 0;
  bit producing = 1'b0;
  bit abort_produce = 1'b0;
  int unsigned done_count = 0;
  bit done_err = 1'b0;
  int unsigned mbs_consumed = 0;

  // budget measurement
  bit have_prev_mb = 1'b0;
  bit clean_picture = 1'b0;
  int unsigned mb_cycles = 0;
  int unsigned worst_mb_cycles = 0;
  int unsigned worst_clean_mb_cycles = 0;
  longint unsigned total_clean_cycles = 0;
  longint unsigned total_clean_mbs = 0;

  // coverage
  int unsigned kind_count[4];
  bit [51:0] qp_seen = '0;
  int unsigned mv_diff_count[6];
  int unsigned pictures_checked = 0;
  int unsigned resets_done = 0;
  int unsigned err_pictures = 0;
  int unsigned max_cols_seen = 0;
  int unsigned intra_above_edges = 0;

  // sample rows of the MB on the record port
  function automatic logic [AxiDataW-1:0] sample_row(input int mb_x, input int mb_y, input int row);
    logic [AxiDataW-1:0] data;
    int luma_width = 16 * cols;
    int chroma_width = 8 * cols;
    data = '0;
    for (int k = 0; k < 16; k++) begin
      byte unsigned value;
      if (row < 16) begin
        value = src_y[(16*mb_y+row)*luma_width+16*mb_x+k];
      end else if (k % 2 == 0) begin
        value = src_cb[(8*mb_y+row-16)*chroma_width+8*mb_x+k/2];
      end else begin
        value = src_cr[(8*mb_y+row-16)*chroma_width+8*mb_x+(k-1)/2];
      end
      data[8*k+:8] = value;
    end
    return data;
  endfunction

  // sample rows read once each, in ascending order, ready right after row 23
  int unsigned rows_read = 0;
  longint unsigned last_read_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_read <= 0;
    end else if (mb.valid && mb.ready) begin
      if (rows_read != PixRows) begin
        fail($sformatf("MB (%0d, %0d) released after %0d rows", mb.rec.mb_x, mb.rec.mb_y, rows_read
             ));
      end
      if (last_read_cycle + 1 != cycle) fail("mb.ready not in the cycle after the last row read");
      if (mb.pix_re) fail("pix_re in the cycle of mb.ready");
      rows_read <= 0;
    end else if (mb.pix_re) begin
      if (mb.pix_row != PixRowW'(rows_read)) begin
        fail($sformatf("row %0d read after %0d rows", mb.pix_row, rows_read));
      end
      rows_read <= rows_read + 1;
      last_read_cycle <= cycle;
    end
  end

  always @(posedge clk) begin
    if (rst_n && mb.pix_re) begin
      if (!mb.valid) fail("pix_re without a record");
      if (mb.pix_row >= PixRowW'(PixRows)) begin
        fail($sformatf("pix_row %0d out of range", mb.pix_row));
        mb.pix_data <= {4{$urandom}};
      end else begin
        mb.pix_data <= sample_row(int'(mb.rec.mb_x), int'(mb.rec.mb_y), int'(mb.pix_row));
      end
    end else begin
      mb.pix_data <= {4{$urandom}};
    end
  end

  // reconstruction writes into the buffer image
  task automatic store_beat(input logic [AddrW-1:0] addr, input logic [AxiDataW-1:0] data);
    longint offset = longint'(addr) - longint'(base);
    int position;
    if (offset < 0 || offset + 16 > buf_bytes) begin
      outside_writes++;
      fail($sformatf("write at 0x%08h outside the buffer", addr));
      return;
    end
    position = int'(offset);
    if (position % stride + 16 > 16 * cols) begin
      outside_writes++;
      fail($sformatf("write at 0x%08h in the stride padding", addr));
      return;
    end
    for (int k = 0; k < 16; k++) begin
      mem_buf[position+k] = data[8*k+:8];
      write_count[position+k]++;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR: watchdog expired");
      gv_tb_pkg::end_run(errors + 1);
    end
  end

  // write responder standing in for the write DMA
  int unsigned req_roll;
  int unsigned data_roll;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_queue.delete();
      resp_time.delete();
      resp_err.delete();
      wr.req_ready <= 1'b0;
      wr.wready <= 1'b0;
      wr.bvalid <= 1'b0;
      wr.berr <= 1'b0;
      wr.idle <= 1'b1;
    end else begin
      if (wr.req_valid && wr.req_ready) begin
        if (wr.req.beats != 5'd1 || wr.req.addr[3:0] != 4'd0) begin
          bad_bursts++;
          fail($sformatf("burst of %0d beats at 0x%08h", wr.req.beats, wr.req.addr));
        end
        data_queue.push_back(wr.req.addr);
      end

      if (wr.wvalid && wr.wready) begin
        longint unsigned due;
        bit inject;
        if (wr.wstrb != '1 || !wr.wlast) begin
          bad_bursts++;
          fail($sformatf("beat with strobes %04h last %0b", wr.wstrb, wr.wlast));
        end
        store_beat(data_queue.pop_front(), wr.wdata);
        due = cycle + longint'($urandom_range(resp_lat_max, resp_lat_min));
        if (due <= last_resp_time) due = last_resp_time + 1;
        last_resp_time = due;
        inject = $urandom_range(99) < berr_pct;
        resp_time.push_back(due);
        resp_err.push_back(inject);
      end

      if (resp_time.size() != 0 && resp_time[0] <= cycle) begin
        void'(resp_time.pop_front());
        wr.bvalid <= 1'b1;
        wr.berr   <= resp_err[0];
        if (resp_err[0]) berr_seen = 1'b1;
        void'(resp_err.pop_front());
      end else begin
        wr.bvalid <= 1'b0;
        wr.berr   <= 1'b0;
      end

      req_roll  = $urandom_range(99);
      data_roll = $urandom_range(99);
      wr.req_ready <= (data_queue.size() + resp_time.size() < MaxOutstanding) &&
          (req_roll >= req_stall_pct);
      wr.wready <= (data_queue.size() != 0) && (data_roll >= data_stall_pct);
      wr.idle <= (data_queue.size() == 0) && (resp_time.size() == 0);
    end
  end

  // completion, reset behaviour and cycles per MB
  always @(posedge clk) begin
    if (!rst_n) begin
      if (pic.ready) fail($sformatf("pic.ready high in reset, cycle %0d of it", reset_cycles));
      if (mb.ready) fail($sformatf("mb.ready high in reset, cycle %0d of it", reset_cycles));
      if (mb.pix_re) fail($sformatf("pix_re high in reset, cycle %0d of it", reset_cycles));
      if (wr.req_valid) fail($sformatf("req_valid high in reset, cycle %0d of it", reset_cycles));
      if (pic_done) fail($sformatf("pic_done high in reset, cycle %0d of it", reset_cycles));
      reset_cycles++;
    end else begin
      reset_cycles = 0;
      if (pic_done) begin
        done_count++;
        done_err = pic_err;
        if (!picture_open) fail("pic_done with no picture open");
        if (data_queue.size() != 0 || resp_time.size() != 0) begin
          fail($sformatf(
               "pic_done with %0d writes outstanding", data_queue.size() + resp_time.size()));
        end
        if (producing) fail("pic_done before every MB was consumed");
      end
      if (picture_open && cycle > open_cycle + 1 && done_count == 0) begin
        if (pic.ready) fail("pic.ready high while a picture is open");
        if (idle) fail("idle high while a picture is open");
      end

      if (mb.valid && mb.ready) begin
        mbs_consumed++;
        if (have_prev_mb) begin
          if (mb_cycles > worst_mb_cycles) worst_mb_cycles = mb_cycles;
          if (clean_picture && mb_cycles > worst_clean_mb_cycles) worst_clean_mb_cycles = mb_cycles;
          if (clean_picture) begin
            total_clean_cycles += mb_cycles;
            total_clean_mbs++;
          end
        end
        have_prev_mb = 1'b1;
        mb_cycles = 0;
      end else if (have_prev_mb && mb.valid && !(wr.req_valid && !wr.req_ready) &&
                   !(wr.wvalid && !wr.wready)) begin
        mb_cycles++;
      end
    end
  end

  // stimulus helpers
  function automatic int clip_sample(input int value);
    return value < 0 ? 0 : (value > 255 ? 255 : value);
  endfunction

  // a step close to one of the thresholds at this QP
  function automatic int threshold_step(input int qp);
    int alpha = gv_dbf_alpha(qp);
    int beta = gv_dbf_beta(qp);
    int step;
    int pick = $urandom_range(7);
    case (pick)
      0: step = 0;
      1: step = beta - 1;
      2: step = beta;
      3: step = (alpha >> 2) + 1;
      4: step = (alpha >> 2) + 2;
      5: step = alpha - 1;
      6: step = alpha;
      default: step = $urandom_range(3);
    endcase
    if (step < 0) step = 0;
    return $urandom_range(1) ? step : -step;
  endfunction

  function automatic int pick_qp(input int left_qp);
    int pick = $urandom_range(9);
    case (pick)
      0, 1, 2: return $urandom_range(51);
      3, 4: return left_qp;
      5: return $urandom_range(1) ? 0 : 51;
      default: return $urandom_range(51, 16);
    endcase
  endfunction

  function automatic int clamp_mv(input int value);
    return value > 2000 ? 2000 : (value < -2000 ? -2000 : value);
  endfunction

  function automatic int mv_delta();
    int pick = $urandom_range(10);
    case (pick)
      0, 1: return 0;
      2: return 1;
      3: return 3;
      4: return -3;
      5: return 4;
      6: return -4;
      7: return 5;
      8: return -5;
      9: return -1;
      default: return int'($urandom_range(80)) - 40;
    endcase
  endfunction

  function automatic int mb_index(input int mb_x, input int mb_y);
    return mb_y * cols + mb_x;
  endfunction

  // one MB's samples in one plane, textured around its base value
  task automatic fill_block(input int plane, input int mb_x, input int mb_y, input int qp,
                            input int base_value, input int texture);
    int size = plane == PlaneY ? 16 : 8;
    int width = size * cols;
    int block_step[4][4];
    int slope = int'($urandom_range(6)) - 3;
    int noise = gv_dbf_beta(qp) + 1;
    for (int by = 0; by < 4; by++) begin
      for (int bx = 0; bx < 4; bx++) block_step[by][bx] = threshold_step(qp);
    end
    for (int y = 0; y < size; y++) begin
      for (int x = 0; x < size; x++) begin
        int value;
        int block_x = plane == PlaneY ? x / 4 : x / 2;
        int block_y = plane == PlaneY ? y / 4 : y / 2;
        case (texture)
          0: value = base_value;
          1: value = base_value + block_step[block_y][block_x];
          2: value = base_value + int'($urandom_range(2 * noise)) - noise;
          3: value = $urandom_range(255);
          4: value = base_value + slope * x;
          6: value = base_value + (plane == PlaneY ? 30 * ((x / 4) % 2) : 20 * (x / 4));
          default: value = base_value + block_step[block_y][block_x] + int'($urandom_range(2)) - 1;
        endcase
        value = clip_sample(value);
        case (plane)
          PlaneY:  src_y[(size*mb_y+y)*width+size*mb_x+x] = byte'(value);
          PlaneCb: src_cb[(size*mb_y+y)*width+size*mb_x+x] = byte'(value);
          default: src_cr[(size*mb_y+y)*width+size*mb_x+x] = byte'(value);
        endcase
      end
    end
  endtask

  // MB records and samples of one picture
  task automatic make_picture(input pic_kind_e kind);
    int luma_size = 256 * cols * rows;
    int chroma_size = 64 * cols * rows;
    src_y = new[luma_size];
    src_cb = new[chroma_size];
    src_cr = new[chroma_size];
    recs = new[cols * rows];
    mb_base = new[cols * rows];

    for (int y = 0; y < rows; y++) begin
      for (int x = 0; x < cols; x++) begin
        gv_dbf_mb_t rec;
        mb_kind_e mb_kind;
        int idx = mb_index(x, y);
        int left_qp = x > 0 ? int'(recs[idx-1].qp) : 26;
        int qp;
        int texture;
        int base_value;
        int ref_mv_x = 0;
        int ref_mv_y = 0;

        case (kind)
          KIND_INTRA_ABOVE: begin
            mb_kind = y == 0 ? MB_INTRA : (x % 2 == 0 ? MB_SKIP : MB_INTER);
            qp = y == 0 ? 45 : 20;
          end
          KIND_TC0_STRIPES: begin
            mb_kind = MB_INTER;
            qp = tc0_qp;
          end
          KIND_FLAT_STEPS: begin
            int pick = $urandom_range(99);
            mb_kind = pick < 30 ? MB_INTRA : (pick < 35 ? MB_PCM : (pick < 60 ? MB_SKIP : MB_INTER));
            qp = $urandom_range(51, 24);
          end
          default: begin
            int pick = $urandom_range(99);
            mb_kind = pick < 18 ? MB_INTRA : (pick < 24 ? MB_PCM : (pick < 50 ? MB_SKIP : MB_INTER));
            qp = pick_qp(left_qp);
          end
        endcase
        if (mb_kind == MB_PCM) qp = 0;

        // vector near a neighbour's, to meet the threshold of 4
        if (x > 0 && ($urandom_range(1) || y == 0)) begin
          ref_mv_x = int'(recs[idx-1].mv_x);
          ref_mv_y = int'(recs[idx-1].mv_y);
        end else if (y > 0) begin
          ref_mv_x = int'(recs[idx-cols].mv_x);
          ref_mv_y = int'(recs[idx-cols].mv_y);
        end

        rec = '0;
        rec.mb_x = MbXW'(x);
        rec.mb_y = MbYW'(y);
        rec.left_avail = x > 0;
        rec.top_avail = y > 0;
        rec.intra = mb_kind == MB_INTRA || mb_kind == MB_PCM;
        rec.pcm = mb_kind == MB_PCM;
        rec.qp = QpW'(qp);
        rec.nz = 16'($urandom);
        if ($urandom_range(2) == 0) rec.nz = '0;
        if ($urandom_range(3) == 0) rec.nz = rec.nz & 16'($urandom) & 16'($urandom);
        if (mb_kind == MB_SKIP) rec.nz = '0;
        rec.mv_x = MvW'(clamp_mv(ref_mv_x + ($urandom_range(1) ? mv_delta() : 0)));
        rec.mv_y = MvW'(clamp_mv(ref_mv_y + ($urandom_range(1) ? mv_delta() : 0)));
        if (kind == KIND_TC0_STRIPES) begin
          rec.nz   = '1;
          rec.mv_x = '0;
          rec.mv_y = '0;
        end
        if (kind == KIND_INTRA_ABOVE) begin
          rec.nz   = '0;
          rec.mv_x = y == 0 ? MvW'($urandom) : MvW'(x % 2 == 0 ? 0 : 4);
          rec.mv_y = y == 0 ? MvW'($urandom) : '0;
        end
        recs[idx] = rec;
        kind_count[mb_kind]++;
        qp_seen[qp] = 1'b1;

        // samples
        if (kind == KIND_INTRA_ABOVE) begin
          base_value = y == 0 ? 100 : 120;
          texture = 0;
        end else if (kind == KIND_TC0_STRIPES) begin
          base_value = 100;
          texture = 6;
        end else begin
          if (x > 0 && $urandom_range(2) != 0) begin
            base_value = mb_base[idx-1] + threshold_step((qp + left_qp + 1) / 2);
          end else if (y > 0 && $urandom_range(1)) begin
            base_value = mb_base[idx-cols] + threshold_step(qp);
          end else begin
            base_value = $urandom_range(255);
          end
          base_value = clip_sample(base_value);
          texture = kind == KIND_FLAT_STEPS ? ($urandom_range(1) ? 0 : 1) : $urandom_range(5);
        end
        mb_base[idx] = base_value;
        fill_block(PlaneY, x, y, qp, base_value, texture);
        fill_block(PlaneCb, x, y, qp, clip_sample(base_value + int'($urandom_range(40)) - 20),
                   texture);
        fill_block(PlaneCr, x, y, qp, clip_sample(255 - base_value + int'($urandom_range(40)) - 20),
                   texture);
      end
    end

    // vector differences at MB edges between inter MBs
    for (int idx = 0; idx < cols * rows; idx++) begin
      int x = idx % cols;
      int y = idx / cols;
      for (int side = 0; side < 2; side++) begin
        int nbr;
        int diff_x;
        int diff_y;
        int diff;
        if (side == 0 && x == 0) continue;
        if (side == 1 && y == 0) continue;
        nbr = side == 0 ? idx - 1 : idx - cols;
        if (recs[idx].intra || recs[nbr].intra) continue;
        diff_x = int'(recs[idx].mv_x) - int'(recs[nbr].mv_x);
        diff_y = int'(recs[idx].mv_y) - int'(recs[nbr].mv_y);
        diff_x = diff_x < 0 ? -diff_x : diff_x;
        diff_y = diff_y < 0 ? -diff_y : diff_y;
        diff   = diff_x > diff_y ? diff_x : diff_y;
        if (diff >= 3 && diff <= 5) mv_diff_count[diff]++;
      end
    end
  endtask

  // deblocked picture from the model, laid out as the buffer
  task automatic make_expected();
    int luma_width = 16 * cols;
    int chroma_width = 8 * cols;
    void'(gv_dbf_model_open(cols, rows));
    for (int y = 0; y < 16 * rows; y++) begin
      for (int x = 0; x < luma_width; x++) begin
        gv_dbf_model_set_sample(PlaneY, x, y, int'(src_y[y*luma_width+x]));
      end
    end
    for (int y = 0; y < 8 * rows; y++) begin
      for (int x = 0; x < chroma_width; x++) begin
        gv_dbf_model_set_sample(PlaneCb, x, y, int'(src_cb[y*chroma_width+x]));
        gv_dbf_model_set_sample(PlaneCr, x, y, int'(src_cr[y*chroma_width+x]));
      end
    end
    foreach (recs[idx]) begin
      gv_dbf_model_set_mb(int'(recs[idx].mb_x), int'(recs[idx].mb_y), int'(recs[idx].intra),
                          int'(recs[idx].pcm), int'(recs[idx].qp), int'(recs[idx].nz),
                          int'(recs[idx].mv_x), int'(recs[idx].mv_y));
    end
    gv_dbf_model_run();

    buf_bytes = 24 * rows * stride;
    expect_buf = new[buf_bytes];
    mem_buf = new[buf_bytes];
    write_count = new[buf_bytes];
    foreach (write_count[i]) write_count[i] = 0;
    for (int y = 0; y < 16 * rows; y++) begin
      for (int x = 0; x < luma_width; x++) begin
        expect_buf[y*stride+x] = byte'(gv_dbf_model_get_sample(PlaneY, x, y));
      end
    end
    for (int y = 0; y < 8 * rows; y++) begin
      for (int x = 0; x < chroma_width; x++) begin
        expect_buf[(16*rows+y)*stride+2*x]   = byte'(gv_dbf_model_get_sample(PlaneCb, x, y));
        expect_buf[(16*rows+y)*stride+2*x+1] = byte'(gv_dbf_model_get_sample(PlaneCr, x, y));
      end
    end
  endtask

  // every byte of the picture written once and equal to the model
  task automatic check_buffer(input string name);
    int mismatches = 0;
    int missing = 0;
    int repeated = 0;
    int prints = 0;
    for (int row = 0; row < 24 * rows; row++) begin
      for (int col = 0; col < 16 * cols; col++) begin
        int offset = row * stride + col;
        if (write_count[offset] == 0) begin
          if (missing == 0)
            $display("  %s: first byte never written at row %0d column %0d", name, row, col);
          missing++;
        end else if (write_count[offset] > 1) begin
          if (repeated == 0) begin
            $display("  %s: first byte written %0d times at row %0d column %0d", name,
                     write_count[offset], row, col);
          end
          repeated++;
        end
        if (write_count[offset] != 0 && mem_buf[offset] != expect_buf[offset]) begin
          mismatches++;
          if (prints < MaxPrints) begin
            prints++;
            if (row < 16 * rows) begin
              $display("  %s: luma (%0d, %0d) of MB (%0d, %0d): %0d, expected %0d", name, col, row,
                       col / 16, row / 16, mem_buf[offset], expect_buf[offset]);
            end else begin
              $display("  %s: %s (%0d, %0d) of MB (%0d, %0d): %0d, expected %0d", name,
                       col % 2 ? "cr" : "cb", col / 2, row - 16 * rows, col / 16,
                       (row - 16 * rows) / 8, mem_buf[offset], expect_buf[offset]);
            end
          end
        end
      end
    end
    if (missing != 0) fail($sformatf("%s: %0d bytes never written", name, missing));
    if (repeated != 0) fail($sformatf("%s: %0d bytes written more than once", name, repeated));
    if (mismatches != 0) fail($sformatf("%s: %0d bytes differ from the model", name, mismatches));
    $display("%s: %0dx%0d MBs, stride %0d, %0d bytes checked, %0d differ", name, cols, rows,
             stride, 384 * cols * rows, mismatches);
  endtask

  task automatic offer_picture();
    gv_pic_t setup;
    logic [$bits(gv_pic_t)-1:0] noise;
    longint unsigned deadline = cycle + 1000;
    for (int i = 0; i < $bits(gv_pic_t); i += 32) noise[i+:32] = $urandom;
    setup = gv_pic_t'(noise);
    setup.recon_base = base;
    setup.recon_stride = StrideW'(stride);
    setup.mb_cols = MbXW'(cols);
    setup.mb_rows = MbRowsW'(unsigned'(rows));
    pic.pic   <= setup;
    pic.valid <= 1'b1;
    do @(posedge clk); while (!pic.ready && cycle < deadline);
    if (!pic.ready) fail("picture setup not accepted");
    pic.valid <= 1'b0;
    pic.pic   <= gv_pic_t'(~noise);
    picture_open = 1'b1;
    open_cycle   = cycle;
    have_prev_mb = 1'b0;
    mbs_consumed = 0;
  endtask

  // records in raster order, with optional gaps; stops after stop_after MBs when nonzero
  task automatic produce(input bit gaps, input int stop_after);
    longint unsigned deadline = cycle + longint'(cols * rows) * 3000 + 20000;
    int count = stop_after != 0 ? stop_after : cols * rows;
    producing = 1'b1;

    // one assignment per signal and time step, so a record is never overwritten
    for (int idx = 0; idx < count; idx++) begin
      if (gaps && $urandom_range(99) < 15) begin
        mb.valid <= 1'b0;
        mb.rec   <= random_rec();
        repeat ($urandom_range(12, 1)) @(posedge clk);
      end
      mb.rec   <= recs[idx];
      mb.valid <= 1'b1;
      do @(posedge clk); while (!mb.ready && cycle < deadline && !abort_produce);
      if (abort_produce) break;
      if (!mb.ready) begin
        fail($sformatf("MB %0d of the picture not consumed", idx));
        break;
      end
    end
    mb.valid <= 1'b0;
    mb.rec   <= random_rec();
    producing = 1'b0;
  endtask

  function automatic gv_dbf_mb_t random_rec();
    logic [$bits(gv_dbf_mb_t)-1:0] bits;
    for (int i = 0; i < $bits(gv_dbf_mb_t); i++) bits[i] = 1'($urandom);
    return gv_dbf_mb_t'(bits);
  endfunction

  task automatic set_traffic(input bit clean);
    if (clean) begin
      req_stall_pct  = 0;
      data_stall_pct = 0;
      resp_lat_min   = 1;
      resp_lat_max   = 3;
    end else begin
      req_stall_pct  = $urandom_range(50);
      data_stall_pct = $urandom_range(50);
      resp_lat_min   = $urandom_range(20, 1);
      resp_lat_max   = resp_lat_min + $urandom_range(60);
    end
  endtask

  task automatic choose_geometry(input int width_mbs, input int height_mbs);
    cols   = width_mbs;
    rows   = height_mbs;
    stride = 16 * cols + 16 * int'($urandom_range(3));
    base   = ReconBase + AddrW'(16 * $urandom_range(255));
    if (cols > max_cols_seen) max_cols_seen = cols;
  endtask

  // one whole picture, checked against the model
  task automatic run_picture(input string name, input int width_mbs, input int height_mbs,
                             input pic_kind_e kind, input bit clean, input int unsigned err_pct);
    longint unsigned start = cycle;
    longint unsigned limit = longint'(width_mbs * height_mbs) * 3000 + 20000;
    choose_geometry(width_mbs, height_mbs);
    make_picture(kind);
    make_expected();
    if (kind == KIND_INTRA_ABOVE) directed_checks();
    set_traffic(clean);
    berr_pct = err_pct;
    berr_seen = 1'b0;
    clean_picture = clean;
    done_count = 0;
    offer_picture();

    fork
      produce(!clean, 0);
      begin
        while (done_count == 0 && cycle < start + limit) @(posedge clk);
      end
    join
    if (done_count == 0) begin
      fail($sformatf("%s: no pic_done within %0d cycles", name, limit));
    end else begin
      @(posedge clk);
      if (!pic.ready) fail($sformatf("%s: pic.ready low in the cycle after pic_done", name));
      if (!idle) fail($sformatf("%s: idle low in the cycle after pic_done", name));
      if (done_count != 1) fail($sformatf("%s: %0d pic_done pulses", name, done_count));
      if (done_err != berr_seen) begin
        fail($sformatf("%s: pic_err %0b, write error returned %0b", name, done_err, berr_seen));
      end
    end
    picture_open  = 1'b0;
    clean_picture = 1'b0;
    check_buffer(name);
    pictures_checked++;
    if (berr_seen) err_pictures++;
    $display("%s: %0d cycles", name, cycle - start);
  endtask

  // a picture cut by reset, after some MBs or at any cycle, then a fresh picture that is offered
  // in the first cycle after reset
  task automatic run_reset_case(input int width_mbs, input int height_mbs, input bit anytime);
    int outstanding;
    choose_geometry(width_mbs, height_mbs);
    make_picture(KIND_RANDOM);
    make_expected();
    set_traffic(1'b0);
    berr_pct   = 0;
    done_count = 0;
    offer_picture();
    if (anytime) begin
      abort_produce = 1'b0;
      fork
        produce(1'b1, 0);
        begin
          repeat ($urandom_range(cols * rows * 150, 20)) @(posedge clk);
          abort_produce = 1'b1;
        end
      join
      abort_produce = 1'b0;
    end else begin
      produce(1'b1, $urandom_range(cols * rows - 1, 1));
      repeat ($urandom_range(300)) @(posedge clk);
    end
    outstanding = data_queue.size() + resp_time.size();
    rst_n <= 1'b0;
    mb.valid <= 1'b0;
    repeat ($urandom_range(8, 2)) @(posedge clk);
    rst_n <= 1'b1;
    picture_open = 1'b0;
    resets_done++;
    $display("reset after %0d of %0d MBs, %0d write bursts outstanding", mbs_consumed, cols * rows,
             outstanding);
  endtask

  function automatic void directed_checks();
    // the top edge of an inter or skip MB under an intra MB takes bS 4
    for (int x = 0; x < cols; x++) begin
      for (int bx = 0; bx < 4; bx++) begin
        if (gv_dbf_model_bs(x, 1, 0, bx, 0) != 4) begin
          fail($sformatf("model: bS of the top edge of MB (%0d, 1) is not 4", x));
        end
        intra_above_edges++;
      end
    end
  endfunction

  initial begin
    int unsigned width_mbs;
    int unsigned height_mbs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("seed %0d", seed);

    pic.valid = 1'b0;
    pic.pic = '0;
    mb.valid = 1'b0;
    mb.rec = '0;
    mb.pix_data = '0;
    wr.req_ready = 1'b0;
    wr.wready = 1'b0;
    wr.bvalid = 1'b0;
    wr.berr = 1'b0;
    wr.idle = 1'b1;

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // intra MBs above inter and skip MBs, then small pictures, without stalls
    run_picture("intra_above", 4, 3, KIND_INTRA_ABOVE, 1'b1, 0);
    run_picture("small_clean", 4, 2, KIND_RANDOM, 1'b1, 0);
    run_picture("steps_clean", 6, 3, KIND_FLAT_STEPS, 1'b1, 0);

    // bS 2 edges at QP 40, where tC0 is 5 by the standard's table
    tc0_qp = 40;
    run_picture("tc0_qp40", 4, 2, KIND_TC0_STRIPES, 1'b1, 0);

    // random pictures under backpressure
    for (int i = 0; i < 12; i++) begin
      width_mbs  = $urandom_range(20, 4);
      height_mbs = $urandom_range(8, 2);
      run_picture($sformatf("random_%0d", i), width_mbs, height_mbs,
                  i % 2 ? KIND_FLAT_STEPS : KIND_RANDOM, 1'b0, 0);
    end

    // write errors
    run_picture("write_error", 5, 2, KIND_RANDOM, 1'b0, 5);

    // reset in mid-picture, between MBs and at an arbitrary cycle
    run_reset_case($urandom_range(8, 4), $urandom_range(4, 2), 1'b0);
    run_picture("after_reset", $urandom_range(7, 4), 3, KIND_RANDOM, 1'b0, 0);
    run_reset_case($urandom_range(12, 4), $urandom_range(4, 2), 1'b1);
    run_picture("after_reset_busy", $urandom_range(7, 4), 2, KIND_RANDOM, 1'b1, 0);

    // full width for the line buffers, and the tallest picture
    run_picture("full_width", 160, 2, KIND_RANDOM, 1'b0, 0);
    run_picture("full_width_steps", 160, 2, KIND_FLAT_STEPS, 1'b0, 0);
    run_picture("tall", 4, 128, KIND_RANDOM, 1'b0, 0);

    // coverage summary
    $display("covered: %0d pictures, widths up to %0d MBs, %0d resets, %0d with write errors",
             pictures_checked, max_cols_seen, resets_done, err_pictures);
    $display("writes outside the picture %0d, malformed bursts %0d", outside_writes, bad_bursts);
    $display("covered: MBs intra %0d, I_PCM %0d, inter %0d, skip %0d", kind_count[MB_INTRA],
             kind_count[MB_PCM], kind_count[MB_INTER], kind_count[MB_SKIP]);
    $display("covered: %0d of 52 QPs, MB edge vector differences 3/4/5: %0d/%0d/%0d",
             $countones(qp_seen), mv_diff_count[3], mv_diff_count[4], mv_diff_count[5]);
    $display("covered: filtered lines bS1 %0d, bS2 %0d, bS3 %0d, bS4 %0d, chroma %0d",
             gv_dbf_model_stat(1), gv_dbf_model_stat(2), gv_dbf_model_stat(3), gv_dbf_model_stat(4
             ), gv_dbf_model_stat(9));
    $display(
        "covered: unfiltered lines %0d, strong sides %0d, tC clips %0d, p1/q1 updates %0d, intra-above edges %0d",
        gv_dbf_model_stat(5), gv_dbf_model_stat(6), gv_dbf_model_stat(7), gv_dbf_model_stat(8),
        intra_above_edges);
    $display(
        "cycles per MB: worst %0d without stalls (average %0d), worst %0d with stalls, budget %0d",
        worst_clean_mb_cycles,
        total_clean_mbs != 0 ? int'(total_clean_cycles / total_clean_mbs) : 0, worst_mb_cycles,
        MbBudget);
    if (worst_clean_mb_cycles > MbBudget) begin
      fail($sformatf(
           "%0d cycles per MB without stalls, over the budget of %0d",
           worst_clean_mb_cycles,
           MbBudget
           ));
    end
    if ($countones(qp_seen) < 40) fail("fewer than 40 QPs covered");

    errors += gv_chk_pkg::failures;
    gv_tb_pkg::end_run(errors);
  end
endmodule
