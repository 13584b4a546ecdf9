// =============================================================================
// hrm_tb_cov.svh : functional coverage
// =============================================================================

class hrm_tb_cov;
  typedef enum int {
    EV_ORDERED_RESTART = 0,
    EV_PUSH_REDELIVER  = 1,
    EV_PULL_REDELIVER  = 2,
    EV_FORCED_RNR      = 3,
    EV_RESET_TRAFFIC   = 4,
    EV_RESET_IDLE      = 5,
    EV_FIRST_ACCESS    = 6,
    EV_PSN_WRAP        = 7,
    EV_RSN_WRAP        = 8,
    EV_EACK_WRAP       = 9,
    EV_BUF_REUSE       = 10,
    EV_NVME_HOLD       = 11,
    EV_STALE_RSP       = 12,
    EV_TEARDOWN_OPEN   = 13,
    EV_CIE_AGAIN       = 14,
    EV_RNR_TEARDOWN    = 15,
    EV_UNSYNC_SETUP    = 16,
    EV_PDATA_REFUSED   = 17,
    EV_PDATA_WRAP      = 18
  } event_e;

  typedef enum int {
    BP_PUSH  = 0,
    BP_PULL  = 1,
    BP_CPL   = 2,
    BP_PDATA = 3,
    BP_TREQ  = 4,
    BP_TRSP  = 5,
    BP_REL   = 6,
    BP_AR    = 7,
    BP_R     = 8,
    BP_TX    = 9,
    BP_RX    = 10
  } port_e;

  // ===========================================================================
  // Groups
  // ===========================================================================

  covergroup cg_request with function sample(bit is_pull, bit ordered, bit bad,
                                             int unsigned len, int unsigned offset,
                                             bit cross_4k);
    cp_kind    : coverpoint is_pull;
    cp_ordered : coverpoint ordered;
    cp_bad     : coverpoint bad;
    cp_len     : coverpoint len {
      bins zero     = {0};
      bins sub_beat = {[1 : hrm_tb_base_pkg::BEAT_B - 1]};
      bins one_beat = {hrm_tb_base_pkg::BEAT_B};
      bins mid      = {[hrm_tb_base_pkg::BEAT_B + 1 : hrm_tb_base_pkg::MAX_PAYLOAD - 1]};
      bins largest  = {hrm_tb_base_pkg::MAX_PAYLOAD};
      bins too_long = {[hrm_tb_base_pkg::MAX_PAYLOAD + 1 : $]};
    }
    cp_offset  : coverpoint offset {
      bins aligned  = {0};
      bins low      = {[1 : 3]};
      bins mid      = {[4 : hrm_tb_base_pkg::BEAT_B - 2]};
      bins last     = {hrm_tb_base_pkg::BEAT_B - 1};
    }
    cp_cross4k : coverpoint cross_4k;
    kind_ordered : cross cp_kind, cp_ordered;
    kind_len     : cross cp_kind, cp_len;
  endgroup

  covergroup cg_answer with function sample(bit is_pull, bit ordered, int unsigned status,
                                            bit forced);
    cp_kind    : coverpoint is_pull;
    cp_ordered : coverpoint ordered;
    cp_status  : coverpoint status {
      bins accept = {0};
      bins rnr    = {1};
      bins cie    = {2};
    }
    cp_forced  : coverpoint forced;
    kind_status         : cross cp_kind, cp_status;
    kind_ordered_status : cross cp_kind, cp_ordered, cp_status;
  endgroup

  covergroup cg_cpl with function sample(bit is_pull, bit ordered, int unsigned status);
    cp_kind    : coverpoint is_pull;
    cp_ordered : coverpoint ordered;
    cp_status  : coverpoint status {
      bins ok         = {0};
      bins cie        = {1};
      bins timeout    = {2};
      bins closed     = {3};
      bins host_err   = {4};
      bins retry_exc  = {5};
      bins bad_req    = {6};
      bins remote_err = {7};
    }
    kind_status : cross cp_kind, cp_status;
  endgroup

  covergroup cg_packet with function sample(int unsigned ptype, bit retx, bit [1:0] window,
                                            bit ack_req);
    cp_type   : coverpoint ptype {
      bins push_data = {1};
      bins pull_req  = {2};
      bins pull_data = {3};
      bins resync    = {4};
      bins back      = {5};
      bins eack      = {6};
      bins nack      = {7};
    }
    cp_retx    : coverpoint retx;
    cp_window  : coverpoint window {
      bins data  = {0};
      bins req   = {1};
      bins pdata = {2};
    }
    cp_ack_req : coverpoint ack_req;
    type_retx  : cross cp_type, cp_retx;
    type_win   : cross cp_type, cp_window;
  endgroup

  covergroup cg_nack with function sample(int unsigned kind);
    cp_kind : coverpoint kind {
      bins rnr      = {1};
      bins cie      = {2};
      bins oos      = {3};
      bins resource = {4};
      bins unsync   = {5};
    }
  endgroup

  covergroup cg_backpressure with function sample(int unsigned port);
    cp_port : coverpoint port {
      bins push  = {BP_PUSH};
      bins pull  = {BP_PULL};
      bins cpl   = {BP_CPL};
      bins pdata = {BP_PDATA};
      bins treq  = {BP_TREQ};
      bins trsp  = {BP_TRSP};
      bins rel   = {BP_REL};
      bins ar    = {BP_AR};
      bins r     = {BP_R};
      bins tx    = {BP_TX};
      bins rx    = {BP_RX};
    }
  endgroup

  covergroup cg_event with function sample(int unsigned ev);
    cp_event : coverpoint ev {
      bins ordered_restart = {EV_ORDERED_RESTART};
      bins push_redeliver  = {EV_PUSH_REDELIVER};
      bins pull_redeliver  = {EV_PULL_REDELIVER};
      bins forced_rnr      = {EV_FORCED_RNR};
      bins reset_traffic   = {EV_RESET_TRAFFIC};
      bins reset_idle      = {EV_RESET_IDLE};
      bins first_access    = {EV_FIRST_ACCESS};
      bins psn_wrap        = {EV_PSN_WRAP};
      bins rsn_wrap        = {EV_RSN_WRAP};
      bins eack_wrap       = {EV_EACK_WRAP};
      bins buf_reuse       = {EV_BUF_REUSE};
      bins nvme_hold       = {EV_NVME_HOLD};
      bins stale_rsp       = {EV_STALE_RSP};
      bins teardown_open   = {EV_TEARDOWN_OPEN};
      bins cie_again       = {EV_CIE_AGAIN};
      bins rnr_teardown    = {EV_RNR_TEARDOWN};
      bins unsync_setup    = {EV_UNSYNC_SETUP};
      bins pdata_refused   = {EV_PDATA_REFUSED};
      bins pdata_wrap      = {EV_PDATA_WRAP};
    }
  endgroup

  covergroup cg_build with function sample(int unsigned data_w, int unsigned mtu,
                                            int unsigned num_conn);
    cp_data_w   : coverpoint data_w {
      bins w256  = {256};
      bins w512  = {512};
      bins w1024 = {1024};
    }
    cp_mtu      : coverpoint mtu {
      bins smallest = {128};
      bins mid      = {[129 : 9215]};
      bins largest  = {9216};
    }
    cp_num_conn : coverpoint num_conn {
      bins smallest = {64};
      bins mid      = {[65 : 16383]};
      bins largest  = {16384};
    }
  endgroup

  function new();
    cg_request      = new();
    cg_answer       = new();
    cg_cpl          = new();
    cg_packet       = new();
    cg_nack         = new();
    cg_backpressure = new();
    cg_event        = new();
    cg_build        = new();
    cg_build.sample(hrm_tb_base_pkg::DATA_W, hrm_tb_base_pkg::MTU, hrm_tb_base_pkg::NUM_CONN);
  endfunction

  // ===========================================================================
  // Sampling
  // ===========================================================================

  function void sample_request(hrm_tb_txn t);
    bit cross_4k;
    cross_4k = !t.is_pull && t.len > 0 && ((t.addr & 12'hFFF) + t.len > 4096);
    cg_request.sample(t.is_pull, t.ordered, t.bad, t.len,
                      int'(t.addr % hrm_tb_base_pkg::BEAT_B), cross_4k);
  endfunction

  function void sample_answer(hrm_tb_txn t, int unsigned status);
    cg_answer.sample(t.is_pull, t.ordered, status, 1'b0);
  endfunction

  function void sample_forced(hrm_tb_txn t);
    cg_answer.sample(t.is_pull, t.ordered, 1, 1'b1);
    cg_event.sample(EV_FORCED_RNR);
  endfunction

  function void sample_cpl(hrm_tb_txn t, int unsigned status);
    cg_cpl.sample(t.is_pull, t.ordered, status);
  endfunction

  function void sample_packet(hrm_tb_pkt p);
    cg_packet.sample(p.ptype(), p.f_retx(), p.f_window(), p.f_ack_req());
    if (p.ptype() == 8'h07) cg_nack.sample(p.kind());
  endfunction

  function void sample_bp(int unsigned port);
    cg_backpressure.sample(port);
  endfunction

  function void sample_event(int unsigned ev);
    cg_event.sample(ev);
  endfunction
endclass
