// =============================================================================
// hrm_tx_fmt_hdr.sv : packet header and payload geometry build
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_fmt_hdr
  import hrm_pkg::*;
#(
    parameter  int unsigned POOL      = 1024,
    parameter  int unsigned DATA_W    = 256,
    parameter  int unsigned MTU       = 9216,
    localparam int unsigned BYTES     = DATA_W / 8,
    localparam int unsigned LB        = $clog2(BYTES),
    localparam int unsigned BEAT_W    = $clog2(((MTU > 4096) ? MTU : 4096) / BYTES + 3),
    localparam int unsigned JOB_HDR_W = 416
) (
    input logic clk_i,
    input logic rst_ni,

    // Command joined with its static descriptor
    input logic         in_valid_i,
    input tx_cmd_t      cmd_i,
    input desc_static_t st_i,
    input desc_conv_t   conv_i,

    // Packet job, two cycles later
    output logic                        job_valid_o,
    output logic        [   ADDR_W-1:0] job_addr_o,
    output logic                        job_pay_o,
    output logic        [   BEAT_W-1:0] job_rbeats_o,
    output logic        [       LB-1:0] job_rot_o,
    output logic        [       LB-1:0] job_thr_o,
    output logic                        job_skip_o,
    output logic                        job_flush_o,
    output logic        [JOB_HDR_W-1:0] job_hdr_o,
    output logic        [   BEAT_W-1:0] job_lastk_o,
    output logic        [         LB:0] job_last_bytes_o,
    output desc_t                       job_desc_o,
    output conn_t                       job_conn_o,
    output logic                        job_retx_o,
    output desc_kind_e                  job_kind_o
);

  // Header bytes that share the first payload beat, and beats of header alone
  localparam int unsigned TAIL = HDR_DATA_B % BYTES;
  localparam int unsigned HBEATS = HDR_DATA_B / BYTES;
  localparam int unsigned SUM_W = LEN_W + 1;
  localparam int unsigned HDR_W = HDR_EACK_B * 8;

  // ===========================================================================
  // Stage 1: command and descriptor
  // ===========================================================================

  logic         s1_valid_q;
  tx_cmd_t      s1_cmd_q;
  desc_static_t s1_st_q;
  desc_conv_t   s1_conv_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_cmd_q <= cmd_i;
      s1_st_q  <= st_i;
      s1_conv_q <= conv_i;
    end
  end

  // ===========================================================================
  // Stage 2: header image and sizes
  // ===========================================================================

  pkt_type_e               pkt_type;
  logic                    is_resync;
  logic                    is_pull_req;
  logic                    is_pull_data;
  logic                    rd_err_resp;
  logic                    pay_error;
  logic                    retx_flag;
  logic                    pay;
  len_t                    pay_len;
  logic        [   LB-1:0] offset;
  logic        [SUM_W-1:0] read_sum;
  logic        [SUM_W-1:0] wire_sum;
  hdr_data_t               hdr_data;
  hdr_resync_t             hdr_resync;
  logic        [HDR_W-1:0] image_data;
  logic        [HDR_W-1:0] image_resync;
  win_e                    window;

  // A converted descriptor goes as its fill or error response whatever
  // sent it, so no send after the conversion reads host memory
  assign is_resync = s1_conv_q.fill || (s1_cmd_q.pkt_type == PKT_RESYNC);
  assign pkt_type = is_resync ? PKT_RESYNC : s1_cmd_q.pkt_type;
  assign is_pull_req = (pkt_type == PKT_PULL_REQ);
  assign is_pull_data = (pkt_type == PKT_PULL_DATA);
  assign rd_err_resp = is_pull_data && (s1_cmd_q.host_err || s1_conv_q.host_err);
  assign pay_error = is_pull_data && (s1_st_q.error || rd_err_resp);
  assign retx_flag = is_resync || s1_cmd_q.retx || rd_err_resp;
  assign pay = ((pkt_type == PKT_PUSH_DATA) || is_pull_data) && !pay_error &&
               (s1_st_q.len != '0);
  assign pay_len = pay ? s1_st_q.len : '0;
  assign offset = s1_st_q.addr[LB-1:0];

  // The window follows the descriptor, so a fill or a packet sent again
  // names the window of the packet it stands for
  always_comb begin
    case (s1_st_q.kind)
      DK_PUSH:      window = WIN_DATA;
      DK_PULL_REQ:  window = WIN_REQ;
      DK_PULL_DATA: window = WIN_PDATA;
      default:      window = s1_cmd_q.window;
    endcase
  end

  // Host beats touched, and wire bytes minus one
  assign read_sum = SUM_W'(offset) + SUM_W'(pay_len) + SUM_W'(BYTES - 1);
  assign wire_sum     = SUM_W'(pay_len) + (is_resync ? SUM_W'(HDR_SHORT_B - 1)
                                                      : SUM_W'(HDR_DATA_B - 1));

  always_comb begin
    hdr_data = '0;
    hdr_data.base.dst_cid = s1_cmd_q.remote_cid;
    hdr_data.base.pkt_type = pkt_type;
    hdr_data.base.flags.ordered = s1_cmd_q.ordered;
    hdr_data.base.flags.ack_req = s1_cmd_q.ack_req;
    hdr_data.base.flags.retx = retx_flag;
    hdr_data.base.flags.window = window;
    hdr_data.base.flags.error = pay_error;
    hdr_data.base.kind = (pay_error && !rd_err_resp && s1_st_q.cie) ? PD_KIND_CIE : PD_KIND_REMOTE;
    hdr_data.base.code = !pay_error ? '0 : (rd_err_resp ? PD_CODE_HOST_RD : s1_st_q.code);
    hdr_data.base.psn = s1_cmd_q.psn;
    hdr_data.base.rsn = s1_st_q.rsn;
    hdr_data.base.handle = is_pull_data ? s1_st_q.peer_handle : 32'(s1_cmd_q.desc);
    hdr_data.base.length = is_pull_req ? 16'(s1_st_q.pull_len) : 16'(pay_len);
    hdr_data.ulp_hdr = s1_st_q.ulp_hdr;
    hdr_data.src_handle = 32'(s1_cmd_q.desc);

    hdr_resync = '0;
    hdr_resync.dst_cid = s1_cmd_q.remote_cid;
    hdr_resync.pkt_type = PKT_RESYNC;
    // Only the fill of a request carries an RSN that counts
    hdr_resync.flags.ordered = s1_cmd_q.ordered && (s1_st_q.kind != DK_PULL_DATA);
    hdr_resync.flags.ack_req = s1_cmd_q.ack_req;
    hdr_resync.flags.retx = 1'b1;
    hdr_resync.flags.window = window;
    hdr_resync.psn = s1_cmd_q.psn;
    hdr_resync.rsn = s1_st_q.rsn;
  end

  assign image_data   = hdr_to_wire(HDR_W'(hdr_data), HDR_DATA_B);
  assign image_resync = hdr_to_wire(HDR_W'(hdr_resync), HDR_SHORT_B);

  logic                        s2_valid_q;
  logic        [   ADDR_W-1:0] s2_addr_q;
  logic                        s2_pay_q;
  logic        [       LB-1:0] s2_offset_q;
  logic        [   BEAT_W-1:0] s2_rbeats_q;
  logic        [   BEAT_W-1:0] s2_lastk_q;
  logic        [         LB:0] s2_last_bytes_q;
  logic        [JOB_HDR_W-1:0] s2_hdr_q;
  desc_t                       s2_desc_q;
  conn_t                       s2_conn_q;
  logic                        s2_retx_q;
  desc_kind_e                  s2_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_addr_q       <= s1_st_q.addr;
      s2_pay_q        <= pay;
      s2_offset_q     <= offset;
      s2_rbeats_q     <= BEAT_W'(read_sum >> LB);
      s2_lastk_q      <= BEAT_W'(wire_sum >> LB);
      s2_last_bytes_q <= (LB + 1)'(wire_sum[LB-1:0]) + 1'b1;
      s2_hdr_q        <= is_resync ? image_resync[JOB_HDR_W-1:0] : image_data[JOB_HDR_W-1:0];
      s2_desc_q       <= s1_cmd_q.desc;
      s2_conn_q       <= s1_cmd_q.conn;
      s2_retx_q       <= retx_flag;
      s2_kind_q       <= s1_st_q.kind;
    end
  end

  // ===========================================================================
  // Stage 3: realignment terms
  // ===========================================================================

  // The payload of wire beat m (counted from the first beat that holds
  // payload) comes from host beats m and m+1 when the host offset is past
  // the header tail (skip), else from host beats m-1 and m. One more output
  // follows the last host beat when the packet needs it (flush).
  logic [BEAT_W-1:0] out_beats;
  logic [  BEAT_W:0] need;

  assign out_beats        = s2_lastk_q + 1'b1 - BEAT_W'(HBEATS);
  assign job_skip_o       = s2_offset_q > LB'(TAIL);
  assign job_rot_o        = s2_offset_q - LB'(TAIL);
  assign job_thr_o        = LB'(TAIL) - s2_offset_q;
  assign need             = (BEAT_W + 1)'(out_beats) + (BEAT_W + 1)'(job_skip_o);
  assign job_flush_o      = need > (BEAT_W + 1)'(s2_rbeats_q);

  assign job_valid_o      = s2_valid_q;
  assign job_addr_o       = s2_addr_q;
  assign job_pay_o        = s2_pay_q;
  assign job_rbeats_o     = s2_rbeats_q;
  assign job_hdr_o        = s2_hdr_q;
  assign job_lastk_o      = s2_lastk_q;
  assign job_last_bytes_o = s2_last_bytes_q;
  assign job_desc_o       = s2_desc_q;
  assign job_conn_o       = s2_conn_q;
  assign job_retx_o       = s2_retx_q;
  assign job_kind_o       = s2_kind_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_desc_range, in_valid_i |-> (32'(cmd_i.desc) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(
      a_pkt_type,
      in_valid_i |-> (cmd_i.pkt_type inside {PKT_PUSH_DATA, PKT_PULL_REQ, PKT_PULL_DATA, PKT_RESYNC}),
      clk_i, rst_ni)
  `HRM_ASSERT(a_len_mtu, s1_valid_q && pay |-> (32'(pay_len) <= MTU - HDR_DATA_B), clk_i, rst_ni)
  `HRM_ASSERT(
      a_geometry,
      s2_valid_q && s2_pay_q |-> (need == (BEAT_W + 1)'(s2_rbeats_q)) || (need == (BEAT_W + 1)'(s2_rbeats_q) + 1'b1),
      clk_i, rst_ni)

endmodule
