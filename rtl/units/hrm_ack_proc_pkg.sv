// =============================================================================
// hrm_ack_proc_pkg.sv : acknowledgment processor internal types
// =============================================================================

package hrm_ack_proc_pkg;

  import hrm_pkg::*;

  // EACK bitmaps, bit i for PSN base + 1 + i of its window
  typedef struct packed {
    logic [EACK_DATA_BM-1:0] data_ack;
    logic [EACK_DATA_BM-1:0] data_rx;
    logic [EACK_REQ_BM-1:0]  req_rx;
    logic [EACK_REQ_BM-1:0]  req_ack;   // req_rx of an unordered connection
    logic [EACK_DATA_BM-1:0] pdata_ack;
  } ack_bm_t;

  localparam int unsigned BM_IDX_W = $clog2(EACK_DATA_BM);

  // Bits of window w: those that report a packet received, or only those
  // that report it acknowledged. A request is acknowledged only in RSN
  // order on an ordered connection, so there req_rx reports it received
  // alone.
  function automatic logic [EACK_DATA_BM-1:0] bm_bits(ack_bm_t b, win_e w, logic rx);
    case (w)
      WIN_REQ:   return EACK_DATA_BM'(rx ? b.req_rx : b.req_ack);
      WIN_PDATA: return b.pdata_ack;
      default:   return rx ? (b.data_rx | b.data_ack) : b.data_ack;
    endcase
  endfunction

  // Index of the highest bit set, by a tree of pairs so that the depth
  // grows by one select per level
  function automatic logic [BM_IDX_W-1:0] bm_top(logic [EACK_DATA_BM-1:0] bits);
    logic [EACK_DATA_BM-1:0]               any;
    logic [EACK_DATA_BM-1:0][BM_IDX_W-1:0] idx;
    any = bits;
    idx = '0;
    for (int l = 0; l < BM_IDX_W; l++) begin
      for (int i = 0; i < (EACK_DATA_BM >> (l + 1)); i++) begin
        idx[i] = any[2*i+1] ? (idx[2*i+1] | BM_IDX_W'(1 << l)) : idx[2*i];
        any[i] = any[2*i+1] || any[2*i];
      end
    end
    return idx[0];
  endfunction

  // An ACK reduced to the fields the release path uses
  typedef struct packed {
    conn_t              conn;
    gen_t               gen;       // dst_cid.gen of the packet
    time_t              arrival;
    seq_t [NUM_WIN-1:0] cum;       // reported base of each window
    win_e               echo_win;
    time_t              echo_t1;
    seq_t               echo_psn;
    time_t              hold_ns;
    ack_bm_t            bm;        // zero in a BACK
    logic               base_rx;   // push at the push-data base received
  } ack_job_t;

  // What a walk does with the link port: release the head, apply the
  // bitmaps (mark) or look for lost packets (loss)
  typedef enum logic [1:0] {
    M_REL  = 2'd0,
    M_MARK = 2'd1,
    M_LOSS = 2'd2
  } walk_mode_e;

  // Jobs of the serial engine
  typedef enum logic [2:0] {
    J_NACK = 3'd1,
    J_RNR  = 3'd2,
    J_DONE = 3'd3,
    J_RTO  = 3'd4,
    J_TD   = 3'd5
  } job_e;

  // States of the serial engine's sequencer
  typedef enum logic [5:0] {
    S_IDLE      = 6'd0,
    S_LOCK      = 6'd1,
    S_CTX       = 6'd2,
    S_DISPATCH  = 6'd3,
    S_SLOT      = 6'd4,
    S_DESC_RD   = 6'd5,
    S_DESC_WAIT = 6'd6,
    S_DESC_CHK  = 6'd7,
    S_CIE_CPL   = 6'd8,
    S_SEND_REF  = 6'd9,
    S_SEND_CMD  = 6'd10,
    S_RTO_NEXT  = 6'd11,
    S_RTO1      = 6'd12,
    S_RTO2      = 6'd13,
    S_RTO3      = 6'd14,
    S_TD_START  = 6'd15,
    S_RK_SET    = 6'd16,
    S_RNR_NEXT  = 6'd17,
    S_RNR_ARM1  = 6'd18,
    S_RNR_ARM2  = 6'd19,
    S_WB        = 6'd20,
    S_EMIT      = 6'd21,
    S_TD_WAIT   = 6'd22,
    S_US_SCAN   = 6'd23,
    S_US_SEND   = 6'd24,
    S_RK_NEXT   = 6'd25,
    S_RK_LINK   = 6'd26,
    S_TP_GO     = 6'd27,
    S_TP        = 6'd28,
    S_CURSOR    = 6'd29,
    S_LAST1     = 6'd30,
    S_LAST2     = 6'd31,
    S_FILL_MARK = 6'd32
  } seq_state_e;

  localparam int unsigned HDR_W = HDR_EACK_B * 8;

  // Packet type a descriptor is sent as
  function automatic pkt_type_e pkt_of(desc_kind_e kind);
    case (kind)
      DK_PULL_REQ:  return PKT_PULL_REQ;
      DK_PULL_DATA: return PKT_PULL_DATA;
      default:      return PKT_PUSH_DATA;
    endcase
  endfunction

  typedef struct packed {
    job_e             kind;
    conn_t            conn;
    gen_t             gen;
    desc_t            desc;
    logic             desc_ok;
    time_t            arrival;
    logic [HDR_W-1:0] hdr;
  } slow_job_t;

  // RNR slot of one window: the kept packet, refused or resent and
  // waiting for its acknowledgment, or passed by a walk to the list tail,
  // which sent the rest of the window, so its acknowledgment starts no resend
  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_REFUSED = 2'd1,
    SLOT_WAITING = 2'd2,
    SLOT_PASSED  = 2'd3
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    seq_t        psn;
    desc_t       desc;
    time_t       expiry;
  } slot_t;

  // The part of a slot the release path reads
  typedef struct packed {
    logic waiting;
    seq_t psn;
  } kept_t;

  // Tests of the serial engine's held context and examined descriptor
  typedef struct packed {
    logic               desc_valid;
    logic               nack_match;
    logic               slot_keep;
    logic [NUM_WIN-1:0] win_busy;
    logic [NUM_WIN-1:0] win_refused;
    logic [NUM_WIN-1:0] win_wait;
    logic [NUM_WIN-1:0] win_waiting;
    logic [NUM_WIN-1:0] win_resend;
    logic [NUM_WIN-1:0] win_need;
    slot_t              rnr_slot;
    tx_win_t            rnr_win;
    tx_win_t            rk_win;
    win_e               rk_next;
    tx_win_t            rk_nwin;
    win_e               rs_next;
    tx_win_t            rs_win;
  } chk_t;

  // Loads of the serial engine's output registers
  typedef struct packed {
    logic          cpl;
    cpl_status_e   cpl_status;
    logic [7:0]    cpl_code;
    logic          send_ref;
    logic          send_cmd;
    pkt_type_e     send_type;
    win_e          send_win;
    seq_t          send_psn;
    logic          send_herr;
    logic          wake;
    logic          rs_wake;
    logic          rue;
    rue_evt_kind_e rue_kind;
    logic          tmr_arm;
    tmr_kind_e     tmr_kind;
    logic          tmr_cancel;
    logic          ctrl;
  } seq_load_t;

  // Window and slot updates of the serial engine's jobs
  typedef struct packed {
    tx_win_t [NUM_WIN-1:0] refuse_win;
    slot_t   [NUM_WIN-1:0] refuse_slots;
    tx_win_t [NUM_WIN-1:0] expiry_win;
    slot_t   [NUM_WIN-1:0] expiry_slots;
    tx_win_t [NUM_WIN-1:0] cursor_win;
    tx_win_t [NUM_WIN-1:0] sent_win;
  } upd_t;

  // Sum of two times and a carry in, with its carry out. It is built from
  // carry-select blocks of eight bits because synthesis makes a plain + one
  // ripple chain, which is too slow at the slow corner.
  localparam int unsigned SUM_BLOCK = 8;

  function automatic logic [TIME_W:0] time_sum(time_t a, time_t b, logic carry_in);
    logic [  TIME_W:0] sum;
    logic [SUM_BLOCK:0] sum0;
    logic [SUM_BLOCK:0] sum1;
    logic               carry;
    carry = carry_in;
    for (int unsigned i = 0; i < TIME_W / SUM_BLOCK; i++) begin
      sum0 = {1'b0, a[i*SUM_BLOCK+:SUM_BLOCK]} + {1'b0, b[i*SUM_BLOCK+:SUM_BLOCK]};
      sum1 = {1'b0, a[i*SUM_BLOCK+:SUM_BLOCK]} + {1'b0, b[i*SUM_BLOCK+:SUM_BLOCK]} + 1'b1;
      sum[i*SUM_BLOCK+:SUM_BLOCK] = carry ? sum1[SUM_BLOCK-1:0] : sum0[SUM_BLOCK-1:0];
      carry = carry ? sum1[SUM_BLOCK] : sum0[SUM_BLOCK];
    end
    sum[TIME_W] = carry;
    return sum;
  endfunction

  function automatic time_t time_add(time_t a, time_t b);
    return time_t'(time_sum(a, b, 1'b0));
  endfunction

  function automatic time_t time_sub(time_t a, time_t b);
    return time_t'(time_sum(a, ~b, 1'b1));
  endfunction

  // Sequence difference a - b, on the same adder
  function automatic seq_t seq_sub(seq_t a, seq_t b);
    return seq_t'(time_sum(TIME_W'(a), ~TIME_W'(b), 1'b1));
  endfunction

  // Expiry a at or before b, over the wrapping 32-bit time
  function automatic logic time_le(time_t a, time_t b);
    time_t diff;
    diff = time_sub(b, a);
    return !diff[TIME_W-1];
  endfunction

endpackage
