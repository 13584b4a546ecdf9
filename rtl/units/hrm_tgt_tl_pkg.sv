// =============================================================================
// hrm_tgt_tl_pkg.sv : target transaction layer internal types
// =============================================================================

package hrm_tgt_tl_pkg;

  import hrm_pkg::*;

  // Receive context operations of the target layer
  typedef enum logic [3:0] {
    TOP_PUSH_ACC  = 4'd0,  // ULP accepted a push
    TOP_PUSH_RNR  = 4'd1,  // ULP not ready for a push
    TOP_PUSH_CIE  = 4'd2,  // ULP completed a push in error
    TOP_ACC       = 4'd3,  // initiator layer took pull data
    TOP_PULL_RNR  = 4'd4,  // ULP not ready for a pull, ordered connection
    TOP_REDLV     = 4'd5,  // may a parked pull go out again
    TOP_CIE_AGAIN = 4'd6,  // push arrived again for a CIE record
    TOP_FILL      = 4'd7,  // fill of a CIE record
    TOP_FILL_DUP  = 4'd8,  // fill of a push still at the ULP
    TOP_CLOSE     = 4'd9,  // has a torn-down connection closed its receive side
    TOP_PULL_ANS  = 4'd10, // ULP answered an ordered pull other than by RNR
    TOP_PULL_TMO  = 4'd11, // target timer answered an ordered pull
    TOP_PULL_PASS = 4'd12  // may the expected RSN pass a timed-out pull
  } tctx_op_e;

  typedef struct packed {
    tctx_op_e    op;
    conn_t       conn;
    gen_t        gen;
    seq_t        psn;
    seq_t        rsn;
    logic [31:0] handle;
    logic [63:0] t1;
    time_t       arrival;
    logic [7:0]  code;
    logic [31:0] retry_ns;
    logic        ack_req;   // acknowledge at once
    logic [7:0]  slot;
  } tctx_op_t;

  // A push delivered to the ULP and not yet answered
  typedef struct packed {
    conn_t       conn;
    gen_t        gen;
    logic        ordered;
    seq_t        psn;
    seq_t        rsn;
    logic [31:0] handle;
    logic [63:0] t1;
    time_t       arrival;
    logic        ack_req;
  } slot_t;

  // Push answered TRSP_CIE, kept in its slot until its fill or teardown
  typedef struct packed {
    conn_t      conn;
    gen_t       gen;
    seq_t       psn;
    logic [7:0] code;
  } cie_rec_t;

  // A pull handle carries the low RSN bits above the descriptor, so an
  // answer that arrives after its descriptor was reused on the same
  // connection does not match the new pull.
  localparam int unsigned HTAG_W = 29 - DESC_W;

  typedef logic [HTAG_W-1:0] htag_t;

  function automatic logic [28:0] pull_index(desc_t desc, htag_t tag);
    return {tag, desc};
  endfunction

  // Target pull descriptor state
  typedef enum logic [1:0] {
    DS_NONE   = 2'd0,
    DS_AT_ULP = 2'd1,  // delivered, waiting for the answer
    DS_PARKED = 2'd2,  // refused, or timed out and kept on its list
    DS_BUSY   = 2'd3   // re-delivery in progress
  } dstate_e;

  // Serial of a delivery in the timeout queue, unique among the entries
  // the queue can hold and the re-deliveries not yet presented
  localparam int unsigned TSER_W = DESC_W + 1;

  typedef logic [TSER_W-1:0] tser_t;

  // Per-descriptor match word, written at delivery
  typedef struct packed {
    dstate_e st;
    logic    ordered;
    conn_t   conn;
    gen_t    gen;
    seq_t    rsn;
    tser_t   serial;   // delivery in the timeout queue
    logic    spilled;  // its target timer moved to the wheel
    logic    listed;   // on its connection's list of parked pulls
    logic    due;      // delay passed while not at the list head
    logic    answered; // parked after a target timeout, never delivered again
  } dword_t;

  // Head of the timeout queue, checked by the match
  typedef struct packed {
    desc_t desc;
    tser_t serial;
    logic spill;  // queue full: arm the wheel for the deadline
    time_t deadline;
  } tq_op_t;

  // Parked pull whose re-delivery delay has passed, or the head of a list
  // of parked pulls that has left it
  typedef struct packed {
    desc_t  desc;
    dword_t word;
    logic   pop;
  } xjob_t;

  // Pull refused with RNR and parked by the match, or an ordered pull
  // answered otherwise whose answer updates rx_ctx
  typedef struct packed {
    desc_t       desc;
    dword_t      word;
    logic [15:0] delay_us;
    logic        answered;
    logic        timer;     // answered by the target timer
  } njob_t;

  // Retry delay of an RNR answer, floored at REG_RNR_MIN
  function automatic time_t rnr_retry_ns(logic [15:0] delay_us, time_t min_ns);
    time_t ns;
    ns = (time_t'(delay_us) << 10) - (time_t'(delay_us) << 4) - (time_t'(delay_us) << 3);
    return (ns > min_ns) ? ns : min_ns;
  endfunction

  // Pull response to be queued on pdata_q
  typedef struct packed {
    desc_t       desc;
    conn_t       conn;
    htag_t       tag;
    logic        accept;  // TRSP_ACCEPT, owes a release
    logic        cancel;  // answered, so the target timer goes
    logic        cie;
    logic        timer;   // target timer expiry
    logic        keep;    // the list entry drops the transaction reference
    logic [7:0]  code;
    logic [63:0] addr;
    len_t        len;
  } rjob_t;

endpackage
