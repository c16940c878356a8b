package sol_ingress_pkg;

  import sol_pkg::*;

  // queue sizes
  localparam int unsigned REQ_QUEUE_DEPTH = 2;
  localparam int unsigned EVICT_QUEUE_DEPTH = 2;
  localparam bit REQ_QUEUE_BYPASS = 1'b0;
  localparam int unsigned WB_RECORDS = 2;
  localparam int unsigned WB_UNSENT_LIMIT = 2;
  localparam int unsigned WB_BUFFER_DEPTH = WB_UNSENT_LIMIT * BEATS;
  localparam int unsigned SNOOP_BUFFER_DEPTH = BEATS;
  localparam int unsigned RDATA_QUEUE_DEPTH = 4;
  localparam int unsigned RSP_QUEUE_DEPTH = 3;
  localparam int unsigned SNP_QUEUE_DEPTH = 3;
  localparam int unsigned PORT_OPEN_LIMIT = 16;
  localparam int unsigned CREDIT_W = $clog2(GENERAL_TRACKERS + 1);
  localparam int unsigned EVICT_CREDIT_W = $clog2(EVICT_TRACKERS + 1);

  // eviction queue entry with its home slice
  typedef struct packed {
    slice_id_t slice;
    slc_req_t  req;
  } ingress_req_t;

  // write data beat with its destination
  typedef struct packed {
    slice_id_t  slice;
    slc_wdata_t wdata;
  } ingress_wdata_t;

  // output queue entries keep the source for the delivery report
  typedef struct packed {
    slice_id_t  slice;
    logic       last;
    slc_rdata_t msg;
  } ingress_rdata_t;

  typedef struct packed {
    slice_id_t slice;
    slc_rsp_t  msg;
  } ingress_rsp_t;

  typedef struct packed {
    logic      valid;
    slice_id_t slice;
    trk_id_t   tracker;
  } delivery_t;

endpackage
