package sol_tracker_pkg;

  import sol_pkg::*;

  // line buffer read ports
  localparam int unsigned LBUF_PORT_RDATA = 0;
  localparam int unsigned LBUF_PORT_ARRAY = 1;
  localparam int unsigned LBUF_PORT_STAGE = 2;
  localparam int unsigned LBUF_PORT_ARRAY_ODD = 3;
  localparam int unsigned LBUF_PORTS = 4;

  // array write stages, one for the even and one for the odd sub-banks
  localparam int unsigned WRITE_STAGES = 2;
  localparam int unsigned WRITE_QUEUE = 2;

  localparam int unsigned CREDIT_W = $clog2(TRACKERS + 1);

  // lines that new requests wait for, those of the memory unit and of the relocation slots
  localparam int unsigned HELD_LINES = MEM_LINES + RELOC_SLOTS;

  // acknowledgement queue
  // An acknowledgement pushed while fewer than ACK_EARLY are queued returns its credit at the
  // free, any other one when it is sent. Those holding a credit are at most the offered
  // trackers (all but the one kept for internal requests), so the slots cannot overflow.
  localparam int unsigned ACK_EARLY = 16;
  localparam int unsigned ACK_SLOTS = TRACKERS - 1 + ACK_EARLY;
  localparam int unsigned ACK_SLOT_W = $clog2(ACK_SLOTS);
  localparam int unsigned ACK_COUNT_W = $clog2(ACK_SLOTS + 1);
  typedef logic [ACK_COUNT_W-1:0] ack_count_t;

  // tracker index of a queued acknowledgement, outside the trackers so that no delivery is
  // reported for it
  localparam trk_id_t ACK_TRACKER = trk_id_t'(TRACKERS);

  typedef struct packed {
    logic      credit;
    logic      evict;
    core_id_t  core;
    txn_t      txn;
    rsp_kind_e kind;
  } ack_t;

  // dataless responses come from general trackers only
  localparam int unsigned GENERAL_W = GENERAL_TRACKERS > 1 ? $clog2(GENERAL_TRACKERS) : 1;
  typedef logic [GENERAL_TRACKERS-1:0] general_vec_t;
  typedef logic [GENERAL_W-1:0] general_id_t;

  // dataless response in a core's output stage, a queued acknowledgement when ack is set
  typedef struct packed {
    logic      ack;
    logic      credit;
    logic      evict;
    trk_id_t   tracker;
    txn_t      txn;
    rsp_kind_e kind;
  } rsp_stage_t;

  typedef enum logic [2:0] {
    ENTRY_FREE       = 3'd0,
    ENTRY_WAIT       = 3'd1,
    ENTRY_LOOKUP     = 3'd2,
    ENTRY_DIR_VICTIM = 3'd3,
    ENTRY_SERVE      = 3'd4
  } entry_state_e;

  typedef enum logic [1:0] {
    SNP_JOB_PRIMARY    = 2'd0,
    SNP_JOB_VICTIM     = 2'd1,
    SNP_JOB_DIR_VICTIM = 2'd2
  } snp_job_e;

  typedef enum logic [1:0] {
    CHAN_NONE  = 2'd0,
    CHAN_RDATA = 2'd1,
    CHAN_RSP   = 2'd2,
    CHAN_ACK   = 2'd3
  } rsp_chan_e;

  typedef enum logic [2:0] {
    OUT_IDLE      = 3'd0,
    OUT_WAIT      = 3'd1,
    OUT_OFFER     = 3'd2,
    OUT_SENT      = 3'd3,
    OUT_DELIVERED = 3'd4
  } out_state_e;

  // state of one tracker, all zero after reset
  typedef struct packed {
    entry_state_e state;
    slc_req_t req;

    // operation issue
    logic   op_req;
    logic   op_busy;
    logic   replay_wait;
    logic   kick_seen;
    tp_op_e op_kind;
    // an operation of the current request was granted, so a hold no longer parks it
    logic   issued;
    // no operation granted yet while a slot holds, registered to keep the hold off the issue path
    logic   parked;

    // lines and locations
    logic sec_valid;
    line_t sec_line;
    loc_rec_t loc;
    set_t data_set;
    way_t way;
    logic way_valid;
    dir_way_t dir_way;
    logic dir_created;
    dir_way_t dvic_way;
    logic dvic_dirty;
    logic dvic_absent;
    // relocated line that the read moves out of the way it needs, and whether it is dropped
    logic move_on;
    logic move_drop;
    // the read moves a line on, kept through the classic path where move_on clears
    logic moving;
    // a home pass cleared the moved line's pointer and the take has not handed it to a slot
    logic owed;
    // way freed by the take of a move-on, until the read's next done or move-on result
    way_rec_t reserve;

    // snoop jobs
    logic prim_pend;
    logic vic_pend;
    logic dvic_pend;
    logic snp_busy;
    snp_job_e snp_job;
    snp_op_e snp_op;
    core_vec_t prim_targets;
    core_vec_t vic_targets;

    // fill and array data
    logic             ar_req;
    logic             fill_wait;
    logic [BEATS-1:0] fill_beats;
    logic             fill_err;
    logic             array_wait;
    logic             fill_after_snoop;

    // victim writeback entry
    wb_id_t vic_wb;
    logic   vic_llc_dirty;
    logic   rel_req;
    logic   rel_drop;

    // array writes from the line buffer
    logic             wr_need;
    logic [BEATS-1:0] wr_pend;
    logic [BEATS-1:0] wr_queued;
    logic             wr_sec;
    logic             wr_mem;
    set_t             wr_set;
    way_t             wr_way;

    // relocated line to take out of its way once the entry is gone
    logic ret_pend;
    logic ret_dirty;
    set_t ret_set;
    way_t ret_way;
    // second pass after a snoop, of an internal request or of a WriteBack in a marked set
    logic pass_again;
    logic pass_snooped;
    logic pass_dirty;

    // internal request
    logic      maint;
    maint_op_e maint_op;
    logic      evacuate;
    logic      maint_absent;
    logic      mem_wait;

    // response
    out_state_e out;
    rsp_chan_e chan;
    rsp_kind_e kind;
    grant_e grant;
    logic err;
    logic early;
  } entry_t;

  // what the response path reads from one tracker
  typedef struct packed {
    logic      rdata_offer;
    logic      rdata_early;
    logic      rsp_offer;
    core_id_t  core;
    txn_t      txn;
    grant_e    grant;
    logic      err;
    rsp_kind_e kind;
  } trk_rsp_t;

  typedef struct packed {
    snp_op_e   op;
    line_t     line;
    core_vec_t targets;
  } trk_snp_t;

  // array write of one line buffer beat, or a beat for a writeback entry when mem is set
  typedef struct packed {
    set_t   set;
    way_t   way;
    logic   mem;
    wb_id_t wb_entry;
  } trk_wr_t;

  // beat for a writeback entry on its way to the memory unit
  typedef struct packed {
    trk_id_t     tracker;
    mem_wbdata_t beat;
  } trk_mem_out_t;

  // array write on its way to the data unit
  typedef struct packed {
    trk_id_t  tracker;
    data_wr_t wr;
  } trk_wr_out_t;

  // secondary line that a tracker takes from the result in this cycle
  typedef struct packed {
    logic    valid;
    trk_id_t tracker;
    line_t   line;
  } sec_set_t;

  function automatic tp_op_e tp_op_of(req_op_e op);
    unique case (op)
      REQ_EVICT: return TP_EVICT;
      REQ_WRITEBACK: return TP_WRITEBACK;
      default: return TP_READ;
    endcase
  endfunction

endpackage
