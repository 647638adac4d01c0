// Gairdner-OBE shared definitions

package gob_pkg;

  // Size set
`ifdef GOB_SIZE_FORMAL
  localparam int unsigned NUM_BOOKS = 4;
  localparam int unsigned WIN_TICKS = 16;
  localparam int unsigned ORD_ROWS = 2;
  localparam int unsigned STASH_ENTRIES = 4;
  localparam int unsigned DIR_LOCATES = 64;
  localparam int unsigned FAR_ROWS = 4;
  localparam int unsigned PARK_DEPTH = 8;
`elsif GOB_SIZE_PNR
  localparam int unsigned NUM_BOOKS = 16;
  localparam int unsigned WIN_TICKS = 64;
  localparam int unsigned ORD_ROWS = 128;
  localparam int unsigned STASH_ENTRIES = 32;
  localparam int unsigned DIR_LOCATES = 256;
  localparam int unsigned FAR_ROWS = 64;
  localparam int unsigned PARK_DEPTH = 32;
`else
  localparam int unsigned NUM_BOOKS = 512;
  localparam int unsigned WIN_TICKS = 256;
  localparam int unsigned ORD_ROWS = 8192;
  localparam int unsigned STASH_ENTRIES = 32;
  localparam int unsigned DIR_LOCATES = 65536;
  localparam int unsigned FAR_ROWS = 1024;
  localparam int unsigned PARK_DEPTH = 512;
`endif

  // Books and prices
  localparam int unsigned BOOK_W = (NUM_BOOKS > 1) ? $clog2(NUM_BOOKS) : 1;
  localparam int unsigned LOCATE_W = 16;
  localparam int unsigned PRICE_W = 32;
  localparam int unsigned QTY_W = 32;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned TS_W = 64;
  localparam int unsigned ORDER_ID_W = 64;
  localparam int unsigned RANGE_TICKS = 16384;
  localparam int unsigned OFFSET_W = 14;

  // Window, buckets and level rows
  localparam int unsigned RING_W = $clog2(WIN_TICKS);
  localparam int unsigned WIN_BUCKETS = 4;
  localparam int unsigned BUCKET_TICKS = WIN_TICKS / WIN_BUCKETS;
  localparam int unsigned BUCKET_BITS = $clog2(BUCKET_TICKS);
  localparam int unsigned WIN_POS_W = OFFSET_W - BUCKET_BITS;
  localparam int unsigned LVL_PER_ROW = (BUCKET_TICKS < 16) ? BUCKET_TICKS : 16;
  localparam int unsigned LVL_SLOT_W = $clog2(LVL_PER_ROW);
  localparam int unsigned LVL_ROWS_PER_WIN = WIN_TICKS / LVL_PER_ROW;
  localparam int unsigned LVL_RROW_W = $clog2(LVL_ROWS_PER_WIN);
  localparam int unsigned LVL_ROWS = NUM_BOOKS * LVL_ROWS_PER_WIN;
  localparam int unsigned LVL_ADDR_W = $clog2(LVL_ROWS);
  localparam int unsigned LEVEL_W = QTY_W + CNT_W;
  localparam int unsigned LVL_ROW_W = LVL_PER_ROW * LEVEL_W;

  // Occupancy bitmap
  localparam int unsigned BM_WORD_W = 16;
  localparam int unsigned BM_WORDS = (WIN_TICKS + BM_WORD_W - 1) / BM_WORD_W;
  localparam int unsigned BM_ROW_W = BM_WORDS * BM_WORD_W + BM_WORDS;

  // Top-N cache
  localparam int unsigned TOPN_CACHE = 8;
  localparam int unsigned TOPN_PUB = 5;
  localparam int unsigned NLEV_W = 3;

  // Order table
  localparam int unsigned ORD_BANKS = 4;
  localparam int unsigned ORD_WAYS = 2;
  localparam int unsigned ORD_BANK_W = 2;
  localparam int unsigned ORD_ROW_AW = (ORD_ROWS > 1) ? $clog2(ORD_ROWS) : 1;
  localparam int unsigned ORD_ENTRIES = ORD_BANKS * ORD_ROWS * ORD_WAYS;
  localparam int unsigned STASH_W = $clog2(STASH_ENTRIES);
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned MOTION_SLOTS = 4;
  localparam int unsigned MAX_KICKS = 8;

  // Epoch lookups of the order-table sweeper, one per bank entry and one for the stash
  localparam int unsigned ORD_SWEEP_LOOKUPS = ORD_BANKS * ORD_WAYS + 1;

  // Directory
  localparam int unsigned DIR_PER_ROW = 8;
  localparam int unsigned DIR_ROWS = DIR_LOCATES / DIR_PER_ROW;
  localparam int unsigned DIR_ROW_AW = $clog2(DIR_ROWS);
  localparam int unsigned DIR_ENTRY_W = 10;
  localparam int unsigned DIR_ROW_W = DIR_PER_ROW * DIR_ENTRY_W;

  // Far store
  localparam int unsigned FAR_BANKS = 4;
  localparam int unsigned FAR_WAYS = 4;

  // Epoch lookups of the far-store sweeper, one per way of a row
  localparam int unsigned FAR_SWEEP_LOOKUPS = FAR_WAYS;
  localparam int unsigned FAR_ROW_AW = $clog2(FAR_ROWS);
  localparam int unsigned FAR_BUCKET_TICKS = 64;
  localparam int unsigned FAR_BUCKETS = RANGE_TICKS / FAR_BUCKET_TICKS;
  localparam int unsigned FAR_CNT_W = 7;

  // Park queues and exceptions
  localparam int unsigned PARK_QUEUES = 4;
  localparam int unsigned PARK_Q_W = 2;
  localparam int unsigned PARK_AW = $clog2(PARK_DEPTH);
  localparam int unsigned EXCQ_DEPTH = 64;

  // Pipeline depth, issue at S1 and update beat at S14
  localparam int unsigned STAGES = 14;

  // Clock and AXI4-Lite
  localparam int unsigned AXIL_AW = 16;
  localparam int unsigned AXIL_DW = 32;

  // Identification
  localparam logic [31:0] GOB_ID = 32'h474F_4245;
  localparam logic [31:0] GOB_VERSION = 32'h0001_0000;

  // Event types
  typedef enum logic [3:0] {
    EV_ADD     = 4'd1,
    EV_CANCEL  = 4'd2,
    EV_EXECUTE = 4'd3,
    EV_DELETE  = 4'd4,
    EV_REPLACE = 4'd5,
    EV_CLEAR   = 4'd6,
    EV_LIVE    = 4'd7
  } gob_etype_e;

  // Sides
  localparam logic SIDE_BID = 1'b0;
  localparam logic SIDE_ASK = 1'b1;

  // Exception reasons
  typedef enum logic [3:0] {
    EXC_NONE           = 4'd0,
    EXC_UNKNOWN_ID     = 4'd1,
    EXC_DUPLICATE_ADD  = 4'd2,
    EXC_TABLE_FULL     = 4'd3,
    EXC_PRICE_RANGE    = 4'd4,
    EXC_BAD_TYPE       = 4'd5,
    EXC_QTY_MISMATCH   = 4'd6,
    EXC_LEVEL_OVERFLOW = 4'd7,
    EXC_FAR_FULL       = 4'd8
  } gob_exc_e;

  // Book states
  typedef enum logic [1:0] {
    ST_LIVE     = 2'd0,
    ST_BUILDING = 2'd1,
    ST_STALE    = 2'd2
  } gob_state_e;

  // Input beat, LSB first from etype
  typedef struct packed {
    logic [TS_W-1:0]       timestamp;
    logic [SEQ_W-1:0]      seq;
    logic [QTY_W-1:0]      qty;
    logic [PRICE_W-1:0]    price;
    logic [ORDER_ID_W-1:0] order_id;
    logic [LOCATE_W-1:0]   locate;
    logic [7:0]            reserved;
    logic [2:0]            flags;
    logic                  side;
    logic [3:0]            etype;
  } gob_event_t;

  // Update beat, depth[0] is the second level
  typedef struct packed {
    logic [CNT_W-1:0]    count;
    logic [QTY_W-1:0]    qty;
    logic [OFFSET_W-1:0] distance;
  } gob_upd_depth_t;

  typedef struct packed {
    logic [23:0]          reserved;
    gob_upd_depth_t [3:0] depth;
    logic [CNT_W-1:0]     best_count;
    logic [QTY_W-1:0]     best_qty;
    logic [PRICE_W-1:0]   best_price;
    logic [TS_W-1:0]      timestamp;
    logic [SEQ_W-1:0]     seq;
    logic [31:0]          msg_seq;
    logic [NLEV_W-1:0]    nlevels;
    logic                 gap;
    logic [1:0]           state;
    logic                 side;
    logic [8:0]           book;
    logic [LOCATE_W-1:0]  locate;
  } gob_update_t;

  // Published view of one book side
  typedef struct packed {
    logic [NLEV_W-1:0]    nlevels;
    logic [PRICE_W-1:0]   best_price;
    logic [QTY_W-1:0]     best_qty;
    logic [CNT_W-1:0]     best_count;
    gob_upd_depth_t [3:0] depth;
  } gob_view_t;

  localparam int unsigned VIEW_W = $bits(gob_view_t);

  // One aggregate level
  typedef struct packed {
    logic [QTY_W-1:0] qty;
    logic [CNT_W-1:0] count;
  } gob_level_t;

  // One far level pulled into a cache
  localparam int unsigned PULL_LEVELS = TOPN_CACHE;

  typedef struct packed {
    logic                valid;
    logic [OFFSET_W-1:0] offset;
    gob_level_t          value;
  } gob_pulled_t;

  // Order-table entry
  typedef struct packed {
    logic                  valid;
    logic [EPOCH_W-1:0]    epoch;
    logic [8:0]            book;
    logic                  side;
    logic [PRICE_W-1:0]    price;
    logic [QTY_W-1:0]      qty;
    logic [ORDER_ID_W-1:0] order_id;
  } gob_ord_entry_t;

  localparam int unsigned ORD_ENTRY_W = $bits(gob_ord_entry_t);

  // Order-table location
  typedef struct packed {
    logic                  in_stash;
    logic [STASH_W-1:0]    stash_idx;
    logic [ORD_BANK_W-1:0] bank;
    logic [ORD_ROW_AW-1:0] row;
    logic                  way;
  } gob_ord_loc_t;

  // Slot kinds
  typedef enum logic [1:0] {
    SLOT_IDLE        = 2'd0,
    SLOT_EVENT       = 2'd1,
    SLOT_REPLACE_ADD = 2'd2,
    SLOT_ENGINE      = 2'd3
  } gob_slot_kind_e;

  // Engines that own slots
  typedef enum logic [1:0] {
    ENG_RECENTER0 = 2'd0,
    ENG_RECENTER1 = 2'd1,
    ENG_SNAP      = 2'd2,
    ENG_FAR_PULL  = 2'd3
  } gob_engine_e;

  localparam int unsigned ENGINES = 4;

  // Work of one engine slot, carried with the slot from issue
  // The book is quiet or parked for every row access, so no forwarding covers these accesses.
  typedef struct packed {
    logic [BOOK_W-1:0]     book;
    logic                  side;
    logic                  lvl_re;
    logic [LVL_RROW_W-1:0] rrow;
    logic                  lvl_we;
    logic                  lvl_zero;
    logic [LVL_RROW_W-1:0] wrow;
    logic                  side_re;
    logic                  side_we;
    logic                  side_zero;
    logic                  pull_merge;
    logic                  fill_re;
    logic [LVL_RROW_W-1:0] fill_row;
  } gob_eng_cmd_t;

  // Far store operations of the engines
  typedef enum logic [1:0] {
    FAR_LOOKUP  = 2'd0,
    FAR_INSERT  = 2'd1,
    FAR_DELETE  = 2'd2,
    FAR_NEAREST = 2'd3
  } gob_far_op_e;

  // One pipeline slot, each field group filled at the stage named
  typedef struct packed {
    // S1 issue
    logic                valid;
    gob_slot_kind_e      kind;
    logic                replay;
    logic [PARK_Q_W-1:0] park_queue;
    gob_engine_e         engine;
    gob_eng_cmd_t        eng;
    gob_event_t          evt;
    // S3 book
    logic                tracked;
    logic [BOOK_W-1:0]   book;
    logic                gap;
    logic [EPOCH_W-1:0]  epoch;
    logic                parked;
    // S4 and S5 order resolve
    gob_exc_e            exc;
    logic                ord_hit;
    gob_ord_loc_t        ord_loc;
    logic                repl_ok;
    // S5 level operation
    logic                lvl_valid;
    logic                side;
    logic [OFFSET_W-1:0] offset;
    logic                lvl_add;
    logic [QTY_W-1:0]    lvl_qty;
    logic                lvl_cnt;
    // S11 level result
    logic                lvl_overflow;
    logic                far_full;
  } gob_slot_t;

  // Grant of the RAM wrapper's second read port, shared by its behavioural and tiled forms. A
  // built port is granted while the main read is idle or, with sub-banks, reads another
  // sub-bank (the top address bits).
  function automatic logic ram_read2_grant(
      input bit read2, input int unsigned subbanks, input int unsigned addr_w, input logic re,
      input logic [31:0] raddr, input logic re2, input logic [31:0] raddr2);
    int unsigned shift;
    if (!read2) begin
      return 1'b0;
    end
    if (subbanks <= 1) begin
      return re2 && !re;
    end
    shift = addr_w - unsigned'($clog2(subbanks));
    return re2 && (!re || ((raddr >> shift) != (raddr2 >> shift)));
  endfunction

  // Directory entry
  typedef struct packed {
    logic       valid;
    logic [8:0] book;
  } gob_dir_entry_t;

endpackage
