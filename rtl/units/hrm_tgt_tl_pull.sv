// =============================================================================
// hrm_tgt_tl_pull.sv : target pull delivery, response and timer engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_pull
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    // A new pull request at the head of the class stream; ready when its
    // descriptor, timer and state are set up
    input  logic         dlv_valid_i,
    output logic         dlv_ready_o,
    input  rx_pkt_meta_t dlv_meta_i,

    // ULP answers to pulls
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  tgt_rsp_t rsp_i,

    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    output logic         st_wr_valid_o,
    input  logic         st_wr_ready_i,
    output desc_t        st_wr_desc_o,
    output desc_static_t st_wr_data_o,
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    output logic         lk_wr_valid_o,
    input  logic         lk_wr_ready_i,
    output desc_t        lk_wr_desc_o,
    output desc_t        lk_wr_next_o,

    output logic    tctx_req_valid_o,
    input  logic    tctx_req_ready_i,
    output ctx_op_e tctx_req_op_o,
    output conn_t   tctx_req_conn_o,
    input  logic    tctx_rsp_valid_i,
    input  tx_ctx_t tctx_rsp_data_i,
    output logic    tctx_wr_valid_o,
    output conn_t   tctx_wr_conn_o,
    output tx_ctx_t tctx_wr_data_o,

    output logic  wake_valid_o,
    input  logic  wake_ready_i,
    output conn_t wake_conn_o,

    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,

    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    // Receive context checks
    output logic     op_valid_o,
    input  logic     op_ready_i,
    output tctx_op_t op_o,
    input  logic     res_valid_i,
    input  logic     res_gen_ok_i,
    input  logic     res_go_i,

    // Pulls going out again
    output logic          rdlv_valid_o,
    input  logic          rdlv_ready_i,
    output tgt_req_meta_t rdlv_o,

    // A descriptor now carries a pull response
    output logic  rel_set_valid_o,
    input  logic  rel_set_ready_i,
    output desc_t rel_set_desc_o,
    output conn_t rel_set_conn_o,
    output htag_t rel_set_tag_o,

    // Target-class packets admitted and taken. A pull goes out again only
    // after every request admitted before its re-delivery was granted.
    input logic [7:0] admits_i,
    input logic [7:0] taken_i,

    // Release of a stale TRSP_ACCEPT, presented at once
    output logic     srel_valid_o,
    input  logic     srel_ready_i,
    output tgt_rel_t srel_o,

    output logic ready_o
);

  localparam int unsigned PW = $clog2(POOL);
  localparam int unsigned RDLV_DEPTH = 4;

  typedef enum logic [4:0] {
    E_SWEEP,
    E_IDLE,
    E_DLV_ST,
    E_DLV_TMR,
    E_RD,
    E_RD_WAIT,
    E_DECIDE,
    E_RNR_ARM,
    E_RNR_CTX,
    E_RES_WAIT,
    E_RDLV_TMR,
    E_RDLV_OUT,
    E_LOCK,
    E_LOCK_WAIT,
    E_ST_WR,
    E_LK_WR,
    E_UNLOCK,
    E_WAKE,
    E_CANCEL,
    E_REF_TXN,
    E_REL_SET,
    E_REF_LIST,
    E_STALE_REL
  } estate_e;

  typedef enum logic [1:0] {
    K_RSP   = 2'd0,
    K_TGT   = 2'd1,
    K_REDLV = 2'd2
  } kind_e;

  estate_e      state_q;
  kind_e        kind_q;
  desc_t        desc_q;
  tgt_rsp_t     rsp_q;
  desc_static_t st_q;
  tx_ctx_t      tx_q;
  dstate_e      ds_q;
  logic wake_q, cancel_q, rdlv_go_q, release_q;
  logic  [PW-1:0] sweep_q;
  time_t          now;

  assign now     = ts_i[TIME_W-1:0];
  assign ready_o = (state_q != E_SWEEP);

  // ===========================================================================
  // Descriptor state RAM, cleared after reset
  // ===========================================================================

  logic sr_re, sr_we;
  logic [PW-1:0] sr_raddr, sr_waddr;
  dstate_e       sr_wdata;
  logic    [1:0] sr_rdata;

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(2)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (sr_re),
      .raddr_i(sr_raddr),
      .rdata_o(sr_rdata),
      .we_i   (sr_we),
      .waddr_i(sr_waddr),
      .wdata_i(sr_wdata)
  );

  // ===========================================================================
  // Command intake
  // ===========================================================================

  logic take_dlv, take_rsp, take_exp;
  logic rq_room;
  assign take_dlv = (state_q == E_IDLE) && dlv_valid_i;
  assign take_rsp = (state_q == E_IDLE) && !dlv_valid_i && rsp_valid_i;
  // A re-delivery is taken only with room in its queue, so the engine
  // never waits on the class stream it serves
  assign take_exp = (state_q == E_IDLE) && !dlv_valid_i && !rsp_valid_i && exp_valid_i &&
                    ((exp_i.kind != TMR_REDELIVER) || rq_room);

  assign rsp_ready_o = take_rsp;
  assign exp_ready_o = take_exp;
  assign dlv_ready_o = (state_q == E_DLV_TMR) && tmr_ready_i;

  assign sr_re = take_rsp || take_exp;
  assign sr_raddr = take_rsp ? PW'(rsp_i.handle.index) : PW'(exp_i.index);

  // Nanoseconds of an RNR delay given in microseconds
  function automatic time_t us_to_ns(logic [15:0] us);
    time_t v;
    v = time_t'(us);
    return (v << 10) - (v << 4) - (v << 3);
  endfunction

  // Response image of the descriptor
  desc_static_t resp_st;
  always_comb begin
    resp_st      = st_q;
    resp_st.kind = DK_PULL_DATA;
    resp_st.tag  = '0;
    if ((kind_q == K_RSP) && (rsp_q.status == TRSP_ACCEPT)) begin
      resp_st.addr  = rsp_q.addr;
      resp_st.len   = rsp_q.len;
      resp_st.error = 1'b0;
      resp_st.cie   = 1'b0;
      resp_st.code  = '0;
    end else begin
      // CIE from the ULP, or no answer within the target timeout
      resp_st.addr  = '0;
      resp_st.len   = '0;
      resp_st.error = 1'b1;
      resp_st.cie   = (kind_q == K_RSP);
      resp_st.code  = (kind_q == K_RSP) ? rsp_q.code : PD_CODE_TGT_TMO;
    end
  end

  desc_static_t dlv_st;
  always_comb begin
    dlv_st             = '0;
    dlv_st.kind        = DK_PULL_DATA;
    dlv_st.conn        = dlv_meta_i.conn;
    dlv_st.gen         = dlv_meta_i.gen;
    dlv_st.ordered     = dlv_meta_i.ordered;
    dlv_st.rsn         = dlv_meta_i.rsn;
    dlv_st.ulp_hdr     = dlv_meta_i.ulp_hdr;
    dlv_st.pull_len    = dlv_meta_i.len;
    dlv_st.peer_handle = dlv_meta_i.handle;
  end

  // ===========================================================================
  // Outputs by state
  // ===========================================================================

  tx_ctx_t tx_new;
  always_comb begin
    tx_new = tx_q;
    if (tx_q.pdata_q.valid) begin
      tx_new.pdata_q.tail = desc_q;
    end else begin
      tx_new.pdata_q.valid = 1'b1;
      tx_new.pdata_q.head  = desc_q;
      tx_new.pdata_q.tail  = desc_q;
    end
    if ((tx_q.sched == SCH_IDLE) || (tx_q.sched == SCH_BLOCKED)) tx_new.sched = SCH_RING;
  end

  always_comb begin
    st_wr_valid_o = 1'b0;
    st_wr_desc_o  = desc_q;
    st_wr_data_o  = resp_st;
    if (state_q == E_DLV_ST) begin
      st_wr_valid_o = 1'b1;
      st_wr_desc_o  = dlv_meta_i.desc;
      st_wr_data_o  = dlv_st;
    end else if (state_q == E_ST_WR) begin
      st_wr_valid_o = 1'b1;
    end
  end

  assign st_rd_valid_o = (state_q == E_RD);
  assign st_rd_desc_o  = desc_q;

  assign lk_wr_valid_o = (state_q == E_LK_WR);
  assign lk_wr_desc_o  = tx_q.pdata_q.tail;
  assign lk_wr_next_o  = desc_q;

  assign tctx_req_valid_o = (state_q == E_LOCK);
  assign tctx_req_op_o    = CTX_LOCK;
  assign tctx_req_conn_o  = st_q.conn;
  assign tctx_wr_valid_o  = (state_q == E_UNLOCK);
  assign tctx_wr_conn_o   = st_q.conn;
  assign tctx_wr_data_o   = release_q ? tx_q : tx_new;

  assign wake_valid_o = (state_q == E_WAKE);
  assign wake_conn_o  = st_q.conn;

  always_comb begin
    tmr_valid_o      = 1'b0;
    tmr_cmd_o        = '0;
    tmr_cmd_o.op     = TMR_ARM;
    tmr_cmd_o.kind   = TMR_TGT;
    tmr_cmd_o.index  = CONN_W'(desc_q);
    tmr_cmd_o.gen    = st_q.gen;
    tmr_cmd_o.expiry = now + cfg_i.tgt_timeout_ns;
    unique case (state_q)
      E_DLV_TMR: begin
        tmr_valid_o     = 1'b1;
        tmr_cmd_o.index = CONN_W'(dlv_meta_i.desc);
        tmr_cmd_o.gen   = dlv_meta_i.gen;
      end
      E_CANCEL: begin
        tmr_valid_o  = 1'b1;
        tmr_cmd_o.op = TMR_CANCEL;
      end
      E_RNR_ARM: begin
        tmr_valid_o      = 1'b1;
        tmr_cmd_o.kind   = TMR_REDELIVER;
        tmr_cmd_o.expiry = now + us_to_ns(rsp_q.delay_us);
      end
      E_RDLV_TMR: begin
        tmr_valid_o = 1'b1;
        if (!rdlv_go_q) begin
          tmr_cmd_o.kind   = TMR_REDELIVER;
          tmr_cmd_o.expiry = now + cfg_i.rnr_min_ns;
        end
      end
      default: ;
    endcase
  end

  assign ref_valid_o = (state_q == E_REF_TXN) || (state_q == E_REF_LIST);
  assign ref_o.desc  = desc_q;
  assign ref_o.kind  = (state_q == E_REF_LIST) ? REF_LIST : REF_TXN;
  assign ref_o.take  = 1'b0;

  always_comb begin
    op_valid_o = (state_q == E_RNR_CTX);
    op_o       = '0;
    op_o.op    = (kind_q == K_REDLV) ? TOP_REDLV : TOP_PULL_RNR;
    op_o.conn  = st_q.conn;
    op_o.gen   = st_q.gen;
    op_o.rsn   = st_q.rsn;
  end

  // Re-deliveries wait in admission order, each behind the requests
  // admitted before it was granted, while the engine serves new pulls
  typedef struct packed {
    logic [7:0]    admits;
    tgt_req_meta_t meta;
  } rdlv_t;

  logic [7:0] admits_q, behind;
  logic rq_in_ready, rq_valid;
  rdlv_t rq_in, rq_head;
  logic [$clog2(RDLV_DEPTH+1)-1:0] rq_level;

  always_comb begin
    rq_in                   = '0;
    rq_in.admits            = admits_q;
    rq_in.meta.conn         = st_q.conn;
    rq_in.meta.kind         = TREQ_PULL;
    rq_in.meta.ordered      = st_q.ordered;
    rq_in.meta.rsn          = st_q.rsn;
    rq_in.meta.ulp_hdr      = st_q.ulp_hdr;
    rq_in.meta.len          = st_q.pull_len;
    rq_in.meta.handle.kind  = TREQ_PULL;
    rq_in.meta.handle.index = pull_index(desc_q, st_q.rsn[HTAG_W-1:0]);
  end

  hrm_fifo #(
      .DEPTH(RDLV_DEPTH),
      .WIDTH($bits(rdlv_t))
  ) u_rdlv_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (state_q == E_RDLV_OUT),
      .in_ready_o (rq_in_ready),
      .in_data_i  (rq_in),
      .out_valid_o(rq_valid),
      .out_ready_i(rdlv_ready_i),
      .out_data_o (rq_head),
      .count_o    (rq_level)
  );

  assign rq_room      = (32'(rq_level) < RDLV_DEPTH);
  assign behind       = rq_head.admits - taken_i;
  assign rdlv_valid_o = rq_valid && ((behind == '0) || behind[7]);
  assign rdlv_o       = rq_head.meta;

  // Only an accepted response owes the ULP a release. A stale answer names
  // the handle and connection the ULP gave.
  logic           stale_acc;
  logic           owner_ok;
  logic    [28:0] own_index;
  estate_e        rel_next;
  assign stale_acc       = (kind_q == K_RSP) && (rsp_q.status == TRSP_ACCEPT);
  assign own_index       = pull_index(desc_q, st_q.rsn[HTAG_W-1:0]);
  assign owner_ok        = (rsp_q.conn == st_q.conn) && (rsp_q.handle.index == own_index);
  assign rel_next        = stale_acc ? E_REL_SET : E_REF_TXN;
  assign srel_valid_o    = (state_q == E_STALE_REL);
  assign srel_o          = '{handle: rsp_q.handle, conn: rsp_q.conn};

  assign rel_set_valid_o = (state_q == E_REL_SET);
  assign rel_set_desc_o  = desc_q;
  assign rel_set_conn_o  = st_q.conn;
  assign rel_set_tag_o   = st_q.rsn[HTAG_W-1:0];

  // State RAM writes
  always_comb begin
    sr_we    = 1'b0;
    sr_waddr = PW'(desc_q);
    sr_wdata = DS_NONE;
    unique case (state_q)
      E_SWEEP: begin
        sr_we    = 1'b1;
        sr_waddr = sweep_q;
      end
      E_DLV_TMR: begin
        sr_we    = tmr_ready_i;
        sr_waddr = PW'(dlv_meta_i.desc);
        sr_wdata = DS_AT_ULP;
      end
      E_RNR_ARM: begin
        sr_we    = tmr_ready_i;
        sr_wdata = DS_PARKED;
      end
      E_RES_WAIT: begin
        sr_we    = res_valid_i && (kind_q == K_REDLV) && res_gen_ok_i && res_go_i;
        sr_wdata = DS_AT_ULP;
      end
      E_REF_TXN: begin
        sr_we = ref_ready_i;
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= E_SWEEP;
      kind_q    <= K_RSP;
      desc_q    <= '0;
      rsp_q     <= '0;
      st_q      <= '0;
      tx_q      <= '0;
      ds_q      <= DS_NONE;
      wake_q    <= 1'b0;
      cancel_q  <= 1'b0;
      rdlv_go_q <= 1'b0;
      release_q <= 1'b0;
      sweep_q   <= '0;
      admits_q  <= '0;
    end else begin
      unique case (state_q)
        E_SWEEP: begin
          sweep_q <= sweep_q + 1'b1;
          if (sweep_q == PW'(POOL - 1)) state_q <= E_IDLE;
        end
        E_IDLE: begin
          release_q <= 1'b0;
          if (take_dlv) begin
            state_q <= E_DLV_ST;
          end else if (take_rsp) begin
            kind_q   <= K_RSP;
            rsp_q    <= rsp_i;
            desc_q   <= desc_t'(rsp_i.handle.index);
            cancel_q <= 1'b1;
            state_q  <= E_RD;
          end else if (take_exp) begin
            kind_q   <= (exp_i.kind == TMR_REDELIVER) ? K_REDLV : K_TGT;
            desc_q   <= desc_t'(exp_i.index);
            cancel_q <= 1'b0;
            state_q  <= ((exp_i.kind == TMR_REDELIVER) || (exp_i.kind == TMR_TGT)) ? E_RD : E_IDLE;
          end
        end
        E_DLV_ST:   if (st_wr_ready_i) state_q <= E_DLV_TMR;
        E_DLV_TMR:  if (tmr_ready_i) state_q <= E_IDLE;
        E_RD: begin
          ds_q <= dstate_e'(sr_rdata);
          if (st_rd_ready_i) state_q <= E_RD_WAIT;
        end
        E_RD_WAIT: begin
          if (st_rsp_valid_i) begin
            st_q    <= st_rsp_data_i;
            state_q <= E_DECIDE;
          end
        end
        E_DECIDE: begin
          // Answers and timeouts meet only a descriptor in the right state
          // An answer must also name the pull the descriptor holds now
          if ((kind_q == K_REDLV) ? (ds_q != DS_PARKED) :
              ((ds_q != DS_AT_ULP) || ((kind_q == K_RSP) && !owner_ok))) begin
            state_q <= stale_acc ? E_STALE_REL : E_IDLE;
          end else if (kind_q == K_REDLV) begin
            state_q <= E_RNR_CTX;
          end else if ((kind_q == K_RSP) && (rsp_q.status == TRSP_RNR)) begin
            // Arming the re-delivery timer without cancelling the target
            // timer first keeps a live timer on the descriptor throughout;
            // a late target expiry finds it parked and is ignored.
            state_q <= E_RNR_ARM;
          end else begin
            state_q <= E_LOCK;
          end
        end
        E_RNR_ARM:  if (tmr_ready_i) state_q <= st_q.ordered ? E_RNR_CTX : E_RES_WAIT;
        E_RNR_CTX:  if (op_ready_i) state_q <= E_RES_WAIT;
        E_RES_WAIT: begin
          if (!st_q.ordered && (kind_q == K_RSP)) begin
            state_q <= E_IDLE;
          end else if (res_valid_i) begin
            if (kind_q == K_RSP) begin
              state_q <= E_IDLE;
            end else if (!res_gen_ok_i) begin
              release_q <= 1'b1;
              state_q   <= E_REF_LIST;
            end else begin
              rdlv_go_q <= res_go_i;
              admits_q  <= admits_i;
              state_q   <= E_RDLV_TMR;
            end
          end
        end
        E_RDLV_TMR: if (tmr_ready_i) state_q <= rdlv_go_q ? E_RDLV_OUT : E_IDLE;
        E_RDLV_OUT: if (rq_in_ready) state_q <= E_IDLE;
        E_LOCK:     if (tctx_req_ready_i) state_q <= E_LOCK_WAIT;
        E_LOCK_WAIT: begin
          if (tctx_rsp_valid_i) begin
            tx_q <= tctx_rsp_data_i;
            // A connection torn down since delivery takes no response
            if ((tctx_rsp_data_i.state != CONN_OPEN) || (tctx_rsp_data_i.gen != st_q.gen)) begin
              release_q <= 1'b1;
              state_q   <= E_UNLOCK;
            end else begin
              wake_q  <= (tctx_rsp_data_i.sched == SCH_IDLE) ||
                         (tctx_rsp_data_i.sched == SCH_BLOCKED);
              state_q <= E_ST_WR;
            end
          end
        end
        E_ST_WR:    if (st_wr_ready_i) state_q <= tx_q.pdata_q.valid ? E_LK_WR : E_UNLOCK;
        E_LK_WR:    if (lk_wr_ready_i) state_q <= E_UNLOCK;
        E_UNLOCK: begin
          if (release_q) begin
            state_q <= cancel_q ? E_CANCEL : E_REF_LIST;
          end else begin
            state_q <= wake_q ? E_WAKE : (cancel_q ? E_CANCEL : rel_next);
          end
        end
        E_WAKE:     if (wake_ready_i) state_q <= cancel_q ? E_CANCEL : rel_next;
        E_CANCEL:   if (tmr_ready_i) state_q <= release_q ? E_REF_LIST : rel_next;
        E_REF_LIST: if (ref_ready_i) state_q <= stale_acc ? E_STALE_REL : E_REF_TXN;
        E_STALE_REL: begin
          if (srel_ready_i) state_q <= release_q ? E_REF_TXN : E_IDLE;
        end
        // The release mark is set before the last reference this engine
        // holds goes, so the free that follows always finds it.
        E_REL_SET:  if (rel_set_ready_i) state_q <= E_REF_TXN;
        E_REF_TXN:  if (ref_ready_i) state_q <= E_IDLE;
        default:    state_q <= E_IDLE;
      endcase
    end
  end

  `HRM_ASSERT_HANDSHAKE(a_st_wr, st_wr_valid_o, st_wr_ready_i, {st_wr_desc_o, st_wr_data_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_ready_i, tmr_cmd_o.index, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tctx, tctx_req_valid_o, tctx_req_ready_i, tctx_req_conn_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rdlv, rdlv_valid_o, rdlv_ready_i, rdlv_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rdlv_room, (state_q == E_RDLV_OUT) |-> rq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_st_rsp_expected, st_rsp_valid_i |-> (state_q == E_RD_WAIT), clk_i, rst_ni)
  `HRM_ASSERT(a_tctx_rsp_expected, tctx_rsp_valid_i |-> (state_q == E_LOCK_WAIT), clk_i, rst_ni)

endmodule
