package gv_pkg;

  // picture geometry
  localparam int unsigned MinWidth = 64;
  localparam int unsigned MaxWidth = 2560;
  localparam int unsigned MinHeight = 32;
  localparam int unsigned MaxHeight = 2048;
  localparam int unsigned MaxMbCols = MaxWidth / 16;
  localparam int unsigned MaxMbRows = MaxHeight / 16;
  localparam int unsigned MaxMbs = MaxMbCols * MaxMbRows;

  localparam int unsigned DimW = 12;
  localparam int unsigned MbXW = 8;
  localparam int unsigned MbYW = 7;
  localparam int unsigned MbRowsW = MbYW + 1;
  localparam int unsigned MbAddrW = 15;
  localparam int unsigned QpW = 6;
  localparam int unsigned Qp6W = 9;
  localparam int unsigned QpMax = 51;
  localparam int unsigned SadW = 16;
  localparam int unsigned QuadSadW = 14;
  localparam int unsigned EpochW = 4;
  localparam int unsigned StrideW = 16;
  localparam int unsigned FrameNumW = 16;
  localparam int unsigned JobIdW = 8;
  localparam int unsigned MvW = 12;
  localparam int unsigned MmapLevelW = 5;

  // reference window
  localparam int unsigned WinOffXW = 8;
  localparam int unsigned WinOffYW = 7;
  localparam int unsigned WinReadLatency = 3;
  localparam int SearchRangeX = 61;
  localparam int SearchRangeY = 37;

  // buses
  localparam int unsigned AddrW = 32;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned BeatBytes = AxiStrbW;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  localparam logic [AxiIdW-1:0] AxiReadId = '0;
  localparam logic [AxiIdW-1:0] AxiWriteId = '0;
  localparam int unsigned MaxReadsOutstanding = 16;
  localparam int unsigned MaxWritesOutstanding = 16;
  localparam int unsigned MaxReadBurstBeats = 4;
  localparam int unsigned MaxWriteBurstBeats = 16;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } axi_resp_e;

  // streams and pictures
  localparam int unsigned NumStreams = 2;

  typedef enum logic [0:0] {
    STREAM_MAIN    = 1'b0,
    STREAM_PREVIEW = 1'b1
  } stream_e;

  typedef enum logic [1:0] {
    PIC_IDR    = 2'd0,
    PIC_P      = 2'd1,
    PIC_P_SKIP = 2'd2,
    PIC_NONE   = 2'd3
  } pic_type_e;

  // job, completion and submission status codes
  typedef enum logic [3:0] {
    STATUS_OK             = 4'd0,
    STATUS_ABORTED_QUEUED = 4'd1,
    STATUS_ABORTED        = 4'd2,
    STATUS_READ_ERROR     = 4'd3,
    STATUS_WRITE_ERROR    = 4'd4,
    STATUS_RING_ERROR     = 4'd5,
    STATUS_RING_FULL      = 4'd6,
    STATUS_RING_NO_ROOM   = 4'd7,
    STATUS_REJ_QUEUE_FULL = 4'd8,
    STATUS_REJ_SIZE       = 4'd9,
    STATUS_REJ_QP         = 4'd10,
    STATUS_REJ_ALIGN      = 4'd11,
    STATUS_REJ_STRIDE     = 4'd12,
    STATUS_REJ_OVERLAP    = 4'd13,
    STATUS_REJ_RING       = 4'd14,
    STATUS_REJ_PARAM      = 4'd15
  } status_e;

  // stream parameters, captured into every job at submission
  typedef struct packed {
    logic [DimW-1:0]    width;
    logic [DimW-1:0]    height;
    logic [StrideW-1:0] src_stride;
    logic [StrideW-1:0] recon_stride;
    logic [AddrW-1:0]   recon_base0;
    logic [AddrW-1:0]   recon_base1;
    logic [AddrW-1:0]   mmap_base;
    logic [AddrW-1:0]   roi_base;
    logic [AddrW-1:0]   ring_base;
    logic [AddrW-1:0]   ring_size;
    logic [15:0]        slice_cap;
    logic [15:0]        idr_period;
    logic               mmap_enable;
    logic               roi_enable;
    logic               rc_enable;
    logic [QpW-1:0]     qp_min;
    logic [QpW-1:0]     qp_max;
    logic [2:0]         qp_row_step;
    logic [23:0]        rc_target;
    logic [27:0]        rc_bucket_size;
    logic [6:0]         rc_bucket_high;
    logic [5:0]         rc_idr_ratio;
    logic [15:0]        scene_threshold;
    logic [7:0]         still_gain;
    logic [7:0]         motion_gain;
    logic [SadW-1:0]    still_offset;
    logic [SadW-1:0]    motion_offset;
    logic [5:0]         floor_percentile;
    logic [SadW-1:0]    floor_max;
    logic [MbAddrW-1:0] wake_threshold;
    logic [7:0]         level_gain;
    logic [3:0]         level_step;
    logic [3:0]         explain;
    logic [SadW-1:0]    level_offset;
    logic [7:0]         cold_gain;
    logic [SadW-1:0]    cold_offset;
  } gv_stream_cfg_t;

  // per-stream state that outlives a picture
  typedef struct packed {
    logic                 ref_valid;
    logic                 ref_buf;
    logic                 ref_damaged;
    logic [DimW-1:0]      ref_width;
    logic [DimW-1:0]      ref_height;
    logic [StrideW-1:0]   ref_recon_stride;
    logic [AddrW-1:0]     ref_recon_base0;
    logic [AddrW-1:0]     ref_recon_base1;
    logic [FrameNumW-1:0] frame_num;
    logic [15:0]          idr_pic_id;
    logic [15:0]          pics_since_idr;
    logic [Qp6W-1:0]      qp6;
    logic [31:0]          prev_sad_sum;
    logic [31:0]          bucket_level;
    logic                 scene_change;
    logic                 skip_next;
    logic [SadW-1:0]      noise_floor;
    logic                 prev_still;
    logic                 mmap_hist_valid;
    logic [AddrW-1:0]     mmap_prev_base;
  } gv_stream_state_t;

  typedef struct packed {
    logic [JobIdW-1:0] job_id;
    stream_e           stream;
    logic [AddrW-1:0]  src_luma;
    logic [AddrW-1:0]  src_chroma;
    logic [QpW-1:0]    qp;
    logic              force_idr;
    logic              abort;
    gv_stream_cfg_t    cfg;
  } gv_job_t;

  typedef struct packed {
    logic [JobIdW-1:0]  job_id;
    stream_e            stream;
    status_e            status;
    pic_type_e          pic_type;
    logic               ref_buf;
    logic [31:0]        bytes;
    logic [31:0]        ring_start;
    logic [15:0]        slices;
    logic [MbAddrW-1:0] fillers;
    logic [MbAddrW-1:0] committed_mbs;
    logic               wake;
  } gv_cpl_t;

  // read DMA
  typedef enum logic [1:0] {
    RD_CLIENT_SRC  = 2'd0,
    RD_CLIENT_REF  = 2'd1,
    RD_CLIENT_ROI  = 2'd2,
    RD_CLIENT_MMAP = 2'd3
  } rd_client_e;
  localparam int unsigned NumRdClients = 4;
  localparam int unsigned RdTagW = 8;

  // a 2D request: rows of whole beats, one row burst split at 4 beats and 4 KB
  typedef struct packed {
    logic [AddrW-1:0]   addr;
    logic [StrideW-1:0] stride;
    logic [4:0]         row_beats;
    logic [7:0]         rows;
    logic [RdTagW-1:0]  tag;
  } gv_rd_req_t;

  // write DMA
  typedef enum logic [1:0] {
    WR_CLIENT_RECON = 2'd0,
    WR_CLIENT_RING  = 2'd1,
    WR_CLIENT_MMAP  = 2'd2
  } wr_client_e;
  localparam int unsigned NumWrClients = 3;

  // one burst: 1 to 16 beats, never across a 4 KB boundary
  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [4:0]       beats;
  } gv_wr_req_t;

  // bus error report
  typedef struct packed {
    logic             is_write;
    logic [1:0]       client;
    axi_resp_e        resp;
    logic [AddrW-1:0] addr;
  } gv_bus_err_t;

  // picture setup from the sequencer
  typedef struct packed {
    logic [JobIdW-1:0]    job_id;
    stream_e              stream;
    pic_type_e            pic_type;
    logic                 new_sps;
    logic [QpW-1:0]       qp;
    logic [MbXW-1:0]      mb_cols;
    logic [MbRowsW-1:0]   mb_rows;
    logic [3:0]           crop_right;
    logic [3:0]           crop_bottom;
    logic [FrameNumW-1:0] frame_num;
    logic [15:0]          idr_pic_id;
    logic [AddrW-1:0]     src_luma;
    logic [AddrW-1:0]     src_chroma;
    logic [StrideW-1:0]   src_stride;
    logic [AddrW-1:0]     ref_base;
    logic [AddrW-1:0]     recon_base;
    logic [StrideW-1:0]   recon_stride;
    // P, or IDR whose reference window runs, decided by the sequencer alone
    logic                 analysed;
    logic                 mmap_hist;
    logic [AddrW-1:0]     mmap_prev_base;
    gv_stream_cfg_t       cfg;
  } gv_pic_t;

  // macroblock record, carried by every MB from issue to commit
  typedef struct packed {
    logic [MbAddrW-1:0]    mb_addr;
    logic [MbXW-1:0]       mb_x;
    logic [MbYW-1:0]       mb_y;
    logic [MbAddrW-1:0]    slice_first_mb;
    logic [QpW-1:0]        qp;
    pic_type_e             pic_type;
    stream_e               stream;
    logic                  first_in_slice;
    logic                  filler;
    // left out of pre-analysis and rate control statistics, coded as usual
    logic                  unanalysed;
    logic                  force_pcm;
    logic                  still;
    logic                  moving;
    logic                  roi;
    logic [SadW-1:0]       zero_sad;
    logic [SadW-1:0]       best_sad;
    logic [EpochW-1:0]     epoch;
    // final vector, set by S3 (the P_Skip vector for a P_Skip MB, 0 for intra)
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
  } gv_mb_rec_t;

  typedef enum logic [2:0] {
    MB_P_SKIP = 3'd0,
    MB_P_L0   = 3'd1,
    MB_I16    = 3'd2,
    MB_I4     = 3'd3,
    MB_I_PCM  = 3'd4
  } mb_kind_e;

  localparam int unsigned LevelW = 16;
  localparam int signed LevelClamp = 2063;
  localparam int unsigned TcW = 5;
  localparam int unsigned MbBitsW = 14;

  // total_coeff per edge block, index 0 leftmost of a row or top of a column
  typedef struct packed {
    logic [3:0][TcW-1:0] luma_bottom;
    logic [3:0][TcW-1:0] luma_right;
    logic [1:0][TcW-1:0] cb_bottom;
    logic [1:0][TcW-1:0] cb_right;
    logic [1:0][TcW-1:0] cr_bottom;
    logic [1:0][TcW-1:0] cr_right;
  } gv_tc_edge_t;

  // MB layer decisions handed from S3 to the CAVLC coder
  typedef struct packed {
    gv_mb_rec_t            rec;
    mb_kind_e              kind;
    logic [1:0]            i16_mode;
    logic [15:0]           i4_prev_flag;
    logic [15:0][2:0]      i4_rem_mode;
    logic [3:0][3:0]       i4_bottom;
    logic [1:0]            chroma_mode;
    logic signed [MvW-1:0] mvd_x;
    logic signed [MvW-1:0] mvd_y;
    logic [3:0]            cbp_luma;
    logic [1:0]            cbp_chroma;
    logic signed [6:0]     qp_delta;
    logic                  above_avail;
    logic                  left_avail;
    gv_tc_edge_t           above_tc;
    gv_tc_edge_t           left_tc;
  } gv_mb_syntax_t;

  // level buffer layout: 27 blocks of 16 levels in zigzag order
  localparam int unsigned LevelAddrW = 9;
  localparam int unsigned BlkLumaDc = 0;
  localparam int unsigned BlkLuma0 = 1;
  localparam int unsigned BlkCbDc = 17;
  localparam int unsigned BlkCrDc = 18;
  localparam int unsigned BlkCb0 = 19;
  localparam int unsigned BlkCr0 = 23;

  // commit and replay decisions from the writer
  typedef enum logic [1:0] {
    COMMIT_OK         = 2'd0,
    COMMIT_REPLAY_CAP = 2'd1,
    COMMIT_REPLAY_PCM = 2'd2,
    COMMIT_CLOSED     = 2'd3
  } commit_kind_e;

  // S2 decision handed to S3 with the MB record
  typedef struct packed {
    mb_kind_e              kind;
    logic [1:0]            i16_mode;
    logic [1:0]            chroma_mode;
    logic                  c_avail;
    logic                  pred_valid;
    logic                  buf_id;
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
    logic signed [MvW-1:0] mvp_x;
    logic signed [MvW-1:0] mvp_y;
    logic signed [MvW-1:0] skip_mv_x;
    logic signed [MvW-1:0] skip_mv_y;
  } gv_s2_dec_t;

  // committed neighbour data, one entry per MB column
  typedef struct packed {
    logic                  inter;
    logic                  intra;
    logic                  pcm;
    logic                  i4;
    logic signed [MvW-1:0] mv_x;
    logic signed [MvW-1:0] mv_y;
    logic [QpW-1:0]        qp;
    logic [3:0][TcW-1:0]   luma_bottom;
    logic [1:0][TcW-1:0]   cb_bottom;
    logic [1:0][TcW-1:0]   cr_bottom;
    logic [3:0][3:0]       i4_bottom;
  } gv_nbr_t;

  typedef struct packed {
    gv_mb_rec_t         rec;
    commit_kind_e       kind;
    mb_kind_e           mb_kind;
    logic [MbBitsW-1:0] mb_bits;
    gv_tc_edge_t        tc;
    logic [3:0][3:0]    i4_bottom;
  } gv_commit_t;

endpackage
