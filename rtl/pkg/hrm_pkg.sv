// =============================================================================
// hrm_pkg.sv : shared types, wire format and register map
// =============================================================================

package hrm_pkg;

  // ===========================================================================
  // Size limits
  // ===========================================================================

  // Message fields use the widest legal value, so every build shares one
  // layout. RAM indices use the build's own widths.
  localparam int unsigned CONN_MAX     = 16384;
  localparam int unsigned POOL_MAX     = 4096;
  localparam int unsigned CONN_W       = 14;
  localparam int unsigned DESC_W       = 12;
  localparam int unsigned GEN_W        = 8;
  localparam int unsigned SEQ_W        = 24;
  localparam int unsigned LEN_W        = 14;
  localparam int unsigned TAG_W        = 32;
  localparam int unsigned ULP_HDR_W    = 128;
  localparam int unsigned ADDR_W       = 64;
  localparam int unsigned TS_W         = 64;
  localparam int unsigned TIME_W       = 32;
  localparam int unsigned FLOW_LABEL_W = 20;
  localparam int unsigned DWIN_W       = 11;
  localparam int unsigned RWIN_W       = 9;
  localparam int unsigned MTU_MAX      = 9216;

  // EACK bitmaps, independent of DATA_WIN so builds interoperate
  localparam int unsigned EACK_DATA_BM = 128;
  localparam int unsigned EACK_REQ_BM  = 64;

  // Header sizes in bytes, connection ID included
  localparam int unsigned HDR_SHORT_B  = 32;
  localparam int unsigned HDR_DATA_B   = 64;
  localparam int unsigned HDR_EACK_B   = 96;

  typedef logic [CONN_W-1:0]       conn_t;
  typedef logic [DESC_W-1:0]       desc_t;
  typedef logic [GEN_W-1:0]        gen_t;
  typedef logic [SEQ_W-1:0]        seq_t;
  typedef logic [LEN_W-1:0]        len_t;
  typedef logic [TAG_W-1:0]        tag_t;
  typedef logic [TIME_W-1:0]       time_t;
  typedef logic [FLOW_LABEL_W-1:0] flow_label_t;

  // ===========================================================================
  // Sequence arithmetic
  // ===========================================================================

  // Serial-number comparison over the 24-bit space
  function automatic logic seq_lt(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  function automatic logic seq_le(seq_t a, seq_t b);
    return (a == b) || seq_lt(a, b);
  endfunction

  // Offset of a from base, valid when a is within half the space ahead
  function automatic seq_t seq_off(seq_t a, seq_t base);
    return a - base;
  endfunction

  // ===========================================================================
  // Wire format
  // ===========================================================================

  typedef enum logic [7:0] {
    PKT_PUSH_DATA = 8'h01,
    PKT_PULL_REQ  = 8'h02,
    PKT_PULL_DATA = 8'h03,
    PKT_RESYNC    = 8'h04,
    PKT_BACK      = 8'h05,
    PKT_EACK      = 8'h06,
    PKT_NACK      = 8'h07
  } pkt_type_e;

  typedef enum logic [7:0] {
    NACK_RNR      = 8'h01,
    NACK_CIE      = 8'h02,
    NACK_OOS      = 8'h03,
    NACK_RESOURCE = 8'h04,
    NACK_UNSYNC   = 8'h05
  } nack_kind_e;

  // Kind and code bytes of an error PULL_DATA
  localparam logic [7:0] PD_KIND_REMOTE  = 8'h00;
  localparam logic [7:0] PD_KIND_CIE     = 8'h02;
  localparam logic [7:0] PD_CODE_HOST_RD = 8'h01;
  localparam logic [7:0] PD_CODE_TGT_TMO = 8'h02;

  // Window a packet belongs to. WIN_DATA is the push-data window.
  typedef enum logic [1:0] {
    WIN_DATA  = 2'd0,
    WIN_REQ   = 2'd1,
    WIN_PDATA = 2'd2
  } win_e;

  // Window of a descriptor whose PSN has not been assigned
  localparam win_e WIN_UNSENT = win_e'(2'd3);

  localparam int unsigned NUM_WIN = 3;

  typedef struct packed {
    gen_t        gen;
    logic [23:0] index;
  } wire_cid_t;

  // Flags byte, bit 7 first
  typedef struct packed {
    logic ordered;
    logic ack_req;
    logic retx;
    logic full_resync;
    win_e window;
    logic error;
    logic base_rx;  // BACK, EACK: the push at data_cum is received
  } pkt_flags_t;

  // Bytes 0..31 of every packet
  typedef struct packed {
    wire_cid_t   dst_cid;     // 0..3
    pkt_type_e   pkt_type;    // 4
    pkt_flags_t  flags;       // 5
    logic [7:0]  kind;        // 6, NACK kind
    logic [7:0]  code;        // 7, CIE or ULP error code
    logic [7:0]  rsvd0;       // 8
    seq_t        psn;         // 9..11
    logic [7:0]  rsvd1;       // 12
    seq_t        rsn;         // 13..15
    logic [63:0] timestamp;   // 16..23, send time t1
    logic [31:0] handle;      // 24..27, sender's descriptor
    logic [15:0] length;      // 28..29, payload bytes or pull length
    logic [15:0] rsvd2;       // 30..31
  } hdr_base_t;

  // PUSH_DATA, PULL_REQ, PULL_DATA: base, ULP header and the sender's
  // own descriptor, which a NACK of the packet echoes
  typedef struct packed {
    hdr_base_t            base;        // 0..31
    logic [ULP_HDR_W-1:0] ulp_hdr;     // 32..47
    logic [31:0]          src_handle;  // 48..51
    logic [95:0]          rsvd;        // 52..63
  } hdr_data_t;

  // BACK: cumulative acknowledgment of the three windows
  typedef struct packed {
    wire_cid_t   dst_cid;     // 0..3
    pkt_type_e   pkt_type;    // 4
    pkt_flags_t  flags;       // 5
    seq_t        pdata_cum;   // 6..8, next pull-data PSN not received
    seq_t        data_cum;    // 9..11, next push-data PSN not accepted
    logic [7:0]  rsvd2;       // 12
    seq_t        req_cum;     // 13..15, next request PSN not received
    logic [63:0] echo_t1;     // 16..23
    logic [7:0]  rsvd3;       // 24
    seq_t        echo_psn;    // 25..27
    logic [31:0] hold_ns;     // 28..31
  } hdr_ack_t;

  // EACK: BACK followed by the bitmaps, bit i stands for cum + 1 + i
  typedef struct packed {
    hdr_ack_t                ack;       // 0..31
    logic [EACK_DATA_BM-1:0] data_ack;  // 32..47
    logic [EACK_DATA_BM-1:0] data_rx;   // 48..63
    logic [EACK_REQ_BM-1:0]  req_rx;    // 64..71
    logic [EACK_DATA_BM-1:0] pdata_ack; // 72..87
    logic [63:0]             rsvd;      // 88..95
  } hdr_eack_t;

  // NACK: echoes the refused packet's PSN, RSN and handle
  typedef struct packed {
    wire_cid_t   dst_cid;     // 0..3
    pkt_type_e   pkt_type;    // 4
    pkt_flags_t  flags;       // 5, window of the refused packet
    nack_kind_e  kind;        // 6
    logic [7:0]  code;        // 7
    logic [7:0]  rsvd0;       // 8
    seq_t        psn;         // 9..11
    logic [7:0]  rsvd1;       // 12
    seq_t        rsn;         // 13..15, expected RSN for OOS
    logic [31:0] retry_ns;    // 16..19, RNR and RESOURCE delay
    logic [31:0] rsvd2;       // 20..23
    logic [31:0] handle;      // 24..27
    logic [31:0] rsvd3;       // 28..31
  } hdr_nack_t;

  // RESYNC: a fill of one PSN, or a full resynchronization
  typedef struct packed {
    wire_cid_t   dst_cid;     // 0..3
    pkt_type_e   pkt_type;    // 4
    pkt_flags_t  flags;       // 5, full_resync and window
    seq_t        pdata_psn;   // 6..8, pull-data base of a full RESYNC
    seq_t        psn;         // 9..11, filled PSN or push-data base
    logic [7:0]  rsvd2;       // 12
    seq_t        rsn;         // 13..15, replaced RSN or oldest RSN
    logic [63:0] timestamp;   // 16..23
    logic [7:0]  rsvd3;       // 24
    seq_t        req_psn;     // 25..27, request base of a full RESYNC
    logic [31:0] rsvd4;       // 28..31
  } hdr_resync_t;

  // Header byte k travels in TDATA[8k+7:8k]; struct MSB is byte 0
  function automatic logic [HDR_EACK_B*8-1:0] hdr_to_wire(
      logic [HDR_EACK_B*8-1:0] hdr, int unsigned bytes);
    logic [HDR_EACK_B*8-1:0] image;
    image = '0;
    for (int unsigned k = 0; k < HDR_EACK_B; k++) begin
      if (k < bytes) image[8*k +: 8] = hdr[8*(bytes-1-k) +: 8];
    end
    return image;
  endfunction

  // ===========================================================================
  // ULP and network boundary
  // ===========================================================================

  typedef enum logic [3:0] {
    CPL_OK        = 4'h0,
    CPL_CIE       = 4'h1,   // target ULP completed in error, code valid
    CPL_TIMEOUT   = 4'h2,   // pull data never arrived
    CPL_CLOSED    = 4'h3,   // connection torn down
    CPL_HOST_ERR  = 4'h4,   // AXI4 read error on our side
    CPL_RETRY_EXC = 4'h5,   // retry limit, connection in error
    CPL_BAD_REQ   = 4'h6,   // connection closed, stale generation or length
    CPL_REMOTE_ERR= 4'h7    // peer's host-read error on a pull
  } cpl_status_e;

  typedef enum logic [1:0] {
    TRSP_ACCEPT = 2'd0,
    TRSP_RNR    = 2'd1,
    TRSP_CIE    = 2'd2
  } tgt_rsp_e;

  typedef enum logic [0:0] {
    TREQ_PUSH = 1'b0,
    TREQ_PULL = 1'b1
  } tgt_req_kind_e;

  // Initiator push or pull request, one per transaction
  typedef struct packed {
    conn_t                conn;
    gen_t                 gen;
    tag_t                 tag;
    logic [ULP_HDR_W-1:0] ulp_hdr;
    logic [ADDR_W-1:0]    addr;      // push payload, ignored for pulls
    len_t                 len;       // push payload or pull length
  } ini_req_t;

  typedef struct packed {
    conn_t       conn;
    tag_t        tag;
    logic        is_pull;
    cpl_status_e status;
    logic [7:0]  code;
    len_t        len;
  } ini_cpl_t;

  // Sideband of every beat of a pull payload
  typedef struct packed {
    conn_t conn;
    tag_t  tag;
  } ini_pdata_meta_t;

  // Handle given with a target request and echoed in its response
  typedef struct packed {
    logic [1:0]  rsvd;
    tgt_req_kind_e kind;
    logic [28:0] index;   // delivery slot for a push, descriptor for a pull
  } tgt_handle_t;

  typedef struct packed {
    conn_t                conn;
    tgt_req_kind_e        kind;
    logic                 ordered;
    seq_t                 rsn;
    logic [ULP_HDR_W-1:0] ulp_hdr;
    len_t                 len;       // push payload or requested pull length
    tgt_handle_t          handle;
  } tgt_req_meta_t;

  typedef struct packed {
    tgt_handle_t       handle;
    conn_t             conn;
    tgt_rsp_e          status;
    logic [7:0]        code;      // CIE code
    logic [15:0]       delay_us;  // RNR delay
    logic [ADDR_W-1:0] addr;      // pull response data
    len_t              len;       // pull response length
  } tgt_rsp_t;

  typedef struct packed {
    tgt_handle_t handle;
    conn_t       conn;
  } tgt_rel_t;

  typedef struct packed {
    flow_label_t flow_label;
    logic        pkt_abort;
  } tx_tuser_t;

  typedef struct packed {
    logic sec_err;
  } rx_tuser_t;

  // ===========================================================================
  // Connection context
  // ===========================================================================

  typedef enum logic [1:0] {
    CONN_CLOSED = 2'd0,
    CONN_OPEN   = 2'd1,
    CONN_UNSYNC = 2'd2,
    CONN_ERROR  = 2'd3
  } conn_state_e;

  typedef enum logic [2:0] {
    SCH_IDLE    = 3'd0,
    SCH_RING    = 3'd1,
    SCH_PACER   = 3'd2,
    SCH_BLOCKED = 3'd3,
    SCH_PICK    = 3'd4
  } sched_state_e;

  typedef struct packed {
    logic  valid;
    desc_t head;
    desc_t tail;
  } list_t;

  // Sender state of one window, indexed by win_e in tx_ctx_t
  typedef struct packed {
    seq_t         next;          // next PSN to assign
    seq_t         una;           // oldest PSN not acknowledged
    list_t        out;           // outstanding packets in PSN order
    logic         retx_valid;
    seq_t         retx_hi;       // Karn mark: no sample at or below
    logic         rack_valid;
    time_t        rack_sent;     // send time of newest packet reported received
    logic [DWIN_W-1:0] mark_cnt; // packets from una whose bitmap bits were applied
    desc_t        mark_desc;     // last of them
    logic [DWIN_W-1:0] mark_acked; // of them, those marked data-acknowledged
    logic [DWIN_W-1:0] rack_cnt; // packets from una reported received or lost
    desc_t        rack_desc;     // last of them
    logic         rack_wait;     // the search waits at a packet for the reorder window
    logic         refused;       // a kept packet waits out its RNR or RESOURCE delay
    logic         resend;        // a resend walk is under way from resend_desc
    desc_t        resend_desc;   // resend cursor, on the outstanding list
    seq_t         resend_psn;    // PSN of resend_desc, una when it is the head
    logic         resend_cut;    // the walk ends at resend_end, not at the tail
    seq_t         resend_end;    // first PSN past the walk
    seq_t         resend_rsn;    // RSN of resend_desc
    logic         resend_rsn_ok; // resend_rsn was read for resend_desc
    logic         resend_fill;   // the walk sends acknowledged packets as fills
    logic         stalled;       // outstanding at the last ACK re-arm, base still
  } tx_win_t;

  // Sender state, one entry per connection in tx_ctx
  typedef struct packed {
    conn_state_e  state;
    gen_t         gen;
    logic         ordered;
    wire_cid_t    remote_cid;
    flow_label_t  flow_label;
    logic [3:0]   weight;
    logic [RWIN_W-1:0] req_win;
    logic [DWIN_W-1:0] data_win;

    // transaction layer
    seq_t         next_rsn;
    list_t        push_q;       // pushes, and pulls too on ordered connections
    logic         push_q_head_pull;
    list_t        pull_q;       // pull requests of unordered connections
    list_t        pdata_q;      // target pull responses
    logic [DESC_W:0] pulls_held;

    // packet delivery, one entry per window
    tx_win_t [NUM_WIN-1:0] win;
    seq_t    [1:0]         kept_rsn;  // RSN of the kept packet, push-data and request windows
    sched_state_e sched;
    logic         rs_ring;      // on the resend ring or in a pick taken from it

    // loss detection
    logic [3:0]   rto_backoff;
    logic [7:0]   retries;
    logic         tlp_armed;
    time_t        retx_at;      // expiry of the probe or RTO last armed
    seq_t         oldest_unacked_rsn;

    // last packet sent by a resend walk, the start of the RTO after it
    logic         rs_last_valid;
    desc_t        rs_last_desc;
    win_e         rs_last_win;
    seq_t         rs_last_psn;
    time_t        rs_last_at;   // pick of that packet
  } tx_ctx_t;

  // Receiver state, one entry per connection in rx_ctx. The bitmaps
  // follow this struct in the store word: {rx_ctx_t, req_rx, data_ack,
  // data_rx, pdata_ack}, widths REQ_WIN, DATA_WIN, DATA_WIN and DATA_WIN.
  // They are circular: PSN p sits at bit p mod the window, so the base
  // moves with no shift. A PULL_DATA is acknowledged at admission, so its
  // window has one bitmap.
  typedef struct packed {
    conn_state_e  state;
    gen_t         gen;
    logic         ordered;
    wire_cid_t    remote_cid;
    logic [RWIN_W-1:0] req_win;
    logic [DWIN_W-1:0] data_win;

    seq_t         data_base;     // next push-data PSN not accepted
    seq_t         req_base;      // next request PSN not received
    seq_t         pdata_base;    // next pull-data PSN not received
    seq_t         exp_rsn;       // ordered: next RSN to admit
    logic         rnr_block;     // ordered: later RSNs refused
    seq_t         rnr_rsn;
    logic         ans_v;         // ordered: ans_next is known
    seq_t         ans_next;      // ordered: RSNs below answered, none by RNR
    logic         fill_v;        // ordered: fills recorded
    seq_t         fill_pred;     // ordered: request the recorded fills follow
    seq_t         fill_end;      // ordered: next RSN after the recorded fills
    logic         preq_wait;     // ordered: a pull request waits for a push ahead
    logic         preq_ack;      // ordered: a waiting pull request has ack_req
    seq_t         preq_psn;      // ordered: first waiting pull request
    seq_t         preq_data;     // ordered: push-data base that releases it
    seq_t         data_next;     // ordered: PSN after the last push admitted
    logic [15:0]  cie_used;      // CIE records held by this connection

    // acknowledgment state
    logic [7:0]   ack_count;     // packets since the last ACK
    logic         ack_due;
    logic [63:0]  echo_t1;
    seq_t         echo_psn;
    win_e         echo_win;
    time_t        echo_arrival;
    logic         last_oos_v;    // last_oos holds a NACK time
    logic [NUM_WIN-1:0] last_nack_v; // last_nack holds one, per window
    time_t        last_oos;      // NACK OOS rate limit
    time_t [NUM_WIN-1:0] last_nack; // admission NACK rate limit, per window
  } rx_ctx_t;

  // Width of an rx_ctx store word
  function automatic int unsigned rx_word_bits(int unsigned req_win,
                                               int unsigned data_win);
    return $bits(rx_ctx_t) + req_win + 3 * data_win;
  endfunction

  // ===========================================================================
  // Context store access
  // ===========================================================================

  // READ returns data. RMW returns data and the client writes back exactly
  // two cycles after the response or skips. LOCK holds the connection until
  // the client's write. WRITE is a blind write.
  typedef enum logic [1:0] {
    CTX_READ  = 2'd0,
    CTX_RMW   = 2'd1,
    CTX_LOCK  = 2'd2,
    CTX_WRITE = 2'd3
  } ctx_op_e;

  localparam int unsigned CTX_RMW_GAP = 2;

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  typedef enum logic [1:0] {
    DK_PUSH      = 2'd0,   // initiator push
    DK_PULL_REQ  = 2'd1,   // initiator pull
    DK_PULL_DATA = 2'd2    // target pull response
  } desc_kind_e;

  // Fields written once at allocation
  typedef struct packed {
    desc_kind_e           kind;
    conn_t                conn;
    gen_t                 gen;
    logic                 ordered;
    seq_t                 rsn;
    tag_t                 tag;        // ULP tag, or target handle
    logic [ULP_HDR_W-1:0] ulp_hdr;
    logic [ADDR_W-1:0]    addr;
    len_t                 len;        // payload bytes on the wire
    len_t                 pull_len;   // requested length of a pull
    logic                 error;      // error PULL_DATA, no payload
    logic                 cie;        // error given by the target ULP
    logic [7:0]           code;       // error code of an error PULL_DATA
    logic [31:0]          peer_handle;// initiator handle a PULL_DATA echoes
  } desc_static_t;

  // Fields written by the scheduler at a pick
  typedef struct packed {
    win_e window;
    seq_t psn;
  } desc_psn_t;

  // Fields written by the formatter as the first beat leaves
  typedef struct packed {
    time_t sent;
  } desc_time_t;

  // Fields written by the acknowledgment processor
  typedef struct packed {
    logic acked;      // selectively acknowledged by an EACK
    logic lost;       // marked for retransmission
  } desc_ack_t;

  // What every later send of the PSN is built as, set by the unit that
  // turns the packet into it and cleared at allocation
  typedef struct packed {
    logic fill;       // filling RESYNC
    logic host_err;   // error PULL_DATA of a failed host read
  } desc_conv_t;

  typedef enum logic [1:0] {
    REF_LIST = 2'd0,   // on a window or pending list
    REF_TXN  = 2'd1,   // open transaction
    REF_SEND = 2'd2    // send or retransmission queued
  } ref_kind_e;

  typedef struct packed {
    desc_t     desc;
    ref_kind_e kind;
    logic      take;    // take the reference, else drop it
  } ref_msg_t;

  // ===========================================================================
  // Transmit path
  // ===========================================================================

  // Scheduler to formatter, one packet
  typedef struct packed {
    desc_t       desc;
    conn_t       conn;
    wire_cid_t   remote_cid;
    flow_label_t flow_label;
    pkt_type_e   pkt_type;
    win_e        window;
    seq_t        psn;
    logic        retx;
    logic        ack_req;
    logic        ordered;
    logic        host_err;   // PULL_DATA: send the host-read error instead
  } tx_cmd_t;

  // Control packet built outside the formatter: BACK, EACK, NACK, full RESYNC
  typedef struct packed {
    conn_t       conn;
    flow_label_t flow_label;
    pkt_type_e   pkt_type;
    // Struct image zero-extended to the field, so a 32-byte header fills
    // the low 256 bits; its MSB is byte 0
    logic [HDR_EACK_B*8-1:0] hdr;
    logic        hold_fix;         // insert hold time as the first beat leaves
    time_t       arrival;          // arrival time of the echoed packet
  } ctrl_pkt_t;

  // Formatter report after a packet's last payload read
  typedef struct packed {
    desc_t desc;
    conn_t conn;
    logic  read_err;
  } tx_done_t;

  // Acknowledgment processor to scheduler: a retransmission or a filling
  // RESYNC, built complete, with its send reference already taken
  typedef tx_cmd_t retx_req_t;

  // Result of the rate-update engine for the scheduler's parameter RAM
  typedef struct packed {
    conn_t       conn;
    logic [21:0] cwnd;         // packets, 12.10 fixed point
    logic [31:0] pace_gap_ns;  // zero when cwnd is at least one packet
    flow_label_t flow_label;
    logic        repath;
  } rue_result_t;

  // ===========================================================================
  // Receive path
  // ===========================================================================

  // Per-beat sideband of an admitted data packet in a class buffer
  typedef struct packed {
    conn_t                conn;
    gen_t                 gen;       // connection generation
    pkt_type_e            pkt_type;
    logic                 ordered;
    seq_t                 psn;
    seq_t                 rsn;
    logic [ULP_HDR_W-1:0] ulp_hdr;
    logic [31:0]          handle;    // handle field of the header
    logic [31:0]          src_handle;// sender's descriptor
    len_t                 len;
    logic                 error;     // error PULL_DATA
    logic [7:0]           kind;      // kind byte of an error PULL_DATA
    logic [7:0]           code;
    logic [7:0]           slot;      // delivery slot for a push
    desc_t                desc;      // target descriptor for a pull request
    logic                 report;    // ordered pull: answer updates rx_ctx
    logic [63:0]          t1;        // sender's send time
    time_t                arrival;   // low bits of the timestamp input
  } rx_pkt_meta_t;

  // ACK or NACK handed to the acknowledgment processor
  typedef struct packed {
    conn_t        conn;
    time_t        arrival;   // t4, low bits of the timestamp input
    logic [HDR_EACK_B*8-1:0] hdr;  // struct image, zero-extended as in ctrl_pkt_t
  } rx_ctrl_t;

  typedef enum logic [2:0] {
    AR_THRESHOLD = 3'd0,   // coalescing count reached
    AR_IMMEDIATE = 3'd1,   // ACK request flag, duplicate or gap
    AR_TIMER     = 3'd2,   // coalescing timer fired
    AR_NACK      = 3'd3,   // send the NACK given
    AR_ARM       = 3'd4    // first unacknowledged packet, arm the timer
  } ack_reason_e;

  // Request to the acknowledgment generator
  typedef struct packed {
    conn_t       conn;
    ack_reason_e reason;
    nack_kind_e  nack_kind;
    win_e        window;
    seq_t        psn;
    seq_t        rsn;
    logic [31:0] handle;
    logic [7:0]  code;
    logic [31:0] retry_ns;
  } ack_req_t;

  // ===========================================================================
  // Completions and rate update
  // ===========================================================================

  // Completion event for the initiator transaction layer
  typedef struct packed {
    desc_t       desc;
    conn_t       conn;
    cpl_status_e status;
    logic [7:0]  code;
  } cpl_evt_t;

  typedef enum logic [2:0] {
    RUE_ACK     = 3'd0,
    RUE_NACK    = 3'd1,
    RUE_RETX    = 3'd2,
    RUE_TIMEOUT = 3'd3,
    RUE_SETUP   = 3'd4
  } rue_evt_kind_e;

  typedef struct packed {
    conn_t         conn;
    rue_evt_kind_e kind;
    logic          sample_valid;   // Karn's rule passed
    time_t         fabric_ns;
    time_t         host_ns;
    logic [11:0]   acked;          // newly acknowledged data packets
    time_t         now;
  } rue_evt_t;

  // ===========================================================================
  // Timers and reclamation
  // ===========================================================================

  typedef enum logic [2:0] {
    TMR_RETX      = 3'd0,   // per connection: RTO, TLP and RACK reorder
    TMR_RNR       = 3'd1,   // per connection: RNR retry
    TMR_ACK       = 3'd2,   // per connection: ACK coalescing
    TMR_TXN       = 3'd3,   // per descriptor: transaction timeout
    TMR_REDELIVER = 3'd4,   // per descriptor: target pull re-delivery
    TMR_TGT       = 3'd5    // per descriptor: target ULP never answered
  } tmr_kind_e;

  typedef enum logic [1:0] {
    TMR_ARM    = 2'd0,   // arm, or move when armed
    TMR_CANCEL = 2'd1
  } tmr_op_e;

  typedef struct packed {
    tmr_op_e     op;
    tmr_kind_e   kind;
    logic [CONN_W-1:0] index;   // connection or descriptor
    gen_t        gen;
    time_t       expiry;        // absolute, nanoseconds
  } tmr_cmd_t;

  typedef struct packed {
    tmr_kind_e   kind;
    logic [CONN_W-1:0] index;
    gen_t        gen;
  } tmr_exp_t;

  // ===========================================================================
  // Registers and software events
  // ===========================================================================

  typedef enum logic [3:0] {
    EVT_NONE        = 4'h0,
    EVT_RETRY_LIMIT = 4'h1,
    EVT_HOST_READ   = 4'h2,
    EVT_SEC_ERR     = 4'h3,
    EVT_STALE_GEN   = 4'h4,
    EVT_CMD_ERR     = 4'h5
  } err_evt_e;

  typedef struct packed {
    err_evt_e   kind;
    conn_t      conn;
    logic [13:0] info;
  } err_evt_t;

  typedef enum logic [1:0] {
    CMD_SETUP    = 2'd0,
    CMD_TEARDOWN = 2'd1,
    CMD_QUERY    = 2'd2
  } conn_cmd_e;

  // Connection setup as software writes it
  typedef struct packed {
    conn_t             conn;
    gen_t              gen;
    logic              ordered;
    logic              unsync;     // receiver starts unsynchronized
    wire_cid_t         remote_cid;
    flow_label_t       flow_label;
    logic [3:0]        weight;
    logic [RWIN_W-1:0] req_win;
    logic [DWIN_W-1:0] data_win;
    seq_t              tx_rsn;
    seq_t              tx_req_psn;
    seq_t              tx_data_psn;
    seq_t              tx_pdata_psn;
    seq_t              rx_rsn;
    seq_t              rx_req_psn;
    seq_t              rx_data_psn;
    seq_t              rx_pdata_psn;
  } conn_setup_t;

  // Acceptance of a data-window packet, sets its ack bit
  typedef struct packed {
    conn_t conn;
    win_e  window;
    seq_t  psn;
  } accept_t;

  // Static configuration broadcast by the register block
  typedef struct packed {
    logic        enable;
    logic [4:0]  tick_shift;       // timer tick is 2^tick_shift ns
    logic [7:0]  ack_count_thr;
    time_t       ack_delay_ns;
    time_t       oos_interval_ns;
    time_t       nack_interval_ns;
    time_t       rnr_min_ns;
    time_t       rto_min_ns;
    time_t       rto_max_ns;
    time_t       tlp_ns;
    time_t       reorder_ns;
    time_t       txn_timeout_ns;
    time_t       tgt_timeout_ns;
    logic [7:0]  retry_limit;
    logic [DESC_W:0] tgt_reserve;
    logic [DESC_W:0] pull_cap;
    // rate update
    time_t       fabric_target_ns;
    time_t       host_target_ns;
    logic [15:0] ai_step;          // 8.8 packets per round
    logic [15:0] md_beta;          // 0.16 per ns of excess delay
    logic [15:0] md_max;           // 0.16 largest decrease fraction
    logic [21:0] cwnd_min;         // 12.10 packets
    logic [21:0] cwnd_max;
    logic [7:0]  repath_rounds;
  } cfg_t;

  // Reset values; the register block derives the reserve and the pull
  // cap from the build when these hold zero
  localparam cfg_t CFG_DEFAULT = '{
    enable:           1'b1,
    tick_shift:       5'd6,
    ack_count_thr:    8'd8,
    ack_delay_ns:     32'd2000,
    oos_interval_ns:  32'd8000,
    nack_interval_ns: 32'd2000,
    rnr_min_ns:       32'd1000,
    rto_min_ns:       32'd20000,
    rto_max_ns:       32'd1000000,
    tlp_ns:           32'd10000,
    reorder_ns:       32'd2000,
    txn_timeout_ns:   32'd1000000,
    tgt_timeout_ns:   32'd1000000,
    retry_limit:      8'd8,
    tgt_reserve:      '0,
    pull_cap:         '0,
    fabric_target_ns: 32'd5000,
    host_target_ns:   32'd2000,
    ai_step:          16'h0100,
    md_beta:          16'h0010,
    md_max:           16'h8000,
    cwnd_min:         22'h000010,
    cwnd_max:         22'h100000,
    repath_rounds:    8'd4
  };

  // Statistics counters, one increment strobe each
  typedef enum int unsigned {
    ST_TX_PKTS = 0,
    ST_RX_PKTS,
    ST_RETX,
    ST_RTO,
    ST_TLP,
    ST_NACK_TX,
    ST_NACK_RX,
    ST_DUP_DROP,
    ST_WIN_DROP,
    ST_STALE_DROP,
    ST_SEC_DROP,
    ST_ADMIT_REFUSE,
    ST_ACK_TX,
    ST_CPL_ERR,
    ST_RUE_EVT,
    ST_TMR_STALE,
    ST_NUM
  } stat_e;

  // ===========================================================================
  // Register map, byte offsets on AXI4-Lite
  // ===========================================================================

  localparam logic [15:0] REG_ID           = 16'h0000;
  localparam logic [15:0] REG_BUILD        = 16'h0004;
  localparam logic [15:0] REG_CTRL         = 16'h0008;
  localparam logic [15:0] REG_STATUS       = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS   = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE   = 16'h0014;
  localparam logic [15:0] REG_TIMER        = 16'h0018;
  localparam logic [15:0] REG_ACK_THR      = 16'h001C;
  localparam logic [15:0] REG_ACK_DELAY    = 16'h0020;
  localparam logic [15:0] REG_OOS_IVL      = 16'h0024;
  localparam logic [15:0] REG_NACK_IVL     = 16'h0028;
  localparam logic [15:0] REG_RNR_MIN      = 16'h002C;
  localparam logic [15:0] REG_RTO_MIN      = 16'h0030;
  localparam logic [15:0] REG_RTO_MAX      = 16'h0034;
  localparam logic [15:0] REG_TLP          = 16'h0038;
  localparam logic [15:0] REG_REORDER      = 16'h003C;
  localparam logic [15:0] REG_TXN_TIMEOUT  = 16'h0040;
  localparam logic [15:0] REG_TGT_TIMEOUT  = 16'h0044;
  localparam logic [15:0] REG_RETRY_LIMIT  = 16'h0048;
  localparam logic [15:0] REG_RESERVE      = 16'h004C;
  localparam logic [15:0] REG_PULL_CAP     = 16'h0050;

  localparam logic [15:0] REG_RUE_FABRIC   = 16'h0080;
  localparam logic [15:0] REG_RUE_HOST     = 16'h0084;
  localparam logic [15:0] REG_RUE_AI       = 16'h0088;
  localparam logic [15:0] REG_RUE_BETA     = 16'h008C;
  localparam logic [15:0] REG_RUE_MD_MAX   = 16'h0090;
  localparam logic [15:0] REG_RUE_CWND_MIN = 16'h0094;
  localparam logic [15:0] REG_RUE_CWND_MAX = 16'h0098;
  localparam logic [15:0] REG_RUE_REPATH   = 16'h009C;

  // Connection command: fill the argument words, then write CMD
  localparam logic [15:0] REG_CMD_ARG0     = 16'h0100;  // conn, gen, flags
  localparam logic [15:0] REG_CMD_ARG1     = 16'h0104;  // remote cid
  localparam logic [15:0] REG_CMD_ARG2     = 16'h0108;  // flow label, weight
  localparam logic [15:0] REG_CMD_ARG3     = 16'h010C;  // windows
  localparam logic [15:0] REG_CMD_ARG4     = 16'h0110;  // tx RSN
  localparam logic [15:0] REG_CMD_ARG5     = 16'h0114;  // tx request PSN
  localparam logic [15:0] REG_CMD_ARG6     = 16'h0118;  // tx data PSN
  localparam logic [15:0] REG_CMD_ARG7     = 16'h011C;  // rx RSN
  localparam logic [15:0] REG_CMD_ARG8     = 16'h0120;  // rx request PSN
  localparam logic [15:0] REG_CMD_ARG9     = 16'h0124;  // rx data PSN
  localparam logic [15:0] REG_CMD_ARG10    = 16'h0128;  // tx pull-data PSN
  localparam logic [15:0] REG_CMD_ARG11    = 16'h012C;  // rx pull-data PSN
  localparam logic [15:0] REG_CMD          = 16'h0140;
  localparam logic [15:0] REG_CMD_STATUS   = 16'h0144;
  localparam logic [15:0] REG_QUERY0       = 16'h0150;
  localparam logic [15:0] REG_QUERY1       = 16'h0154;
  localparam logic [15:0] REG_QUERY2       = 16'h0158;
  localparam logic [15:0] REG_QUERY3       = 16'h015C;
  localparam logic [15:0] REG_QUERY4       = 16'h0160;

  localparam logic [15:0] REG_EVT_COUNT    = 16'h0200;
  localparam logic [15:0] REG_EVT_DATA     = 16'h0204;  // read pops

  localparam logic [15:0] REG_RES_TIMER    = 16'h0300;
  localparam logic [15:0] REG_RES_RNR      = 16'h0304;
  localparam logic [15:0] REG_RES_TGT      = 16'h0308;
  localparam logic [15:0] REG_RES_TGT_BUF  = 16'h030C;
  localparam logic [15:0] REG_RES_PD_BUF   = 16'h0310;

  localparam logic [15:0] REG_STAT_BASE    = 16'h0400;  // 64-bit each, low word first

  // Resource levels shown at REG_RES_TIMER to REG_RES_PD_BUF
  typedef struct packed {
    logic [15:0] tmr_armed;
    logic [15:0] rnr_used;
    logic [7:0]  tgt_slots;
    logic [7:0]  tgt_cie;
    logic [7:0]  tgt_credits;
    logic [10:0] tgt_beats;
    logic [5:0]  tgt_pkts;
    logic [10:0] pd_beats;
    logic [5:0]  pd_pkts;
  } res_level_t;

  localparam logic [31:0] HRM_ID_VALUE     = 32'h4852_4D01;

endpackage
