// Tealby-ME shared types, build configurations and bus structs
package tme_pkg;

  // Fixed geometry
  localparam int unsigned CtuSize = 64;
  localparam int unsigned StripCols = 64;
  localparam int unsigned QuarterSize = 32;
  localparam int unsigned NumUnits = 5;
  localparam int unsigned BlockSize = 16;

  // Picture limits
  localparam int unsigned MaxWidth = 8192;
  localparam int unsigned MaxHeight = 4352;
  localparam int unsigned MaxCtuCols = MaxWidth / CtuSize;
  localparam int unsigned MaxCtuRows = MaxHeight / CtuSize;
  localparam int unsigned MaxBlockCols = MaxWidth / BlockSize;
  localparam int unsigned MaxBlockRows = MaxHeight / BlockSize;

  // Tile limits, which size the line buffer and the per-row state
  localparam int unsigned MaxTileWidth = 4096;
  localparam int unsigned MaxTileCtuCols = MaxTileWidth / CtuSize;
  localparam int unsigned MaxTileBlockCols = MaxTileWidth / BlockSize;

  // Field widths of sizes, counts and CTU positions
  localparam int unsigned WidthBits = $clog2(MaxWidth + 1);
  localparam int unsigned HeightBits = $clog2(MaxHeight + 1);
  localparam int unsigned CtuColBits = $clog2(MaxCtuCols);
  localparam int unsigned CtuRowBits = $clog2(MaxCtuRows);
  localparam int unsigned CtuColCountBits = $clog2(MaxCtuCols + 1);
  localparam int unsigned CtuRowCountBits = $clog2(MaxCtuRows + 1);
  localparam int unsigned BlockColCountBits = $clog2(MaxBlockCols + 1);
  localparam int unsigned BlockRowCountBits = $clog2(MaxBlockRows + 1);
  localparam int unsigned CtuCountBits = $clog2(MaxCtuCols * MaxCtuRows + 1);
  localparam int unsigned FmeMarginLeft = 3;
  localparam int unsigned FmeMarginRight = 4;
  localparam int unsigned TruncBits = 5;
  localparam int unsigned MaxSampleBits = 10;

  // Tables and microcode
  localparam int unsigned NumQp = 52;
  localparam int unsigned NumPrograms = 16;
  localparam int unsigned StepsPerProgram = 8;
  localparam int unsigned QueueDepth = 4;

  // Bus sizes
  localparam int unsigned ApbAddrBits = 12;
  localparam int unsigned AxiAddrBits = 32;
  localparam int unsigned AxiIdBits = 4;
  localparam int unsigned AxiMaxDataBits = 256;
  localparam int unsigned RecordBits = 128;

  // Result widths
  localparam int unsigned ImvBits = 12;
  localparam int unsigned QmvBits = 16;
  localparam int unsigned RawSadBits = 16;
  localparam int unsigned SadBits = 24;
  localparam int unsigned CostBits = 28;
  localparam int unsigned LambdaBits = 16;
  localparam int unsigned BudgetBits = 20;
  localparam int unsigned TagBits = 16;
  localparam int unsigned PuIndexBits = 9;
  localparam int unsigned ClipBits = 8;

  // Bi-prediction
  localparam int unsigned BiEntries = 85;
  localparam int unsigned BiEntryBits = 7;
  localparam int unsigned BiBlocks = 256;
  // Intermediate samples reach -16,879 to 33,247 at 10 bits, so they take 17 bits signed
  localparam int unsigned PredBits = 17;
  localparam int unsigned BiMvBits = 12;
  localparam int unsigned BiSadBits = 20;
  localparam int unsigned BiSatdBits = 24;
  localparam int unsigned BiCostBits = 23;
  localparam int unsigned MvdBitsWidth = 7;

  // AXI IDs of the read streams and the write stream
  localparam logic [AxiIdBits-1:0] IdSource = 4'd0;
  localparam logic [AxiIdBits-1:0] IdStripL0 = 4'd1;
  localparam logic [AxiIdBits-1:0] IdStripL1 = 4'd2;
  localparam logic [AxiIdBits-1:0] IdField = 4'd3;
  localparam logic [AxiIdBits-1:0] IdWrite = 4'd0;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // Build configuration
  typedef struct packed {
    int unsigned SampleBits;
    int unsigned Lanes;
    int unsigned RangeX;
    int unsigned RangeY;
    bit          Amp;
    bit          Bi;
    int unsigned PusPerQuarter;
    int unsigned PusPerD;
    int unsigned PusPerLane;
    int unsigned AxiDataBits;
    int unsigned RdOutstanding;
    int unsigned SadDim;
    int unsigned SadPasses;
    int unsigned FmeRate;
    int unsigned FullSlots;
    int unsigned HSlots;
    int unsigned VSlots;
    int unsigned RecordBeats;
    int unsigned DrainBound;
  } tme_cfg_t;

  localparam tme_cfg_t TmeCfgLarge = '{
    SampleBits: 10,
    Lanes: 2,
    RangeX: 128,
    RangeY: 64,
    Amp: 1'b1,
    Bi: 1'b1,
    PusPerQuarter: 81,
    PusPerD: 13,
    PusPerLane: 337,
    AxiDataBits: 256,
    RdOutstanding: 64,
    SadDim: 32,
    SadPasses: 1,
    FmeRate: 256,
    FullSlots: 8,
    HSlots: 6,
    VSlots: 5,
    RecordBeats: 762,
    DrainBound: 15360
  };

  localparam tme_cfg_t TmeCfgSmall = '{
    SampleBits: 8,
    Lanes: 1,
    RangeX: 64,
    RangeY: 64,
    Amp: 1'b0,
    Bi: 1'b0,
    PusPerQuarter: 41,
    PusPerD: 5,
    PusPerLane: 169,
    AxiDataBits: 128,
    RdOutstanding: 64,
    SadDim: 16,
    SadPasses: 4,
    FmeRate: 64,
    FullSlots: 6,
    HSlots: 4,
    VSlots: 3,
    RecordBeats: 172,
    DrainBound: 14592
  };

  // Tile build: the large build with rings that take a tile-row change without a wait
  localparam tme_cfg_t TmeCfgTile = '{
    SampleBits: 10,
    Lanes: 2,
    RangeX: 128,
    RangeY: 64,
    Amp: 1'b1,
    Bi: 1'b1,
    PusPerQuarter: 81,
    PusPerD: 13,
    PusPerLane: 337,
    AxiDataBits: 256,
    RdOutstanding: 64,
    SadDim: 32,
    SadPasses: 1,
    FmeRate: 256,
    FullSlots: 11,
    HSlots: 8,
    VSlots: 5,
    RecordBeats: 762,
    DrainBound: 12288
  };

  // Strip heights of the rings
  function automatic int unsigned h_rows(tme_cfg_t cfg);
    return CtuSize + 2 * cfg.RangeY;
  endfunction

  function automatic int unsigned full_rows(tme_cfg_t cfg);
    return h_rows(cfg) + FmeMarginLeft + FmeMarginRight + 1;
  endfunction

  // Motion vectors
  typedef struct packed {
    logic signed [ImvBits-1:0] y;
    logic signed [ImvBits-1:0] x;
  } imv_t;

  typedef struct packed {
    logic signed [QmvBits-1:0] y;
    logic signed [QmvBits-1:0] x;
  } qmv_t;

  // Search units in search order
  typedef enum logic [2:0] {
    UnitD = 3'd0,
    UnitQ0 = 3'd1,
    UnitQ1 = 3'd2,
    UnitQ2 = 3'd3,
    UnitQ3 = 3'd4
  } unit_e;

  // Microcode step word
  typedef enum logic [2:0] {
    SrcZero = 3'd0,
    SrcSpatial = 3'd1,
    SrcTemporal = 3'd2,
    SrcMvp = 3'd3,
    SrcPrior = 3'd4
  } start_src_e;

  typedef struct packed {
    logic [7:0]        reserved_hi;
    logic [7:0]        corner;
    logic [7:0]        half_h;
    logic [7:0]        half_w;
    logic [7:0]        reserved_lo;
    logic signed [7:0] off_y;
    logic signed [7:0] off_x;
    logic [1:0]        reserved_rate;
    logic [1:0]        rate;
    logic              last;
    logic [2:0]        src;
  } step_t;

  typedef step_t [StepsPerProgram-1:0] program_t;

  // Job descriptor after validation. The tile fields keep the values written to JOB_TILE, and
  // tile_cols, tile_last_col and tile_ctus resolve a count of 0 to the picture's last column.
  typedef struct packed {
    logic [TagBits-1:0]           tag;
    logic [WidthBits-1:0]         width;
    logic [HeightBits-1:0]        height;
    logic                         bit10;
    logic [1:0]                   num_refs;
    logic                         temporal;
    logic                         refine;
    logic                         amp;
    logic                         bi;
    logic [3:0]                   program_index;
    logic                         metric_sad;
    logic [ClipBits-1:0]          satd_clip;
    logic [7:0]                   range_x;
    logic [7:0]                   range_y;
    logic [BudgetBits-1:0]        budget;
    logic [AxiAddrBits-1:0]       src_base;
    logic [AxiAddrBits-1:0]       src_stride;
    logic [1:0][AxiAddrBits-1:0]  ref_base;
    logic [1:0][AxiAddrBits-1:0]  ref_stride;
    logic [AxiAddrBits-1:0]       qp_base;
    logic [AxiAddrBits-1:0]       qp_stride;
    logic [AxiAddrBits-1:0]       fin_base;
    logic [AxiAddrBits-1:0]       fin_stride;
    logic [AxiAddrBits-1:0]       fout_base;
    logic [AxiAddrBits-1:0]       fout_stride;
    logic [1:0][15:0]             tscale;
    logic [CtuColBits-1:0]        tile_first_col;
    logic [7:0]                   tile_col_count;
    logic [CtuColCountBits-1:0]   ctu_cols;
    logic [CtuRowCountBits-1:0]   ctu_rows;
    logic [BlockColCountBits-1:0] block_cols;
    logic [BlockRowCountBits-1:0] block_rows;
    logic [CtuColCountBits-1:0]   tile_cols;
    logic [CtuColBits-1:0]        tile_last_col;
    logic [CtuCountBits-1:0]      tile_ctus;
  } job_t;

  // Reject reason codes
  typedef enum logic [3:0] {
    RejNone = 4'd0,
    RejSize = 4'd1,
    RejDepth = 4'd2,
    RejAlign = 4'd3,
    RejStride = 4'd4,
    RejRefs = 4'd5,
    RejRange = 4'd6,
    RejBudget = 4'd7,
    RejProgram = 4'd8,
    RejFeature = 4'd9,
    RejMetric = 4'd10,
    RejTileEmpty = 4'd11,
    RejTilePast = 4'd12,
    RejTileWide = 4'd13
  } reject_e;

  // Deciding metric of refinement and bi-prediction, JOB_FME[1:0]
  typedef enum logic [1:0] {
    MetricSatd = 2'd0,
    MetricSad = 2'd1
  } metric_e;

  // Stream of an error response, ERR_INFO[3:1]
  typedef enum logic [2:0] {
    ErrSource = 3'd0,
    ErrQp = 3'd1,
    ErrStripL0 = 3'd2,
    ErrStripL1 = 3'd3,
    ErrFieldIn = 3'd4,
    ErrFieldOut = 3'd5
  } err_stream_e;

  // One error response, reported to tme_regs with a valid pulse
  typedef struct packed {
    err_stream_e            stream;
    logic [1:0]             resp;
    logic [AxiAddrBits-1:0] addr;
  } err_report_t;

  // CTU token passed between pipeline stages
  typedef struct packed {
    logic [CtuColBits-1:0] ctu_x;
    logic [CtuRowBits-1:0] ctu_y;
    logic                  last_col;
    logic                  last_row;
    logic                  src_err;
    logic                  strip_err;
    logic                  field_err;
  } ctu_token_t;

  // Tag of one candidate through the array, SAD tree and trackers
  typedef struct packed {
    unit_e      unit;
    imv_t       mv;
    logic [2:0] step;
    logic       drain;
  } cand_tag_t;

  // Array command from the sequencer to the H/V array
  typedef enum logic [1:0] {
    ArrReload = 2'd0,
    ArrShift = 2'd1,
    ArrTranspose = 2'd2,
    ArrRelease = 2'd3
  } arr_op_e;

  typedef enum logic [1:0] {
    DirDown = 2'd0,
    DirLeft = 2'd1,
    DirRight = 2'd2
  } arr_dir_e;

  typedef struct packed {
    arr_op_e               op;
    arr_dir_e              dir;
    logic                  two;
    logic                  eval;
    logic [CtuColBits-1:0] ctu_x;
    logic [CtuRowBits-1:0] ctu_y;
    cand_tag_t             tag;
  } arr_cmd_t;

  // Read engine streams, indexed by ARID
  localparam int unsigned RdStreams = 4;
  localparam int unsigned RdMaxBeats = 16;

  // Tag bit of a stream 0 read that fetches the QP byte rather than source rows
  localparam int unsigned QpTagBit = 15;

  // Read engine request and returned beat
  typedef struct packed {
    logic [AxiAddrBits-1:0] addr;
    logic [4:0]             beats;
    logic [15:0]            tag;
  } rd_req_t;

  typedef struct packed {
    logic [15:0]               tag;
    logic [4:0]                beat;
    logic                      last;
    logic                      err;
    logic [AxiMaxDataBits-1:0] data;
  } rd_beat_t;

  // Co-located motion-field entry, 16 bytes in memory
  typedef struct packed {
    logic [55:0]      reserved;
    logic [5:0]       reserved_flags;
    logic             valid_l1;
    logic             valid_l0;
    qmv_t             mv_l1;
    qmv_t             mv_l0;
  } field_entry_t;

  // Predictors handed to the sequencer, per unit
  typedef struct packed {
    imv_t spatial;
    imv_t temporal;
    imv_t mvp;
  } unit_start_t;

  // Per-PU result from the trackers or refinement
  typedef struct packed {
    qmv_t                  mv;
    logic [SadBits-1:0]    sad;
    logic [SadBits-1:0]    satd;
    logic [CostBits-1:0]   cost;
    logic                  refined;
    logic                  satd_valid;
  } pu_result_t;

  // Record entry, one 128-bit beat
  typedef struct packed {
    logic [6:0]              reserved;
    logic [PuIndexBits-1:0]  pu_index;
    logic                    satd_valid;
    logic                    refined;
    logic                    in_picture;
    logic                    valid;
    logic [CostBits-1:0]     cost;
    logic [SadBits-1:0]      satd;
    logic [SadBits-1:0]      sad;
    qmv_t                    mv;
  } entry_t;

  // One 8x8 block of a lane's final 2Nx2N prediction, handed to tme_bi. pred holds the 14-bit
  // intermediate samples and src the source samples, both in raster order inside the block.
  typedef struct packed {
    logic                                       valid;
    logic [BiEntryBits-1:0]                     entry;
    logic                                       first;
    logic                                       last;
    qmv_t                                       mv;
    logic [MvdBitsWidth-1:0]                    mvd_bits;
    logic [63:0][PredBits-1:0]                  pred;
    logic [63:0][MaxSampleBits-1:0]             src;
  } bi_block_t;

  // Bi-prediction result of one 2Nx2N PU
  typedef struct packed {
    logic                  valid;
    qmv_t                  mv_l1;
    qmv_t                  mv_l0;
    logic [BiSadBits-1:0]  sad;
    logic [BiSatdBits-1:0] satd;
    logic [BiCostBits-1:0] cost;
  } bi_result_t;

  // Bi-prediction record entry, one 128-bit beat
  typedef struct packed {
    logic [PuIndexBits-1:0]      pu_index;
    logic                        satd_valid;
    logic                        refined;
    logic                        in_picture;
    logic                        valid;
    logic [BiCostBits-1:0]       cost;
    logic [BiSatdBits-1:0]       satd;
    logic [BiSadBits-1:0]        sad;
    logic signed [BiMvBits-1:0]  l1_y;
    logic signed [BiMvBits-1:0]  l1_x;
    logic signed [BiMvBits-1:0]  l0_y;
    logic signed [BiMvBits-1:0]  l0_x;
  } bi_entry_t;

  // Line-buffer update for the row below
  typedef struct packed {
    logic [8:0]      block_col;
    logic [1:0]      valid;
    logic [1:0][QmvBits-1:0] mv_x;
    logic [1:0][QmvBits-1:0] mv_y;
  } line_update_t;


  // Temporal entry of one unit, both lists
  typedef struct packed {
    logic [1:0] valid;
    qmv_t [1:0] mv;
  } temporal_t;

  // What the fetch stage hands to the search stage per CTU
  typedef struct packed {
    ctu_token_t                 token;
    logic [5:0]                 qp;
    temporal_t [NumUnits-1:0]   temporal;
  } fetch_info_t;

  // Settled mark of one CTU, issued in raster order
  typedef struct packed {
    logic [CtuColBits-1:0] ctu_x;
    logic [CtuRowBits-1:0] ctu_y;
    logic                  marked;
    logic                  src_err;
    logic                  strip_err;
    logic                  field_err;
  } mark_t;

  // Search result of one lane for one CTU, handed to the output stage
  typedef struct packed {
    logic                  budget_stop;
    logic [BudgetBits-1:0] cycles;
    logic [5:0]            qp;
    logic [LambdaBits-1:0] lambda;
    qmv_t [NumUnits-1:0]   mvp;
  } search_info_t;

  // tme_win / tme_hv: source and strip beats forwarded to a lane
  typedef enum logic {
    HvSource = 1'b0,
    HvStrip  = 1'b1
  } hv_kind_e;

  // slot is the H ring slot of a strip, or the source buffer in bit 0. row is
  // the source row in the CTU, or the strip row counted from picture row
  // 64 ctu_y - RangeY - 3. last marks the last fetched row.
  typedef struct packed {
    hv_kind_e                  kind;
    logic [2:0]                slot;
    logic [CtuColBits-1:0]     strip;
    logic [CtuColBits-1:0]     ctu_x;
    logic [CtuRowBits-1:0]     ctu_y;
    logic [7:0]                row;
    logic [1:0]                beat;
    logic                      row_end;
    logic                      last;
    logic [AxiMaxDataBits-1:0] data;
  } hv_beat_t;

  // tme_seq: one unit pass and one candidate inside the sequencer
  typedef struct packed {
    unit_e      unit;
    logic [2:0] step;
    logic       drain;
    logic       fine;
    imv_t       start;
    logic [7:0] half_w;
    logic [7:0] half_h;
    logic [7:0] corner;
  } seq_pass_t;

  typedef struct packed {
    cand_tag_t  tag;
    logic       first;
    logic [8:0] cost;
  } seq_cand_t;

  // APB4
  typedef struct packed {
    logic [ApbAddrBits-1:0] paddr;
    logic [2:0]             pprot;
    logic                   psel;
    logic                   penable;
    logic                   pwrite;
    logic [31:0]            pwdata;
    logic [3:0]             pstrb;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  // APB4 request of tme_tile2, whose address bit 12 selects the engine
  localparam int unsigned ApbTile2AddrBits = ApbAddrBits + 1;

  typedef struct packed {
    logic [ApbTile2AddrBits-1:0] paddr;
    logic [2:0]                  pprot;
    logic                        psel;
    logic                        penable;
    logic                        pwrite;
    logic [31:0]                 pwdata;
    logic [3:0]                  pstrb;
  } apb_tile2_req_t;

  // AXI4 address channel, shared by AR and AW
  typedef struct packed {
    logic [AxiIdBits-1:0]   id;
    logic [AxiAddrBits-1:0] addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic [3:0]             cache;
    logic [2:0]             prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [1:0]           resp;
  } axi_b_t;

  // AXI4 at 128 bits, small build
  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } axi128_w_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [127:0]         data;
    logic [1:0]           resp;
    logic                 last;
  } axi128_r_t;

  typedef struct packed {
    axi_ax_t   aw;
    logic      aw_valid;
    axi128_w_t w;
    logic      w_valid;
    logic      b_ready;
    axi_ax_t   ar;
    logic      ar_valid;
    logic      r_ready;
  } axi128_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    axi_b_t    b;
    logic      b_valid;
    logic      ar_ready;
    axi128_r_t r;
    logic      r_valid;
  } axi128_rsp_t;

  // AXI4 at 256 bits, large build
  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } axi256_w_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [255:0]         data;
    logic [1:0]           resp;
    logic                 last;
  } axi256_r_t;

  typedef struct packed {
    axi_ax_t   aw;
    logic      aw_valid;
    axi256_w_t w;
    logic      w_valid;
    logic      b_ready;
    axi_ax_t   ar;
    logic      ar_valid;
    logic      r_ready;
  } axi256_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    axi_b_t    b;
    logic      b_valid;
    logic      ar_ready;
    axi256_r_t r;
    logic      r_valid;
  } axi256_rsp_t;

  // AXI4-Stream record port
  typedef struct packed {
    logic [RecordBits-1:0] tdata;
    logic                  tlast;
    logic                  tvalid;
  } rec_req_t;

  typedef struct packed {logic tready;} rec_rsp_t;

  // Signed Exp-Golomb length of one MVD component in quarter samples
  function automatic logic [5:0] eg_bits(logic signed [QmvBits:0] v);
    logic [QmvBits+1:0] u;
    logic [5:0] msb;
    u = (v > 0) ? {v, 1'b0} : (QmvBits + 2)'(1 - 2 * v);
    msb = '0;
    for (int i = 0; i < QmvBits + 2; i++) begin
      if (u[i]) msb = 6'(i);
    end
    return 6'(2 * msb + 1);
  endfunction

endpackage
