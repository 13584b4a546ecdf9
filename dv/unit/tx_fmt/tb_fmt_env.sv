// =============================================================================
// tb_fmt_env.sv : transmit formatter test environment for one width
// =============================================================================

module tb_fmt_env
  import hrm_pkg::*;
#(
    parameter int unsigned DATA_W        = 256,
    parameter int unsigned READ_CREDIT_B = 32768,
    parameter real         UTIL_MIN      = 0.0
) (
    input  logic clk,
    output logic finished,
    output int   errors
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned LB = $clog2(BYTES);
  localparam int unsigned POOL = 256;
  localparam int unsigned MTU = 9216;
  localparam int unsigned MAX_PAY = MTU - HDR_DATA_B;
  localparam int unsigned BURSTS = 64;
  localparam int unsigned CREDIT = READ_CREDIT_B / BYTES;
  localparam int unsigned CTRL_RUN = 4;
  localparam int unsigned STALL_MAX = 6000;
  localparam int unsigned TPUT_PKTS = 64;
  localparam int unsigned NCONN = 1024;
  localparam int unsigned LABEL_CONNS = 64;  // connections of the packets
  localparam int unsigned CTRL_LAT = 2;  // control valid to first beat on an idle port

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                      rst_n;
  logic         [  TS_W-1:0] ts;
  logic         [  TS_W-1:0] ts_nx;  // the value ts takes at the next edge
  logic                      label_we;
  conn_t                     label_conn;
  flow_label_t               label_val;
  logic                      cmd_valid;
  logic                      cmd_ready;
  tx_cmd_t                   cmd;
  logic         [       1:0] ctrl_valid;
  logic         [       1:0] ctrl_ready;
  ctrl_pkt_t    [       1:0] ctrl;
  logic                      st_rd_valid;
  logic                      st_rd_ready;
  desc_t                     st_rd_desc;
  logic                      st_rsp_valid;
  desc_static_t              st_rsp_data;
  desc_conv_t                st_rsp_conv;
  logic                      time_wr_valid;
  desc_t                     time_wr_desc;
  desc_time_t                time_wr_data;
  logic                      arvalid;
  logic                      arready;
  logic                      arid;
  logic         [ADDR_W-1:0] araddr;
  logic         [       7:0] arlen;
  logic         [       2:0] arsize;
  logic         [       1:0] arburst;
  logic                      rvalid;
  logic                      rready;
  logic         [DATA_W-1:0] rdata;
  logic         [       1:0] rresp;
  logic                      rlast;
  logic                      tvalid;
  logic                      tready;
  logic         [DATA_W-1:0] tdata;
  logic         [ BYTES-1:0] tkeep;
  logic                      tlast;
  tx_tuser_t                 tuser;
  logic                      done_valid;
  logic                      done_ready;
  tx_done_t                  done;
  logic                      ref_valid;
  logic                      ref_ready;
  ref_msg_t                  ref_msg;
  logic                      err_valid;
  err_evt_t                  err_evt;
  logic         [ST_NUM-1:0] stat_inc;

  hrm_tx_fmt #(
      .NUM_CONN     (NCONN),
      .POOL         (POOL),
      .DATA_W       (DATA_W),
      .MTU          (MTU),
      .READ_CREDIT_B(READ_CREDIT_B),
      .READ_BURSTS  (BURSTS)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ts_next_i       (ts_nx),
      .label_wr_valid_i(label_we),
      .label_wr_conn_i (label_conn),
      .label_wr_data_i (label_val),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd),
      .ctrl_valid_i   (ctrl_valid),
      .ctrl_ready_o   (ctrl_ready),
      .ctrl_i         (ctrl),
      .st_rd_valid_o  (st_rd_valid),
      .st_rd_ready_i  (st_rd_ready),
      .st_rd_desc_o   (st_rd_desc),
      .st_rsp_valid_i (st_rsp_valid),
      .st_rsp_data_i  (st_rsp_data),
      .st_rsp_conv_i  (st_rsp_conv),
      .time_wr_valid_o(time_wr_valid),
      .time_wr_desc_o (time_wr_desc),
      .time_wr_data_o (time_wr_data),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (1'b0),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .tx_tvalid_o    (tvalid),
      .tx_tready_i    (tready),
      .tx_tdata_o     (tdata),
      .tx_tkeep_o     (tkeep),
      .tx_tlast_o     (tlast),
      .tx_tuser_o     (tuser),
      .cmd_sent_o     (),
      .done_valid_o   (done_valid),
      .done_ready_i   (done_ready),
      .done_o         (done),
      .ref_valid_o    (ref_valid),
      .ref_ready_i    (ref_ready),
      .ref_o          (ref_msg),
      .err_valid_o    (err_valid),
      .err_o          (err_evt),
      .stat_inc_o     (stat_inc)
  );

  // ===========================================================================
  // Model records
  // ===========================================================================

  class exp_pkt;
    byte unsigned        bytes                               [$];
    bit                  data;  // from a command, carries t1
    bit                  hold;  // hold_ns inserted
    logic         [31:0] arrival;
    bit                  abort;
    longint              t_acc;  // cycle of its handshake
    desc_t               desc;
    conn_t               conn;
    bit                  retx;
    pkt_type_e           kind;
    int unsigned         rbeats;  // host beats read
  endclass

  typedef struct {
    desc_t  desc;
    conn_t  conn;
    bit     err;
    logic [1:0] kind;  // descriptor kind in the error event
    longint need_r;  // read beats seen before the completion
    bit     merged;  // error joins the report its descriptor already waits for
  } exp_done_t;

  typedef struct {
    logic [63:0] addr;
    int unsigned beats;
  } range_t;

  typedef struct {
    logic [63:0] addr;
    int unsigned beats;
    longint      ready_at;
  } burst_t;

  typedef struct {
    desc_static_t data;
    desc_conv_t   conv;
    longint       ready_at;
  } st_rsp_t;

  typedef struct {
    desc_t desc;
    time_t sent;
  } tw_t;

  // Pending stimulus, moved to the expectations at its handshake
  tx_cmd_t      pend_cmd                                       [        $];
  exp_pkt       pend_pkt                                       [        $];
  ctrl_pkt_t    pend_ctrl0                                     [        $];
  exp_pkt       pend_cpkt0                                     [        $];
  ctrl_pkt_t    pend_ctrl1                                     [        $];
  exp_pkt       pend_cpkt1                                     [        $];

  exp_pkt       exp_data                                       [        $];
  exp_pkt       exp_c0                                         [        $];
  exp_pkt       exp_c1                                         [        $];
  exp_done_t    exp_done                                       [        $];
  exp_done_t    exp_ref                                        [        $];
  exp_done_t    exp_err                                        [        $];
  range_t       exp_ar                                         [        $];
  burst_t       bursts                                         [        $];
  st_rsp_t      st_q                                           [        $];
  tw_t          tw_q                                           [        $];
  desc_static_t st_mem                                         [     POOL];
  desc_conv_t   conv_mem                                       [     POOL];

  // ===========================================================================
  // Knobs and counters
  // ===========================================================================

  int unsigned  p_tready = 100;
  int unsigned  p_arready = 100;
  int unsigned  p_rvalid = 100;
  int unsigned  p_strd = 100;
  int unsigned  p_done = 100;
  int unsigned  p_ref = 100;
  int unsigned  p_cmd = 100;
  int unsigned  p_ctrl = 100;
  int unsigned  lat_min = 2;
  int unsigned  lat_max = 20;
  int unsigned  st_lat = 3;
  int unsigned  p_conv = 0;  // descriptors turned into a fill or an error response

  bit           in_reset;
  longint       cyc = 0;
  longint       last_progress = 0;
  longint       r_total;  // read beats accepted since reset
  longint       r_need;  // read beats of the commands accepted
  longint       tw_total;  // send time writes since reset
  longint       done_total;
  longint       ref_total;
  int unsigned  next_desc;
  bit           merge_next;  // the next aborted packet joins a waiting report
  bit           same_conn;  // the next packet keeps its descriptor's connection
  int unsigned  reports[desc_t];  // error reports taken, not yet matched by a drop
  int unsigned  bursts_out;
  int unsigned  beats_out;

  int unsigned  n_pkts;
  int unsigned  n_data;
  int unsigned  n_retx;
  int unsigned  n_ack;
  int unsigned  n_nack;
  int unsigned  n_abort;
  int unsigned  s_pkts;
  int unsigned  s_retx;
  int unsigned  s_ack;
  int unsigned  s_nack;
  int unsigned  n_err_evt;
  int unsigned  n_ctrl_run;
  int unsigned  max_ctrl_run;
  bit           run_check;
  bit           run_armed;
  int unsigned  n_4k_split;
  int unsigned  max_bursts_out;
  int unsigned  max_beats_out;
  int unsigned  acc_bytes[$];  // wire bytes of accepted packets, not yet read
  int unsigned  commit_bytes[$];  // read, first beat not yet presented
  longint       commit_sum;
  longint       max_commit;

  // Throughput record
  bit           meas_on;
  int unsigned  meas_n;
  longint       meas_first                                     [TPUT_PKTS];
  longint       meas_last                                      [TPUT_PKTS];
  longint       meas_beats_first                               [TPUT_PKTS];
  longint       meas_beats_last                                [TPUT_PKTS];
  longint       tx_beats = 0;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  task automatic fail(string why);
    errors++;
    $error("[w%0d] %s", DATA_W, why);
  endtask

  // ===========================================================================
  // Host memory: bytes are a hash of the address
  // ===========================================================================

  function automatic byte unsigned host_byte(logic [63:0] addr);
    logic [31:0] x;
    x = addr[31:0] * 32'h9E37_79B1 + addr[63:32] * 32'h7F4A_7C15;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x[7:0];
  endfunction

  // Beats with address bit 47 and bit 12 set answer SLVERR
  function automatic bit bad_beat(logic [63:0] beat_addr);
    return beat_addr[47] && beat_addr[12];
  endfunction

  // Header struct image, byte 0 is the most significant
  function automatic void put_struct(exp_pkt e, logic [HDR_EACK_B*8-1:0] image, int unsigned n);
    for (int unsigned k = 0; k < n; k++) begin
      e.bytes.push_back(image[8*(n-1-k)+:8]);
    end
  endfunction

  // Window flag of a packet: that of its descriptor's kind, so a fill
  // carries the window of the packet it replaces
  function automatic win_e kind_window(desc_kind_e kind, win_e cmd_window);
    case (kind)
      DK_PUSH:      return WIN_DATA;
      DK_PULL_REQ:  return WIN_REQ;
      DK_PULL_DATA: return WIN_PDATA;
      default:      return cmd_window;
    endcase
  endfunction

  // ===========================================================================
  // Flow labels: every write is kept with its cycle
  // ===========================================================================

  typedef struct {
    longint      cyc;
    flow_label_t label;
    int          seq;
  } lab_w_t;

  lab_w_t lab_hist [LABEL_CONNS][$];
  int     lab_wire_seq[LABEL_CONNS];  // newest write seen on the wire
  int     lab_seq = 0;
  bit     lab_run = 1'b0;
  int unsigned p_label = 3;
  int unsigned n_label_steps;
  longint      last_ctrl_lat;

  // Writes of the parameter RAM's labels, one connection at a time
  always @(posedge clk) begin
    if (label_we && (32'(label_conn) < LABEL_CONNS)) begin
      lab_seq++;
      lab_hist[label_conn].push_back('{cyc: cyc, label: label_val, seq: lab_seq});
      // The oldest entries are never needed again
      while (lab_hist[label_conn].size() > 64) void'(lab_hist[label_conn].pop_front());
    end
    label_we   <= lab_run && chance(p_label);
    label_conn <= conn_t'($urandom_range(0, LABEL_CONNS - 1));
    label_val  <= flow_label_t'($urandom);
  end

  // Every connection gets a label before any packet leaves
  conn_t       init_conn;
  flow_label_t init_label;

  task automatic init_labels();
    lab_run = 1'b0;
    for (int unsigned c = 0; c < NCONN; c++) begin
      @(negedge clk);
      init_conn  = conn_t'(c);
      init_label = flow_label_t'($urandom);
      force label_we = 1'b1;
      force label_conn = init_conn;
      force label_val = init_label;
    end
    @(negedge clk);
    release label_we;
    release label_conn;
    release label_val;
    foreach (lab_wire_seq[c]) lab_wire_seq[c] = 0;
    lab_run = 1'b1;
  endtask

  // Index of the label write a packet carries: the one in force at its
  // handshake or any later one up to its first beat, newest first
  function automatic int label_match(exp_pkt e, flow_label_t got, longint first_cyc);
    int n;
    n = lab_hist[e.conn].size();
    for (int i = n - 1; i >= 0; i--) begin
      if (lab_hist[e.conn][i].cyc >= first_cyc) continue;
      if (lab_hist[e.conn][i].label == got) return i;
      if (lab_hist[e.conn][i].cyc < e.t_acc) break;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Stimulus generation
  // ===========================================================================

  task automatic throttle();
    while (pend_cmd.size() > 16) @(posedge clk);
  endtask

  task automatic gen_data(pkt_type_e kind, logic [63:0] addr, int unsigned len,
                          int unsigned pull_len, logic [7:0] code, bit retx);
    desc_static_t        s;
    tx_cmd_t             c;
    exp_pkt              e;
    hdr_data_t           h;
    hdr_resync_t         r;
    bit                  pay;
    bit                  err;
    bit                  bad;
    bit                  herr;
    desc_conv_t          v;
    pkt_type_e           sent;
    logic         [63:0] a;

    throttle();
    // A fill names the descriptor of the packet it stands for
    s.kind        = (kind == PKT_PULL_REQ) ? DK_PULL_REQ : (kind == PKT_PULL_DATA) ? DK_PULL_DATA :
                    (kind == PKT_RESYNC) ? desc_kind_e'($urandom_range(0, 2)) : DK_PUSH;
    s.conn = same_conn ? st_mem[next_desc].conn : conn_t'($urandom_range(0, LABEL_CONNS - 1));
    s.gen = gen_t'($urandom);
    s.ordered = 1'($urandom);
    s.rsn = seq_t'($urandom);
    s.tag = $urandom;
    s.ulp_hdr = {$urandom, $urandom, $urandom, $urandom};
    s.addr = addr;
    s.len = len_t'(len);
    s.pull_len = len_t'(pull_len);
    s.error = (code != 0);
    s.cie = 1'($urandom);
    s.code = code;
    s.peer_handle = $urandom;

    c.desc = desc_t'(next_desc);
    c.conn = s.conn;
    c.remote_cid = '{gen: gen_t'($urandom), index: 24'($urandom_range(0, 24'h7F_FFFF))};
    c.flow_label = flow_label_t'($urandom);
    c.pkt_type = kind;
    c.window = win_e'($urandom);
    c.psn = seq_t'($urandom);
    c.retx = retx;
    c.ack_req = 1'($urandom);
    c.ordered = 1'($urandom);
    c.host_err = (kind == PKT_PULL_DATA) && ($urandom_range(0, 9) == 0);

    // A converted descriptor is sent as its fill, or a pull response as
    // the host-read error response, whatever the command names
    v = '0;
    if (chance(p_conv)) begin
      v = desc_conv_t'(2'($urandom_range(1, 3)));
      if (kind != PKT_PULL_DATA) v.fill = 1'b1;
    end
    sent = (v.fill || (kind == PKT_RESYNC)) ? PKT_RESYNC : kind;
    herr = (sent == PKT_PULL_DATA) && (c.host_err || v.host_err);
    st_mem[next_desc] = s;
    conv_mem[next_desc] = v;
    next_desc = (next_desc + 1) % POOL;

    e = new();
    e.data = 1'b1;
    e.desc = c.desc;
    e.conn = c.conn;
    // ST_RETX counts the retx flag on the wire, which every fill carries
    e.retx = retx || (sent == PKT_RESYNC) || herr;
    e.kind = sent;
    // An error response, from the descriptor or the command, has no payload
    err = (sent == PKT_PULL_DATA) && (s.error || herr);
    pay = ((sent == PKT_PUSH_DATA) || (sent == PKT_PULL_DATA)) && !err && (len != 0);
    if (sent == PKT_RESYNC) begin
      r               = '0;
      r.dst_cid       = c.remote_cid;
      r.pkt_type      = PKT_RESYNC;
      r.flags.ordered = c.ordered && (s.kind != DK_PULL_DATA);
      r.flags.ack_req = c.ack_req;
      r.flags.retx    = 1'b1;
      r.flags.window  = kind_window(s.kind, c.window);
      r.psn           = c.psn;
      r.rsn           = s.rsn;
      put_struct(e, (HDR_EACK_B * 8)'(r), HDR_SHORT_B);
    end else begin
      h                    = '0;
      h.base.dst_cid       = c.remote_cid;
      h.base.pkt_type      = sent;
      h.base.flags.ordered = c.ordered;
      h.base.flags.ack_req = c.ack_req;
      h.base.flags.retx    = c.retx || herr;
      h.base.flags.window  = kind_window(s.kind, c.window);
      h.base.flags.error   = err;
      h.base.kind          = (err && !herr && s.cie) ? 8'h02 : 8'h00;
      h.base.code          = !err ? 8'h00 : herr ? 8'h01 : code;
      h.base.psn           = c.psn;
      h.base.rsn           = s.rsn;
      h.base.handle        = (sent == PKT_PULL_DATA) ? s.peer_handle : 32'(c.desc);
      h.base.length        = (sent == PKT_PULL_REQ) ? 16'(pull_len) : pay ? 16'(len) : 16'h0;
      h.ulp_hdr            = s.ulp_hdr;
      h.src_handle         = 32'(c.desc);
      put_struct(e, (HDR_EACK_B * 8)'(h), HDR_DATA_B);
    end

    // Payload, zero from the first failing beat on
    bad = 1'b0;
    if (pay) begin
      for (int unsigned i = 0; i < len; i++) begin
        a = addr + 64'(i);
        if (bad_beat({a[63:LB], LB'(0)})) bad = 1'b1;
        e.bytes.push_back(bad ? 8'h00 : host_byte(a));
      end
      e.rbeats = int'((64'(addr[LB-1:0]) + 64'(len) + 64'(BYTES - 1)) >> LB);
    end else begin
      e.rbeats = 0;
    end
    e.abort = bad;

    pend_cmd.push_back(c);
    pend_pkt.push_back(e);
  endtask

  task automatic gen_ctrl(int unsigned src, pkt_type_e kind, bit hold_fix);
    ctrl_pkt_t   c;
    exp_pkt      e;
    hdr_ack_t    a;
    hdr_eack_t   x;
    hdr_nack_t   n;
    hdr_resync_t r;
    wire_cid_t   cid;

    cid = '{gen: gen_t'($urandom), index: 24'($urandom_range(24'h80_0000, 24'hFF_FFFF))};
    e = new();
    c.conn = conn_t'($urandom_range(0, LABEL_CONNS - 1));
    c.flow_label = flow_label_t'($urandom);
    c.pkt_type = kind;
    c.hold_fix = hold_fix;
    c.arrival = ts[31:0] - 32'($urandom_range(0, 5000));
    a = '0;
    a.dst_cid = cid;
    a.pkt_type = kind;
    a.flags.ack_req = 1'($urandom);
    a.data_cum = seq_t'($urandom);
    a.req_cum = seq_t'($urandom);
    a.echo_t1 = {$urandom, $urandom};
    a.echo_psn = seq_t'($urandom);
    a.hold_ns = $urandom;
    case (kind)
      PKT_EACK: begin
        x          = '0;
        x.ack      = a;
        x.data_ack = {$urandom, $urandom, $urandom, $urandom};
        x.data_rx  = {$urandom, $urandom, $urandom, $urandom};
        x.req_rx   = {$urandom, $urandom};
        c.hdr      = (HDR_EACK_B * 8)'(x);
        put_struct(e, c.hdr, HDR_EACK_B);
      end
      PKT_NACK: begin
        n          = '0;
        n.dst_cid  = cid;
        n.pkt_type = PKT_NACK;
        n.kind     = nack_kind_e'($urandom_range(1, 5));
        n.code     = 8'($urandom);
        n.psn      = seq_t'($urandom);
        n.rsn      = seq_t'($urandom);
        n.retry_ns = $urandom;
        n.handle   = $urandom;
        c.hdr      = (HDR_EACK_B * 8)'(n);
        put_struct(e, c.hdr, HDR_SHORT_B);
      end
      PKT_RESYNC: begin
        r                   = '0;
        r.dst_cid           = cid;
        r.pkt_type          = PKT_RESYNC;
        r.flags.full_resync = 1'b1;
        r.psn               = seq_t'($urandom);
        r.rsn               = seq_t'($urandom);
        r.timestamp         = {$urandom, $urandom};
        r.req_psn           = seq_t'($urandom);
        c.hdr               = (HDR_EACK_B * 8)'(r);
        put_struct(e, c.hdr, HDR_SHORT_B);
      end
      default: begin
        c.hdr = (HDR_EACK_B * 8)'(a);
        put_struct(e, c.hdr, HDR_SHORT_B);
      end
    endcase
    e.data    = 1'b0;
    e.hold    = hold_fix;
    e.arrival = c.arrival;
    e.abort   = 1'b0;
    e.conn    = c.conn;
    e.kind    = kind;
    if (src == 0) begin
      pend_ctrl0.push_back(c);
      pend_cpkt0.push_back(e);
    end else begin
      pend_ctrl1.push_back(c);
      pend_cpkt1.push_back(e);
    end
  endtask

  task automatic gen_ctrl_any(int unsigned src);
    int unsigned pick;
    pick = $urandom_range(0, 3);
    case (pick)
      0:       gen_ctrl(src, PKT_BACK, 1'($urandom));
      1:       gen_ctrl(src, PKT_EACK, 1'($urandom));
      2:       gen_ctrl(src, PKT_NACK, 1'b0);
      default: gen_ctrl(src, PKT_RESYNC, 1'b0);
    endcase
  endtask

  function automatic logic [63:0] rand_base();
    return {24'h0, 8'($urandom), $urandom} & ~64'(BYTES - 1);
  endfunction

  // ===========================================================================
  // Command and control drivers
  // ===========================================================================

  // Stimulus is presented in reset too, where it must not be taken
  always @(posedge clk) begin
    if (in_reset) begin
      r_need <= 0;
      if (cmd_valid && cmd_ready) fail("command taken in reset");
      cmd_valid <= (pend_cmd.size() > 0);
      if (pend_cmd.size() > 0) cmd <= pend_cmd[0];
    end else begin
      if (cmd_valid && cmd_ready) begin
        accept_cmd();
      end
      if (!(cmd_valid && !cmd_ready)) begin
        if ((pend_cmd.size() > 0) && chance(p_cmd)) begin
          cmd_valid <= 1'b1;
          cmd       <= pend_cmd[0];
        end else begin
          cmd_valid <= 1'b0;
        end
      end
    end
  end

  task automatic accept_cmd();
    exp_pkt    e;
    exp_done_t d;
    e = pend_pkt.pop_front();
    void'(pend_cmd.pop_front());
    e.t_acc = cyc;
    exp_data.push_back(e);
    acc_bytes.push_back(e.bytes.size());
    d = '{
        desc: e.desc,
        conn: e.conn,
        err: e.abort,
        kind: (e.kind == PKT_PULL_DATA) ? 2'(DK_PULL_DATA) : 2'(DK_PUSH),
        need_r: r_need + longint'(e.rbeats),
        merged: merge_next && e.abort
    };
    r_need <= d.need_r;
    // Only read errors are reported, and a descriptor waits for one report
    if (e.abort && !d.merged) exp_done.push_back(d);
    if (e.abort) merge_next = 1'b0;
    exp_ref.push_back(d);
    if (e.abort) exp_err.push_back(d);
    if (e.rbeats != 0) begin
      exp_ar.push_back('{addr: (st_mem[e.desc[7:0]].addr & ~64'(BYTES - 1)), beats: e.rbeats});
    end
  endtask

  always @(posedge clk) begin
    if (in_reset) begin
      if ((ctrl_valid & ctrl_ready) != 2'b00) fail("control packet taken in reset");
      ctrl_valid <= {pend_ctrl1.size() > 0, pend_ctrl0.size() > 0};
      if (pend_ctrl0.size() > 0) ctrl[0] <= pend_ctrl0[0];
      if (pend_ctrl1.size() > 0) ctrl[1] <= pend_ctrl1[0];
    end else begin
      if (ctrl_valid[0] && ctrl_ready[0]) begin
        pend_cpkt0[0].t_acc = cyc;
        exp_c0.push_back(pend_cpkt0.pop_front());
        void'(pend_ctrl0.pop_front());
      end
      if (ctrl_valid[1] && ctrl_ready[1]) begin
        pend_cpkt1[0].t_acc = cyc;
        exp_c1.push_back(pend_cpkt1.pop_front());
        void'(pend_ctrl1.pop_front());
      end
      if (!(ctrl_valid[0] && !ctrl_ready[0])) begin
        ctrl_valid[0] <= (pend_ctrl0.size() > 0) && chance(p_ctrl);
        if (pend_ctrl0.size() > 0) ctrl[0] <= pend_ctrl0[0];
      end
      if (!(ctrl_valid[1] && !ctrl_ready[1])) begin
        ctrl_valid[1] <= (pend_ctrl1.size() > 0) && chance(p_ctrl);
        if (pend_ctrl1.size() > 0) ctrl[1] <= pend_ctrl1[0];
      end
    end
  end

  // ===========================================================================
  // Descriptor store: in-order responses after a random delay
  // ===========================================================================

  always @(posedge clk) begin
    if (in_reset) begin
      st_rd_ready  <= chance(50);
      st_rsp_valid <= 1'b0;
    end else begin
      if (st_rd_valid && st_rd_ready) begin
        if (32'(st_rd_desc) >= POOL) fail("static read beyond the pool");
        st_q.push_back('{data: st_mem[st_rd_desc[7:0]],
                       conv: conv_mem[st_rd_desc[7:0]],
                       ready_at: cyc + 1 + longint'($urandom_range(0, st_lat))});
        if ((st_q.size() > 1) && (st_q[$].ready_at < st_q[$-1].ready_at)) begin
          st_q[$].ready_at = st_q[$-1].ready_at;
        end
      end
      st_rd_ready  <= chance(p_strd);
      st_rsp_valid <= 1'b0;
      if ((st_q.size() > 0) && (st_q[0].ready_at <= cyc)) begin
        st_rsp_valid <= 1'b1;
        st_rsp_data  <= st_q[0].data;
        st_rsp_conv  <= st_q[0].conv;
        void'(st_q.pop_front());
      end
    end
  end

  // ===========================================================================
  // Commitment: a packet counts its wire bytes from its descriptor read to
  // its first beat, which is presented in the cycle of its send time write
  // ===========================================================================

  always @(posedge clk) begin
    if (in_reset) begin
      acc_bytes.delete();
      commit_bytes.delete();
      commit_sum = 0;
    end else begin
      if (time_wr_valid) begin
        if (commit_bytes.size() == 0) begin
          fail("send time written for a packet never read");
        end else begin
          commit_sum -= longint'(commit_bytes.pop_front());
        end
      end
      if (st_rd_valid && st_rd_ready) begin
        if (commit_sum >= longint'(READ_CREDIT_B)) begin
          fail($sformatf("descriptor read issued with %0d bytes committed", commit_sum));
        end
        if (acc_bytes.size() == 0) begin
          fail("descriptor read without a command");
        end else begin
          commit_bytes.push_back(acc_bytes[0]);
          commit_sum += longint'(acc_bytes.pop_front());
        end
        if (commit_sum > max_commit) max_commit = commit_sum;
      end
    end
  end

  // ===========================================================================
  // AXI4 slave: in-order bursts after a latency
  // ===========================================================================

  int unsigned               r_idx;
  int unsigned               r_next;
  int unsigned               ar_beats;
  logic        [       63:0] beat_addr;
  logic                      ar_hold_q;
  logic        [ADDR_W+13:0] ar_prev_q;

  always @(posedge clk) begin
    if (in_reset) begin
      arready    <= chance(50);
      rvalid     <= 1'b0;
      ar_hold_q  <= 1'b0;
      r_idx      <= 0;
      r_total    <= 0;
      bursts_out <= 0;
      beats_out  <= 0;
    end else begin
      // Address channel
      if (ar_hold_q && !(arvalid && ({araddr, arlen, arsize, arburst, arid} == ar_prev_q))) begin
        fail("AR changed before arready");
      end
      ar_hold_q <= arvalid && !arready;
      ar_prev_q <= {araddr, arlen, arsize, arburst, arid};
      if (arvalid && arready) check_ar();
      arready <= chance(p_arready);

      // Data channel
      r_next = r_idx;
      if (rvalid && rready) begin
        r_total <= r_total + 1;
        if (rlast) begin
          void'(bursts.pop_front());
          r_next = 0;
        end else begin
          r_next = r_idx + 1;
        end
      end
      r_idx <= r_next;
      ar_beats = (arvalid && arready) ? int'(arlen) + 1 : 0;
      bursts_out <= bursts_out + ((arvalid && arready) ? 1 : 0) - ((rvalid && rready && rlast) ? 1 : 0);
      beats_out <= beats_out + ar_beats - ((rvalid && rready) ? 1 : 0);
      if (!(rvalid && !rready)) begin
        if ((bursts.size() > 0) && (bursts[0].ready_at <= cyc) && chance(p_rvalid)) begin
          beat_addr = bursts[0].addr + 64'(r_next * BYTES);
          rvalid <= 1'b1;
          for (int unsigned t = 0; t < BYTES; t++) rdata[8*t+:8] <= host_byte(beat_addr + 64'(t));
          rresp <= bad_beat(beat_addr) ? 2'b10 : 2'b00;
          rlast <= (r_next == bursts[0].beats - 1);
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  task automatic check_ar();
    int unsigned beats;
    logic [63:0] end_addr;
    beats = int'(arlen) + 1;
    end_addr = araddr + 64'(beats * BYTES);
    if (arid != 1'b0) fail("ARID not zero");
    if (arsize != 3'(LB)) fail("ARSIZE not the bus width");
    if (arburst != 2'b01) fail("ARBURST not INCR");
    if (araddr[LB-1:0] != '0) fail("ARADDR not beat aligned");
    if ((64'(araddr[11:0]) + 64'(beats * BYTES)) > 64'd4096) fail("burst crosses 4 KB");
    if (exp_ar.size() == 0) begin
      fail("unexpected read burst");
    end else begin
      if (araddr != exp_ar[0].addr) begin
        fail($sformatf("burst address %h, expected %h", araddr, exp_ar[0].addr));
      end
      if (beats > exp_ar[0].beats) begin
        fail("burst longer than the payload");
      end else begin
        // A burst stops early only at a 4 KB boundary
        if ((beats < exp_ar[0].beats) && (end_addr[11:0] != 12'h000)) begin
          fail("burst split away from a 4 KB boundary");
        end
        if (beats < exp_ar[0].beats) n_4k_split++;
        exp_ar[0].addr  = end_addr;
        exp_ar[0].beats = exp_ar[0].beats - beats;
        if (exp_ar[0].beats == 0) void'(exp_ar.pop_front());
      end
    end
    bursts.push_back('{addr: araddr, beats: beats,
                     ready_at: cyc + longint'($urandom_range(lat_min, lat_max))});
    if ((bursts.size() > 1) && (bursts[$].ready_at < bursts[$-1].ready_at)) begin
      bursts[$].ready_at = bursts[$-1].ready_at;
    end
    if (bursts_out + 1 > max_bursts_out) max_bursts_out = bursts_out + 1;
    if (beats_out + beats > max_beats_out) max_beats_out = beats_out + beats;
    if (bursts_out + 1 > BURSTS) fail("too many bursts outstanding");
    if (beats_out + beats > CREDIT) fail("read byte credit exceeded");
  endtask

  // ===========================================================================
  // Stream sink and packet checker
  // ===========================================================================

  logic                    tx_pend_q;
  bit                      in_pkt;
  byte unsigned            got                                                [$];
  logic         [TS_W-1:0] got_t1;
  longint                  got_pres_cyc;
  logic         [    19:0] got_flow;
  bit                      got_abort;
  longint                  got_first_cyc;
  longint                  got_first_beats;

  always @(posedge clk) begin
    ts        <= (cyc == 0) ? 64'h0000_0001_FFFF_F000 : ts_nx;
    ts_nx     <= (cyc == 0) ? 64'h0000_0001_FFFF_F001 : ts_nx + 64'(1 + $urandom_range(0, 2));
    cyc       <= cyc + 1;
    if (in_reset || (tvalid && tready) || (rvalid && rready) || (done_valid && done_ready)) begin
      last_progress <= cyc;
    end
  end

  always @(posedge clk) begin
    if (in_reset) begin
      tready    <= chance(50);
      tx_pend_q <= 1'b0;
      in_pkt     = 1'b0;
      tw_total   = 0;
      n_ctrl_run = 0;
      run_armed  = 1'b0;
      got.delete();
      tw_q.delete();
    end else begin
      if (time_wr_valid) begin
        tw_q.push_back('{desc: time_wr_desc, sent: time_wr_data.sent});
        tw_total++;
      end
      if (tvalid) begin
        // t1 is the time of the cycle in which the first beat is first
        // presented, held while the beat waits
        if (!tx_pend_q && !in_pkt) begin
          got_t1 = ts;
          got_pres_cyc = cyc;
        end
        if (tready) begin
          take_beat();
        end
      end
      tx_pend_q <= tvalid && !tready;
      tready    <= chance(p_tready);
    end
  end

  task automatic take_beat();
    int unsigned n;
    tx_beats++;
    if (!in_pkt) begin
      in_pkt          = 1'b1;
      got_flow        = tuser.flow_label;
      got_first_cyc   = cyc;
      got_first_beats = tx_beats;
      got.delete();
    end
    if (tuser.flow_label != got_flow) fail("flow label changed inside a packet");
    if (tuser.pkt_abort && !tlast) fail("pkt_abort before the last beat");
    n = 0;
    while ((n < BYTES) && tkeep[n]) n++;
    for (int unsigned t = n; t < BYTES; t++) begin
      if (tkeep[t]) fail("tkeep not contiguous");
    end
    if (n == 0) fail("empty beat");
    if (!tlast && (n != BYTES)) fail("partial beat before tlast");
    for (int unsigned t = 0; t < n; t++) got.push_back(tdata[8*t+:8]);
    if (tlast) begin
      got_abort = tuser.pkt_abort;
      in_pkt    = 1'b0;
      check_packet();
    end
  endtask

  function automatic bit same(exp_pkt e, ref byte unsigned want[$]);
    logic [31:0] hold;
    want = e.bytes;
    if (e.data || (e.kind == PKT_RESYNC)) begin
      for (int unsigned j = 0; j < 8; j++) want[16+j] = got_t1[8*(7-j)+:8];
    end
    if (e.hold) begin
      hold = got_t1[31:0] - e.arrival;
      for (int unsigned j = 0; j < 4; j++) want[28+j] = hold[8*(3-j)+:8];
    end
    return (want == got) && (e.abort == got_abort) && (label_match(e, got_flow, got_pres_cyc) >= 0);
  endfunction

  task automatic check_packet();
    byte unsigned want[$];
    exp_pkt       e;
    int           src;
    src = -1;
    if ((exp_data.size() > 0) && same(exp_data[0], want)) src = 0;
    else if ((exp_c0.size() > 0) && same(exp_c0[0], want)) src = 1;
    else if ((exp_c1.size() > 0) && same(exp_c1[0], want)) src = 2;
    if (src < 0) begin
      report_mismatch();
      return;
    end
    case (src)
      0:       e = exp_data.pop_front();
      1:       e = exp_c0.pop_front();
      default: e = exp_c1.pop_front();
    endcase
    n_pkts++;
    begin
      int m;
      m = label_match(e, got_flow, got_pres_cyc);
      if (lab_hist[e.conn][m].seq < lab_wire_seq[e.conn]) begin
        fail($sformatf("conn %0d flow label stepped back on the wire", e.conn));
      end
      lab_wire_seq[e.conn] = lab_hist[e.conn][m].seq;
      if (lab_hist[e.conn][m].cyc >= e.t_acc) n_label_steps++;
    end
    if (!e.data) last_ctrl_lat = got_pres_cyc - e.t_acc;
    if (e.kind inside {PKT_BACK, PKT_EACK} && !e.data) n_ack++;
    if (e.kind == PKT_NACK) n_nack++;
    if (e.abort) n_abort++;
    if (e.data) begin
      n_data++;
      if (e.retx) n_retx++;
      if (tw_q.size() == 0) begin
        fail("no send time written for a data packet");
      end else begin
        tw_t tw;
        tw = tw_q.pop_front();
        if ((tw.desc != e.desc) || (tw.sent != got_t1[31:0])) begin
          fail($sformatf(
               "send time write %0d/%h, expected %0d/%h", tw.desc, tw.sent, e.desc, got_t1[31:0]));
        end
      end
      if (run_check && run_armed && (n_ctrl_run > max_ctrl_run)) max_ctrl_run = n_ctrl_run;
      if (!run_check) max_ctrl_run = 0;
      run_armed  = run_check;
      n_ctrl_run = 0;
      if (meas_on && (meas_n < TPUT_PKTS)) begin
        meas_first[meas_n]       = got_first_cyc;
        meas_last[meas_n]        = cyc;
        meas_beats_first[meas_n] = got_first_beats;
        meas_beats_last[meas_n]  = tx_beats;
        meas_n++;
      end
    end else begin
      n_ctrl_run++;
    end
  endtask

  task automatic report_mismatch();
    byte unsigned want[$];
    exp_pkt       e;
    string        who;
    e = null;
    if (exp_data.size() > 0) begin
      e   = exp_data[0];
      who = "data";
    end else if (exp_c0.size() > 0) begin
      e   = exp_c0[0];
      who = "ctrl0";
    end else if (exp_c1.size() > 0) begin
      e   = exp_c1[0];
      who = "ctrl1";
    end
    if (e == null) begin
      fail($sformatf("unexpected packet of %0d bytes", got.size()));
      return;
    end
    void'(same(e, want));
    if (want.size() != got.size()) begin
      fail($sformatf(
           "packet of %0d bytes, %s head has %0d (type %s)",
           got.size(),
           who,
           want.size(),
           e.kind.name()
           ));
    end else if (e.abort != got_abort) begin
      fail($sformatf("abort %0d, expected %0d", got_abort, e.abort));
    end else if (label_match(e, got_flow, got_pres_cyc) < 0) begin
      fail($sformatf("%s %s flow label %h is none of its connection's since its handshake", who,
                     e.kind.name(), got_flow));
    end else begin
      for (int unsigned k = 0; k < want.size(); k++) begin
        if (want[k] != got[k]) begin
          fail($sformatf(
               "%s %s byte %0d is %h, expected %h (%0d bytes)",
               who,
               e.kind.name(),
               k,
               got[k],
               want[k],
               want.size()
               ));
          break;
        end
      end
    end
    // Drop the head to resynchronize
    if (who == "data") void'(exp_data.pop_front());
    else if (who == "ctrl0") void'(exp_c0.pop_front());
    else void'(exp_c1.pop_front());
  endtask

  // ===========================================================================
  // Completion, reference, error and statistics monitors
  // ===========================================================================

  always @(posedge clk) begin
    if (in_reset) begin
      done_ready <= chance(50);
      ref_ready  <= chance(50);
      done_total <= 0;
      ref_total  <= 0;
      // A strobe in flight at the reset is lost with the packet count
      s_pkts     <= n_pkts;
      s_retx     <= n_retx;
      s_ack      <= n_ack;
      s_nack     <= n_nack;
    end else begin
      if (done_valid && done_ready) begin
        if (exp_done.size() == 0) begin
          fail("unexpected done");
        end else begin
          exp_done_t d;
          d = exp_done.pop_front();
          if ((done.desc != d.desc) || (done.conn != d.conn) || (done.read_err != d.err)) begin
            fail($sformatf(
                 "done %0d/%0d/%0d, expected %0d/%0d/%0d",
                 done.desc,
                 done.conn,
                 done.read_err,
                 d.desc,
                 d.conn,
                 d.err
                 ));
          end
          if (r_total < d.need_r) fail("done before the last host read");
          if (tw_total <= done_total) fail("done before the send time write");
          reports[done.desc]++;
        end
      end
      // A reported packet keeps its reference until its report is taken, so
      // drops of one descriptor match a packet that needs no report first
      if (ref_valid && ref_ready) begin
        int found;
        found = -1;
        foreach (exp_ref[k]) begin
          if ((found < 0) && (exp_ref[k].desc == ref_msg.desc) &&
              (!exp_ref[k].err || exp_ref[k].merged)) begin
            found = k;
          end
        end
        foreach (exp_ref[k]) begin
          if ((found < 0) && (exp_ref[k].desc == ref_msg.desc)) found = k;
        end
        if (found < 0) begin
          fail("unexpected reference drop");
        end else begin
          exp_done_t d;
          d = exp_ref[found];
          exp_ref.delete(found);
          if ((ref_msg.kind != REF_SEND) || ref_msg.take) fail("reference drop differs");
          if (r_total < d.need_r) fail("reference dropped before the last host read");
          if (tw_total <= ref_total) fail("reference dropped before the send time write");
          if (d.err && !d.merged) begin
            if (!reports.exists(d.desc) || (reports[d.desc] == 0)) begin
              fail("reference of an aborted packet dropped before its report");
            end else begin
              reports[d.desc]--;
            end
          end
        end
      end
      if (err_valid) begin
        n_err_evt++;
        if (exp_err.size() == 0) begin
          fail("unexpected error event");
        end else begin
          exp_done_t d;
          d = exp_err.pop_front();
          if ((err_evt.kind != EVT_HOST_READ) || (err_evt.conn != d.conn)
              || (err_evt.info != {d.kind, 12'(d.desc)})) begin
            fail("error event differs");
          end
        end
      end
      s_pkts <= s_pkts + int'(stat_inc[ST_TX_PKTS]);
      s_retx <= s_retx + int'(stat_inc[ST_RETX]);
      s_ack  <= s_ack + int'(stat_inc[ST_ACK_TX]);
      s_nack <= s_nack + int'(stat_inc[ST_NACK_TX]);
      for (int unsigned k = 0; k < ST_NUM; k++) begin
        if (stat_inc[k] && !(k inside {ST_TX_PKTS, ST_RETX, ST_ACK_TX, ST_NACK_TX})) begin
          fail("unexpected statistics strobe");
        end
      end
      if (done_valid && done_ready) done_total <= done_total + 1;
      if (ref_valid && ref_ready) ref_total <= ref_total + 1;
      done_ready <= chance(p_done);
      ref_ready  <= chance(p_ref);
    end
  end

  // ===========================================================================
  // Sequencing helpers
  // ===========================================================================

  function automatic bit idle();
    return (pend_cmd.size() == 0) && (pend_ctrl0.size() == 0) && (pend_ctrl1.size() == 0)
        && (exp_data.size() == 0) && (exp_c0.size() == 0) && (exp_c1.size() == 0)
        && (exp_done.size() == 0) && (exp_ref.size() == 0) && !in_pkt;
  endfunction

  task automatic wait_idle(string phase);
    longint start;
    start = cyc;
    while (!idle()) begin
      @(posedge clk);
      if ((cyc - start > longint'(STALL_MAX)) && (cyc - last_progress > longint'(STALL_MAX))) begin
        fail($sformatf(
             "%s: no progress for %0d cycles (data %0d, ctrl %0d/%0d, done %0d)",
             phase,
             STALL_MAX,
             exp_data.size(),
             exp_c0.size(),
             exp_c1.size(),
             exp_done.size()
             ));
        apply_reset(3);
        break;
      end
    end
    repeat (20) @(posedge clk);
    if (exp_ar.size() != 0) fail($sformatf("%s: reads never issued", phase));
    if (exp_err.size() != 0) fail($sformatf("%s: error events missing", phase));
    if (tw_q.size() != 0) fail($sformatf("%s: extra send time writes", phase));
    $display("[w%0d] %s done at cycle %0d, %0d packets so far", DATA_W, phase, cyc, n_pkts);
  endtask

  task automatic flush_model();
    pend_cmd.delete();
    pend_pkt.delete();
    pend_ctrl0.delete();
    pend_cpkt0.delete();
    pend_ctrl1.delete();
    pend_cpkt1.delete();
    exp_data.delete();
    exp_c0.delete();
    exp_c1.delete();
    exp_done.delete();
    exp_ref.delete();
    exp_err.delete();
    reports.delete();
    exp_ar.delete();
    bursts.delete();
    st_q.delete();
  endtask

  task automatic set_knobs(bit stress);
    if (stress) begin
      p_tready  = $urandom_range(30, 100);
      p_arready = $urandom_range(30, 100);
      p_rvalid  = $urandom_range(40, 100);
      p_strd    = $urandom_range(30, 100);
      p_done    = $urandom_range(20, 100);
      p_ref     = $urandom_range(20, 100);
      p_cmd     = $urandom_range(30, 100);
      p_ctrl    = $urandom_range(30, 100);
      lat_min   = $urandom_range(1, 10);
      lat_max   = lat_min + $urandom_range(0, 60);
      st_lat    = $urandom_range(0, 4);
    end else begin
      p_tready  = 100;
      p_arready = 100;
      p_rvalid  = 100;
      p_strd    = 100;
      p_done    = 100;
      p_ref     = 100;
      p_cmd     = 100;
      p_ctrl    = 100;
      lat_min   = 2;
      lat_max   = 2;
      st_lat    = 0;
    end
  endtask

  // Reset, with the stimulus for the first cycle after it already presented
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n    = 1'b0;
    in_reset = 1'b1;
    flush_model();
    repeat (cycles) @(negedge clk);
    gen_data(PKT_PUSH_DATA, rand_base() + 64'($urandom_range(0, BYTES - 1)), 300, 0, 8'h00, 1'b0);
    gen_ctrl(0, PKT_BACK, 1'b1);
    gen_ctrl(1, PKT_NACK, 1'b0);
    @(negedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic phase_types();
    logic [63:0] base;
    set_knobs(1'b0);
    base = rand_base();
    gen_data(PKT_PUSH_DATA, base + 64'd5, 100, 0, 8'h00, 1'b0);
    gen_data(PKT_PUSH_DATA, base, 0, 0, 8'h00, 1'b0);
    gen_data(PKT_PULL_REQ, base, 777, 4000, 8'h00, 1'b0);
    gen_data(PKT_PULL_DATA, base + 64'd3, 200, 0, 8'h00, 1'b0);
    gen_data(PKT_PULL_DATA, base, 0, 0, 8'h2A, 1'b0);
    gen_data(PKT_PULL_DATA, base, 0, 0, 8'h00, 1'b0);
    gen_data(PKT_RESYNC, base, 64, 0, 8'h00, 1'b1);
    gen_data(PKT_PUSH_DATA, base + 64'd9, 1000, 0, 8'h00, 1'b1);
    for (int unsigned i = 0; i < 2; i++) begin
      gen_ctrl(i, PKT_BACK, 1'b0);
      gen_ctrl(i, PKT_BACK, 1'b1);
      gen_ctrl(i, PKT_EACK, 1'b0);
      gen_ctrl(i, PKT_EACK, 1'b1);
      gen_ctrl(i, PKT_NACK, 1'b0);
      gen_ctrl(i, PKT_RESYNC, 1'b0);
    end
    wait_idle("header types");
  endtask

  // Every host offset with lengths around the beat size
  task automatic phase_offsets();
    int unsigned lens[6];
    for (int unsigned off = 0; off < BYTES; off++) begin
      if (off % 16 == 0) set_knobs(1'b1);
      lens[0] = 1;
      lens[1] = BYTES - off;
      lens[2] = BYTES + 1;
      lens[3] = 2 * BYTES + (off * 7) % BYTES;
      lens[4] = 64 + off;
      lens[5] = $urandom_range(1, 600);
      foreach (lens[j]) begin
        gen_data(($urandom_range(0, 3) == 0) ? PKT_PULL_DATA : PKT_PUSH_DATA,
                 rand_base() + 64'(off), lens[j], 0, 8'h00, 1'($urandom));
      end
      if (chance(30)) gen_ctrl_any($urandom_range(0, 1));
    end
    wait_idle("offsets");
  endtask

  // Lengths from zero up, 4 KB splits and the largest payload
  task automatic phase_lengths();
    logic [63:0] page;
    set_knobs(1'b1);
    for (int unsigned len = 0; len <= 3 * BYTES + 80; len++) begin
      gen_data(PKT_PUSH_DATA, rand_base() + 64'($urandom_range(0, BYTES - 1)), len, 0, 8'h00, 1'b0);
    end
    for (int unsigned i = 0; i < 12; i++) begin
      page = rand_base() & ~64'hFFF;
      gen_data(PKT_PUSH_DATA, page, 4096, 0, 8'h00, 1'b0);
      gen_data(PKT_PUSH_DATA, page + 64'h1000 + 64'($urandom_range(1, 4095)), 4096, 0, 8'h00, 1'b0);
      gen_data(PKT_PULL_DATA, page + 64'h3000 - 64'($urandom_range(1, 300)), $urandom_range(
               301, 2000), 0, 8'h00, 1'b0);
      gen_data(PKT_PUSH_DATA, page + 64'h5000 - 64'(BYTES), BYTES + 1, 0, 8'h00, 1'b0);
    end
    for (int unsigned i = 0; i < 4; i++) begin
      gen_data(PKT_PUSH_DATA, rand_base() + 64'($urandom_range(0, BYTES - 1)), MAX_PAY, 0, 8'h00,
               1'b0);
      gen_data(PKT_PUSH_DATA, rand_base() + 64'($urandom_range(0, 4095)), $urandom_range(
               4097, MAX_PAY), 0, 8'h00, 1'b0);
    end
    wait_idle("lengths");
  endtask

  // Host read errors at the start, in the middle and before good beats
  task automatic phase_errors();
    logic [63:0] bad;
    set_knobs(1'b1);
    for (int unsigned i = 0; i < 16; i++) begin
      bad = (64'h8000_0000_0000 | (rand_base() & 64'h00FF_FFFF_E000));
      gen_data(PKT_PUSH_DATA, bad + 64'h1000 + 64'($urandom_range(0, 200)), $urandom_range(1, 900),
               0, 8'h00, 1'b0);
      gen_data(PKT_PUSH_DATA, bad + 64'h1000 - 64'($urandom_range(1, 500)), $urandom_range(501, 3000
               ), 0, 8'h00, 1'b0);
      gen_data(PKT_PULL_DATA, bad + 64'h2000 - 64'($urandom_range(1, 700)), $urandom_range(701, 2500
               ), 0, 8'h00, 1'b0);
      gen_data(PKT_PUSH_DATA, rand_base() + 64'($urandom_range(0, 99)), $urandom_range(1, 500), 0,
               8'h00, 1'b0);
    end
    wait_idle("read errors");
  endtask

  // A second read error on a descriptor whose report waits joins that report
  task automatic phase_merge();
    logic [63:0] bad;
    int unsigned desc;
    set_knobs(1'b0);
    p_done = 0;
    bad    = (64'h8000_0000_0000 | (rand_base() & 64'h00FF_FFFF_E000)) + 64'h1000;
    desc   = next_desc;
    gen_data(PKT_PUSH_DATA, bad, 300, 0, 8'h00, 1'b0);
    while ((exp_data.size() != 0) || (pend_cmd.size() != 0)) @(posedge clk);
    repeat (40) @(posedge clk);
    if (exp_done.size() != 1) fail("merge: the first report is not waiting");
    next_desc  = desc;
    same_conn  = 1'b1;
    merge_next = 1'b1;
    gen_data(PKT_PUSH_DATA, bad, 300, 0, 8'h00, 1'b1);
    same_conn = 1'b0;
    while ((exp_data.size() != 0) || (pend_cmd.size() != 0)) @(posedge clk);
    repeat (40) @(posedge clk);
    if (exp_ref.size() != 1) fail("merge: the joining packet kept its reference");
    p_done = 100;
    wait_idle("merged read errors");
    next_desc = (desc + 1) % POOL;
  endtask

  // Converted descriptors among plain ones, some at failing addresses,
  // which a fill or an error response never reads
  task automatic phase_conversions();
    logic [63:0] addr;
    int unsigned pick;
    set_knobs(1'b1);
    p_conv = 50;
    for (int unsigned i = 0; i < 120; i++) begin
      addr = rand_base() + 64'($urandom_range(0, 4095));
      if (chance(20)) addr = addr | 64'h8000_0000_0000;
      pick = $urandom_range(0, 99);
      if (pick < 40) gen_data(PKT_PUSH_DATA, addr, $urandom_range(0, 3000), 0, 8'h00, 1'(chance(50)));
      else if (pick < 60)
        gen_data(PKT_PULL_REQ, addr, 0, $urandom_range(1, MAX_PAY), 8'h00, 1'(chance(50)));
      else gen_data(PKT_PULL_DATA, addr, $urandom_range(0, 3000), 0, chance(10) ? 8'h2B : 8'h00,
                    1'(chance(50)));
      if (chance(20)) gen_ctrl_any(0);
    end
    wait_idle("conversions");
    p_conv = 0;

    // Checked here too, because the reset phase later sets the counts equal
    repeat (4) @(posedge clk);
    if ((s_pkts != n_pkts) || (s_retx != n_retx)) begin
      fail($sformatf("conversions: %0d packets and %0d with retx counted, %0d and %0d sent", s_pkts,
                     s_retx, n_pkts, n_retx));
    end
  endtask

  task automatic phase_random(int unsigned count);
    int unsigned pick;
    int unsigned len;
    logic [63:0] addr;
    for (int unsigned i = 0; i < count; i++) begin
      if (i % 50 == 0) set_knobs(1'b1);
      pick = $urandom_range(0, 99);
      if (pick < 30) len = $urandom_range(1, 256);
      else if (pick < 60) len = $urandom_range(257, 1500);
      else if (pick < 80) len = $urandom_range(1501, 4096);
      else if (pick < 88) len = $urandom_range(4097, MAX_PAY);
      else len = 0;
      addr = rand_base() + 64'($urandom_range(0, 8191));
      if (chance(5)) addr = addr | 64'h8000_0000_0000;
      pick = $urandom_range(0, 99);
      if (pick < 55) gen_data(PKT_PUSH_DATA, addr, len, 0, 8'h00, 1'(chance(20)));
      else if (pick < 70)
        gen_data(PKT_PULL_REQ, addr, len, $urandom_range(1, MAX_PAY), 8'h00, 1'(chance(20)));
      else if (pick < 90)
        gen_data(PKT_PULL_DATA, addr, len, 0, chance(10) ? 8'h11 : 8'h00, 1'(chance(20)));
      else gen_data(PKT_RESYNC, addr, len, 0, 8'h00, 1'b1);
      if (chance(40)) gen_ctrl_any(0);
      if (chance(30)) gen_ctrl_any(1);
    end
    wait_idle("random");
  endtask

  // Both control inputs flooded while requests wait
  task automatic phase_flood();
    set_knobs(1'b0);
    run_check    = 1'b1;
    run_armed    = 1'b0;
    max_ctrl_run = 0;
    for (int unsigned i = 0; i < 150; i++) begin
      gen_ctrl_any(0);
      gen_ctrl_any(1);
    end
    for (int unsigned i = 0; i < 40; i++) begin
      gen_data(PKT_PULL_REQ, 64'h0, 0, 100, 8'h00, 1'b0);
    end
    wait_idle("control flood");
    run_check = 1'b0;
    $display("[w%0d] longest control run while data waited: %0d (limit %0d)", DATA_W, max_ctrl_run,
             CTRL_RUN);
    if (max_ctrl_run > CTRL_RUN) fail("data starved by control packets");
    if (max_ctrl_run == 0) fail("control flood never preempted data");
  endtask

  // Reset while a packet is on the stream, then traffic again
  task automatic phase_reset();
    set_knobs(1'b1);
    p_tready = 60;
    for (int unsigned i = 0; i < 12; i++) begin
      gen_data(PKT_PUSH_DATA, rand_base() + 64'($urandom_range(0, 200)), $urandom_range(
               2000, MAX_PAY), 0, 8'h00, 1'b0);
      gen_ctrl_any(0);
    end
    do @(posedge clk); while (!(in_pkt && tvalid && (exp_data.size() > 2)));
    repeat ($urandom_range(0, 5)) @(posedge clk);
    apply_reset(3);
    set_knobs(1'b1);
    for (int unsigned i = 0; i < 30; i++) begin
      gen_data(PKT_PUSH_DATA, rand_base() + 64'($urandom_range(0, 200)), $urandom_range(0, 3000), 0,
               8'h00, 1'b0);
      if (chance(50)) gen_ctrl_any(1);
    end
    wait_idle("reset in a packet");
  endtask

  // One control packet at a time on an idle port: cycles from its valid to
  // the first beat presented, the formatter's share of the ACK bound
  task automatic phase_ctrl_latency();
    set_knobs(1'b0);
    for (int unsigned i = 0; i < 24; i++) begin
      gen_ctrl_any(i % 2);
      wait_idle("control latency");
      if (last_ctrl_lat != longint'(CTRL_LAT)) begin
        fail($sformatf("control packet first beat %0d cycles after its valid, expected %0d",
                       last_ctrl_lat, CTRL_LAT));
      end
    end
    $display("[w%0d] control packet valid to first beat on an idle port: %0d cycles", DATA_W,
             last_ctrl_lat);
  endtask

  // TX stalled behind 4 KB packets: descriptor reads stop once
  // READ_CREDIT_B bytes are committed, and not before
  task automatic phase_commit();
    int unsigned pkts;
    set_knobs(1'b0);
    p_tready = 0;
    pkts = (READ_CREDIT_B + HDR_DATA_B + 4095) / (HDR_DATA_B + 4096) + 8;
    for (int unsigned i = 0; i < pkts; i++) begin
      gen_data(PKT_PUSH_DATA, rand_base() & ~64'hFFF, 4096, 0, 8'h00, 1'b0);
    end
    repeat (3000) @(posedge clk);
    $display("[w%0d] TX stalled: %0d bytes in %0d packets committed, limit %0d", DATA_W,
             commit_sum, commit_bytes.size(), READ_CREDIT_B);
    if (commit_sum < longint'(READ_CREDIT_B)) fail("descriptor reads stopped below the limit");
    if (commit_sum >= longint'(READ_CREDIT_B + MTU)) fail("commitment past the limit");
    p_tready = 100;
    wait_idle("commitment");
  endtask

  // Back-to-back 4 KB packets against a 1,000-cycle read latency
  task automatic phase_throughput(bit aligned);
    real         util;
    longint      cycles;
    longint      beats;
    int unsigned lo;
    int unsigned hi;
    set_knobs(1'b0);
    lat_min = 1000;
    lat_max = 1000;
    meas_on = 1'b1;
    meas_n  = 0;
    for (int unsigned i = 0; i < TPUT_PKTS; i++) begin
      gen_data(PKT_PUSH_DATA, (rand_base() & ~64'hFFF) + (aligned ? 64'h0 : 64'($urandom_range(
               1, 4095))), 4096, 0, 8'h00, 1'b0);
    end
    wait_idle(aligned ? "throughput aligned" : "throughput unaligned");
    meas_on = 1'b0;
    lo      = 8;
    hi      = TPUT_PKTS - 8;
    cycles  = meas_last[hi] - meas_first[lo] + 1;
    beats   = meas_beats_last[hi] - meas_beats_first[lo] + 1;
    util    = real'(beats) / real'(cycles);
    $display(
        "[w%0d] TX utilization, 4 KB packets, %s, read latency 1000: %0.2f%% (%0d beats in %0d cycles)",
        DATA_W, aligned ? string'("page aligned") : "random offsets", util * 100.0, beats, cycles);
    if (aligned && (util < UTIL_MIN)) begin
      fail($sformatf("TX utilization below %0.1f%%", UTIL_MIN * 100.0));
    end
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    finished  = 1'b0;
    errors    = 0;
    rst_n     = 1'b0;
    in_reset  = 1'b1;
    next_desc = 0;
    merge_next = 1'b0;
    same_conn = 1'b0;
    init_labels();
    apply_reset(4);

    phase_types();
    phase_ctrl_latency();
    phase_offsets();
    phase_lengths();
    phase_errors();
    phase_merge();
    phase_conversions();
    phase_random(400);
    phase_flood();
    phase_reset();
    phase_commit();
    phase_throughput(1'b1);
    phase_throughput(1'b0);

    if ((s_pkts != n_pkts) || (s_retx != n_retx) || (s_ack != n_ack) || (s_nack != n_nack)) begin
      fail($sformatf(
           "statistics %0d/%0d/%0d/%0d, packets %0d/%0d/%0d/%0d",
           s_pkts,
           s_retx,
           s_ack,
           s_nack,
           n_pkts,
           n_retx,
           n_ack,
           n_nack
           ));
    end
    if (n_4k_split == 0) fail("no burst was split at 4 KB");
    if (n_abort == 0) fail("no packet was aborted");
    if (n_label_steps == 0) fail("no label changed between a handshake and its packet");
    $display("[w%0d] %0d packets took a label written after their handshake", DATA_W,
             n_label_steps);
    $display(
        "[w%0d] %0d packets (%0d data, %0d aborted), %0d 4 KB splits, %0d bursts and %0d beats outstanding at most",
        DATA_W, n_pkts, n_data, n_abort, n_4k_split, max_bursts_out, max_beats_out);
    $display("[w%0d] %0d bytes committed at most, limit %0d", DATA_W, max_commit, READ_CREDIT_B);
    finished = 1'b1;
  end

endmodule
