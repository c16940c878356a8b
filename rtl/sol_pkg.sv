`ifndef SOL_LLC_SET_BITS
`define SOL_LLC_SET_BITS 12
`endif
`ifndef SOL_DIR_SET_BITS
`define SOL_DIR_SET_BITS (`SOL_LLC_SET_BITS - 1)
`endif
`ifndef SOL_NUM_CORES
`define SOL_NUM_CORES 16
`endif
`ifndef SOL_GENERAL_TRACKERS
`define SOL_GENERAL_TRACKERS 48
`endif
`ifndef SOL_EVICT_TRACKERS
`define SOL_EVICT_TRACKERS 12
`endif
`ifndef SOL_WB_ENTRIES
`define SOL_WB_ENTRIES 16
`endif
`ifndef SOL_WRITE_TABLE
`define SOL_WRITE_TABLE 48
`endif
`ifndef SOL_DATA_QUEUE
`define SOL_DATA_QUEUE 8
`endif
`ifndef SOL_RAM_FLOP_MAX_BITS
`define SOL_RAM_FLOP_MAX_BITS 4096
`endif

package sol_pkg;

  // sizes
  localparam int unsigned NUM_CORES = `SOL_NUM_CORES;
  localparam int unsigned CORE_W = $clog2(NUM_CORES);
  localparam int unsigned NUM_SLICES = 8;
  localparam int unsigned SLICE_W = $clog2(NUM_SLICES);
  localparam int unsigned LLC_SET_BITS = `SOL_LLC_SET_BITS;
  localparam int unsigned LLC_SETS = 1 << LLC_SET_BITS;
  localparam int unsigned DIR_SET_BITS = `SOL_DIR_SET_BITS;
  localparam int unsigned DIR_SETS = 1 << DIR_SET_BITS;
  localparam int unsigned LLC_WAYS = 16;
  localparam int unsigned WAY_W = $clog2(LLC_WAYS);
  localparam int unsigned DIR_WAYS = 16;
  localparam int unsigned DIR_WAY_W = $clog2(DIR_WAYS);
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = $clog2(BANKS);
  // trackers that take any request, then those that take only Evict and WriteBack
  localparam int unsigned GENERAL_TRACKERS = `SOL_GENERAL_TRACKERS;
  localparam int unsigned EVICT_TRACKERS = `SOL_EVICT_TRACKERS;
  localparam int unsigned TRACKERS = GENERAL_TRACKERS + EVICT_TRACKERS;
  localparam int unsigned TRK_W = $clog2(TRACKERS);
  localparam int unsigned WB_ENTRIES = `SOL_WB_ENTRIES;
  localparam int unsigned WB_W = $clog2(WB_ENTRIES);
  localparam int unsigned WRITE_TABLE = `SOL_WRITE_TABLE;
  localparam int unsigned DATA_QUEUE = `SOL_DATA_QUEUE;
  localparam int unsigned DATA_QUEUE_W = $clog2(DATA_QUEUE);
  localparam int unsigned WT_W = $clog2(WRITE_TABLE);
  localparam int unsigned NUM_PARTS = 16;
  localparam int unsigned PART_W = $clog2(NUM_PARTS);
  // largest single-port RAM built from flops, larger ones take fakeram7 macros
  localparam int unsigned RAM_FLOP_MAX_BITS = `SOL_RAM_FLOP_MAX_BITS;

  // addresses and data
  localparam int unsigned PA_W = 48;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned LLC_TAG_W = LINE_W - LLC_SET_BITS;
  localparam int unsigned DIR_TAG_W = LINE_W - DIR_SET_BITS;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEATS = 2;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS = BEAT_W / WORD_W;
  localparam int unsigned TXN_W = 6;
  localparam int unsigned HASH_FIELDS = LINE_W / SLICE_W;

  // check bits
  localparam int unsigned DATA_ECC_W = 8;
  localparam int unsigned DATA_CODE_W = WORD_W + DATA_ECC_W;
  localparam int unsigned DATA_ROW_W = WORDS * DATA_CODE_W;
  localparam int unsigned TAG_ECC_W = 7;
  localparam int unsigned DIR_ECC_W = 8;

  // replacement state per row
  localparam int unsigned RRPV_W = 2;
  localparam int unsigned TAG_REPL_W = LLC_WAYS * RRPV_W;
  localparam int unsigned PLRU_W = LLC_WAYS - 1;
  localparam int unsigned DIR_REPL_W = DIR_WAYS - 1;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LLC_SET_BITS-1:0] set_t;
  typedef logic [DIR_SET_BITS-1:0] dir_set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [DIR_WAY_W-1:0] dir_way_t;
  typedef logic [CORE_W-1:0] core_id_t;
  typedef logic [SLICE_W-1:0] slice_id_t;
  typedef logic [TRK_W-1:0] trk_id_t;
  typedef logic [WB_W-1:0] wb_id_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [NUM_CORES-1:0] core_vec_t;
  typedef logic [LLC_WAYS-1:0] way_vec_t;
  typedef logic [DIR_WAYS-1:0] dir_way_vec_t;
  typedef logic [TRACKERS-1:0] trk_vec_t;
  typedef logic [WB_ENTRIES-1:0] wb_mask_t;
  typedef logic [DATA_QUEUE_W:0] data_room_t;
  typedef logic [BEAT_W-1:0] beat_data_t;
  typedef logic [WORDS-1:0] poison_t;

  // core port

  typedef enum logic [2:0] {
    REQ_READ_SHARED = 3'd0,
    REQ_READ_UNIQUE = 3'd1,
    REQ_UPGRADE     = 3'd2,
    REQ_EVICT       = 3'd3,
    REQ_WRITEBACK   = 3'd4
  } req_op_e;

  typedef enum logic {
    GRANT_S = 1'b0,
    GRANT_E = 1'b1
  } grant_e;

  typedef enum logic [1:0] {
    RSP_GRANT_E   = 2'd0,
    RSP_EVICT_ACK = 2'd1,
    RSP_WB_ACK    = 2'd2
  } rsp_kind_e;

  typedef enum logic {
    WDATA_WRITEBACK = 1'b0,
    WDATA_SNOOP     = 1'b1
  } wdata_kind_e;

  typedef enum logic {
    SNP_INVALIDATE = 1'b0,
    SNP_DOWNGRADE  = 1'b1
  } snp_op_e;

  typedef struct packed {
    slice_id_t slice;
    trk_id_t   tracker;
  } snoop_tag_t;

  typedef struct packed {
    req_op_e op;
    line_t   line;
    txn_t    txn;
    part_t   part;
  } core_req_t;

  typedef struct packed {
    wdata_kind_e kind;
    snoop_tag_t  tag;
    logic        beat;
    beat_data_t  data;
  } core_wdata_t;

  typedef struct packed {
    rsp_kind_e kind;
    txn_t      txn;
    logic      err;
  } core_rsp_t;

  typedef struct packed {
    txn_t       txn;
    grant_e     state;
    logic       beat;
    poison_t    poison;
    logic       err;
    beat_data_t data;
  } core_rdata_t;

  typedef struct packed {
    snp_op_e    op;
    line_t      line;
    snoop_tag_t tag;
  } core_snp_t;

  typedef struct packed {
    snoop_tag_t tag;
    logic       held;
    logic       dirty;
  } core_snprsp_t;

  // ingress to slice

  typedef struct packed {
    core_id_t core;
    req_op_e  op;
    line_t    line;
    txn_t     txn;
    part_t    part;
    logic     evict_credit;
  } slc_req_t;

  typedef struct packed {
    core_id_t    core;
    wdata_kind_e kind;
    trk_id_t     tracker;
    logic        beat;
    beat_data_t  data;
  } slc_wdata_t;

  typedef struct packed {
    core_id_t core;
    trk_id_t  tracker;
    logic     held;
    logic     dirty;
  } slc_snprsp_t;

  typedef struct packed {
    trk_id_t     tracker;
    core_rdata_t beat;
  } slc_rdata_t;

  typedef struct packed {
    trk_id_t   tracker;
    core_rsp_t rsp;
  } slc_rsp_t;

  typedef struct packed {
    logic     valid;
    core_id_t core;
  } slc_grant_t;

  // configuration

  typedef enum logic [1:0] {
    POLICY_RELOCATING    = 2'd0,
    POLICY_CLASSIC       = 2'd1,
    POLICY_NON_INCLUSIVE = 2'd2
  } incl_policy_e;

  typedef enum logic {
    REPL_SRRIP = 1'b0,
    REPL_PLRU  = 1'b1
  } repl_policy_e;

  typedef enum logic [1:0] {
    SLICES_8 = 2'd0,
    SLICES_4 = 2'd1,
    SLICES_2 = 2'd2
  } slice_count_e;

  localparam int unsigned RELOC_LIMIT_W = 4;
  localparam int unsigned SNOOP_TIMEOUT_W = 24;

  typedef struct packed {
    incl_policy_e                       incl;
    repl_policy_e                       repl;
    slice_count_e                       slices;
    way_vec_t                           retired;
    logic [NUM_PARTS-1:0][LLC_WAYS-1:0] part_mask;
    logic [RELOC_LIMIT_W-1:0]           reloc_limit;
    logic [SNOOP_TIMEOUT_W-1:0]         snoop_timeout;
  } cfg_t;

  // events and errors

  typedef struct packed {
    logic hit;
    logic miss;
    logic relocation;
    logic incl_victim;
    logic dir_victim;
  } slc_event_t;

  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_DATA_CE       = 4'd1,
    ERR_DATA_UE       = 4'd2,
    ERR_TAG_CE        = 4'd3,
    ERR_TAG_UE        = 4'd4,
    ERR_DIR_CE        = 4'd5,
    ERR_DIR_UE        = 4'd6,
    ERR_AXI_READ      = 4'd7,
    ERR_AXI_WRITE     = 4'd8,
    ERR_SNOOP_TIMEOUT = 4'd9
  } err_kind_e;

  localparam int unsigned SYNDROME_W = 8;

  // location fields are set and way for array errors, line for AXI and snoop errors
  typedef struct packed {
    logic                  valid;
    err_kind_e             kind;
    set_t                  set;
    way_t                  way;
    line_t                 line;
    core_id_t              core;
    logic [SYNDROME_W-1:0] syndrome;
  } err_rec_t;

  typedef enum logic [1:0] {
    ERR_SRC_TAGPIPE = 2'd0,
    ERR_SRC_DATA    = 2'd1,
    ERR_SRC_MEM     = 2'd2,
    ERR_SRC_SNOOP   = 2'd3
  } err_src_e;

  localparam int unsigned ERR_SOURCES = 4;

  // stored entries

  typedef struct packed {
    logic                 valid;
    logic                 dirty;
    logic                 priv;
    logic                 relocated;
    part_t                part;
    logic [LLC_TAG_W-1:0] tag;
    set_t                 home;
  } tag_entry_t;

  localparam int unsigned TAG_ENTRY_W = $bits(tag_entry_t);
  localparam int unsigned TAG_CODE_W = TAG_ENTRY_W + TAG_ECC_W;
  localparam int unsigned TAG_ROW_W = LLC_WAYS * TAG_CODE_W + TAG_REPL_W;

  typedef enum logic {
    DIR_SHARED    = 1'b0,
    DIR_EXCLUSIVE = 1'b1
  } dir_state_e;

  typedef struct packed {
    logic                 valid;
    logic [DIR_TAG_W-1:0] tag;
    dir_state_e           state;
    core_vec_t            sharers;
    logic                 llc_absent;
    logic                 ptr_valid;
    set_t                 ptr_set;
    way_t                 ptr_way;
    logic                 reloc_dirty;
  } dir_entry_t;

  localparam int unsigned DIR_ENTRY_W = $bits(dir_entry_t);
  localparam int unsigned DIR_CODE_W = DIR_ENTRY_W + DIR_ECC_W;
  localparam int unsigned DIR_ROW_W = DIR_WAYS * DIR_CODE_W + DIR_REPL_W;

  // tracker and tag pipeline

  typedef enum logic [3:0] {
    TP_READ         = 4'd0,
    TP_EVICT        = 4'd1,
    TP_WRITEBACK    = 4'd2,
    TP_DIR_RELEASE  = 4'd3,
    TP_UNDO         = 4'd4,
    TP_MOVE_PLACE   = 4'd5,
    TP_MOVE_POINTER = 4'd6,
    TP_MOVE_TAKE    = 4'd7,
    TP_MAINT        = 4'd8,
    TP_WALK         = 4'd9
  } tp_op_e;

  // maintenance command, encoded as in MAINT_CMD.OP
  typedef enum logic [1:0] {
    MAINT_NONE             = 2'd0,
    MAINT_CLEAN            = 2'd1,
    MAINT_INVALIDATE       = 2'd2,
    MAINT_CLEAN_INVALIDATE = 2'd3
  } maint_op_e;

  // an evacuation moves a line out of a retired way, op is then MAINT_CLEAN_INVALIDATE
  typedef struct packed {
    maint_op_e op;
    logic      evacuate;
    line_t     line;
  } maint_req_t;

  // internal requests completed by a slice in one cycle
  typedef logic [$clog2(GENERAL_TRACKERS + 1)-1:0] maint_count_t;

  // target of a command by set and way
  typedef struct packed {
    slice_id_t slice;
    set_t      set;
    way_t      way;
  } maint_target_t;

  // what a walker operation reads, see TP_WALK
  typedef enum logic [2:0] {
    WALK_ENTRY   = 3'd0,
    WALK_RELEASE = 3'd1,
    WALK_POINTER = 3'd2,
    WALK_DIR     = 3'd3,
    WALK_TAGS    = 3'd4
  } walk_mode_e;

  // walker jobs at the full quiesce point
  typedef enum logic [1:0] {
    JOB_NONE   = 2'd0,
    JOB_CACHE  = 2'd1,
    JOB_FLUSH  = 2'd2,
    JOB_ABSENT = 2'd3
  } walk_job_e;

  // jobs a full quiesce runs before its load, JOB_ABSENT ahead of JOB_FLUSH
  typedef struct packed {
    logic         absent;
    logic         flush;
    slice_count_e slices;
    logic         cache;
    maint_op_e    op;
  } quiesce_jobs_t;

  // operations come from trackers or relocation slots, results go back by source and index
  typedef enum logic {
    SRC_TRACKER = 1'b0,
    SRC_SLOT    = 1'b1
  } tp_src_e;

  typedef enum logic [1:0] {
    PLACE_MASK = 2'd0,
    PLACE_ANY  = 2'd1,
    PLACE_HOME = 2'd2,
    PLACE_DROP = 2'd3
  } place_mode_e;

  // set is the row of TP_MOVE_PLACE and TP_MOVE_TAKE and the pointer set of TP_MOVE_POINTER
  typedef struct packed {
    tp_op_e      op;
    tp_src_e     src;
    req_op_e     req;
    line_t       line;
    core_id_t    core;
    part_t       part;
    trk_id_t     tracker;
    logic        dirty;
    set_t        set;
    way_t        way;
    dir_way_t    dir_way;
    logic        way_valid;
    logic        dir_created;
    place_mode_e place;
    maint_op_e   maint;
    logic        snooped;
    walk_mode_e  walk;
    logic        evacuate;
    logic        move_on;
  } tp_op_t;

  typedef enum logic [1:0] {
    RES_DONE = 2'd0,
    RES_REPLAY = 2'd1,
    RES_DIR_VICTIM = 2'd2,
    RES_MOVE_ON = 2'd3
  } tp_status_e;

  typedef struct packed {
    tp_src_e    src;
    trk_id_t    tracker;
    tp_status_e status;
    logic       llc_hit;
    set_t       data_set;
    way_t       way;
    logic       way_valid;
    dir_way_t   dir_way;
    logic       dir_valid;
    logic       dir_created;
    grant_e     grant;
    logic       dataless;
    logic       stale;
    logic       data_read;
    logic       fill;
    logic       poison_err;
    core_vec_t  snp_targets;
    snp_op_e    snp_op;
    logic       vic_valid;
    line_t      vic_line;
    core_vec_t  vic_targets;
    wb_id_t     vic_wb;
    logic       vic_llc_dirty;
    line_t      dvic_line;
    dir_way_t   dvic_way;
    core_vec_t  dvic_targets;
    logic       rel_valid;
    logic       ret_valid;
    logic       ret_dirty;
    logic       mem_write;
    logic       absent;
    logic       dvic_absent;
    logic       cancel;
  } tp_res_t;

  typedef struct packed {
    logic     llc_valid;
    set_t     set;
    way_t     way;
    logic     dir_valid;
    dir_set_t dir_set;
    dir_way_t dir_way;
  } loc_rec_t;

  // a way that a move-on freed, kept from relocation placements until its read's result
  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } way_rec_t;

  // relocation

  localparam int unsigned RELOC_SLOTS = 2;
  localparam int unsigned SLOT_W = $clog2(RELOC_SLOTS);
  localparam int unsigned RELOC_GROUP_SETS = 64;

  typedef logic [SLOT_W-1:0] slot_id_t;

  typedef enum logic {
    MOVE_RELOCATE = 1'b0,
    MOVE_RETURN   = 1'b1
  } move_kind_e;

  typedef struct packed {
    slot_id_t   slot;
    move_kind_e kind;
    line_t      line;
    part_t      part;
    logic       dirty;
    dir_way_t   dir_way;
    logic       drop;
    set_t       source;
  } reloc_take_t;

  // ways of one set that a holding slot's placements found cancelled, locked for every operation
  typedef struct packed {
    logic     valid;
    set_t     set;
    way_vec_t ways;
  } reloc_skip_t;

  // data array

  typedef enum logic [1:0] {
    DEST_TRACKER = 2'd0,
    DEST_WB      = 2'd1,
    DEST_RELOC   = 2'd2
  } data_dest_e;

  typedef struct packed {
    set_t       set;
    way_t       way;
    data_dest_e dest;
    trk_id_t    dest_id;
  } data_rd_t;

  typedef struct packed {
    data_dest_e dest;
    trk_id_t    dest_id;
    logic       beat;
    beat_data_t data;
    poison_t    poison;
  } data_rd_rsp_t;

  typedef struct packed {
    set_t       set;
    way_t       way;
    logic       beat;
    beat_data_t data;
    poison_t    poison;
  } data_wr_t;

  // memory interface

  typedef struct packed {
    trk_id_t tracker;
    line_t   line;
  } mem_ar_t;

  typedef struct packed {
    trk_id_t    tracker;
    logic       beat;
    beat_data_t data;
    poison_t    poison;
    logic       err;
  } mem_fill_t;

  typedef struct packed {
    line_t line;
    logic  auto_release;
  } mem_wb_alloc_t;

  typedef struct packed {
    wb_id_t     entry;
    logic       beat;
    beat_data_t data;
    poison_t    poison;
  } mem_wbdata_t;

  typedef struct packed {
    wb_id_t entry;
    logic   drop;
  } mem_wb_release_t;

  typedef struct packed {
    logic  valid;
    line_t line;
  } mem_line_t;

  localparam int unsigned MEM_LINES = WB_ENTRIES + WRITE_TABLE;

  // axi4

  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_ADDR_W = PA_W;
  localparam int unsigned AXI_DATA_W = BEAT_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_USER_W = WORDS;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
    logic                  user;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
    logic [AXI_USER_W-1:0] user;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
    logic [AXI_USER_W-1:0] user;
  } axi_r_t;

  // apb4 and registers

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // helpers

  function automatic slice_id_t slice_hash(line_t line, slice_count_e count);
    slice_id_t hash;
    hash = '0;
    for (int field = 0; field < HASH_FIELDS; field++) begin
      hash ^= line[field*SLICE_W+:SLICE_W];
    end
    unique case (count)
      SLICES_4: hash[2] = 1'b0;
      SLICES_2: hash[2:1] = 2'b00;
      default:  ;
    endcase
    return hash;
  endfunction

  function automatic set_t line_set(line_t line);
    return line[LLC_SET_BITS-1:0];
  endfunction

  function automatic dir_set_t line_dir_set(line_t line);
    return line[DIR_SET_BITS-1:0];
  endfunction

  function automatic logic [LLC_TAG_W-1:0] line_llc_tag(line_t line);
    return line[LINE_W-1:LLC_SET_BITS];
  endfunction

  function automatic logic [DIR_TAG_W-1:0] line_dir_tag(line_t line);
    return line[LINE_W-1:DIR_SET_BITS];
  endfunction

  function automatic logic [BANK_W-1:0] set_bank(set_t set);
    return set[BANK_W-1:0];
  endfunction

endpackage
