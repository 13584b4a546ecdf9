// =============================================================================
// hrm_init_tl_pdata.sv : pull data matching and delivery to the ULP
// =============================================================================

`include "hrm_assert.svh"

module hrm_init_tl_pdata
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned POOL     = 1024,
    parameter  int unsigned DATA_W   = 256,
    localparam int unsigned CIW      = $clog2(NUM_CONN),
    localparam int unsigned DIW      = $clog2(POOL)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_ok_i,

    // Pull data class
    input  logic                        rx_valid_i,
    output logic                        rx_ready_o,
    input  logic         [  DATA_W-1:0] rx_data_i,
    input  logic         [DATA_W/8-1:0] rx_keep_i,
    input  logic                        rx_last_i,
    input  rx_pkt_meta_t                rx_meta_i,
    input  logic                        rx_ack_req_i,

    // ULP payload
    output logic                           pdata_valid_o,
    input  logic                           pdata_ready_i,
    output logic            [  DATA_W-1:0] pdata_data_o,
    output logic            [DATA_W/8-1:0] pdata_keep_o,
    output logic                           pdata_last_o,
    output ini_pdata_meta_t                pdata_meta_o,

    // Static read of the echoed handle
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,

    // Claim and finish in the completion records
    output logic                  pd_valid_o,
    input  logic                  pd_ready_i,
    output logic                  pd_finish_o,
    output logic        [DIW-1:0] pd_desc_o,
    output logic        [CIW-1:0] pd_conn_o,
    output cpl_status_e           pd_status_o,
    output logic        [    7:0] pd_code_o,
    output len_t                  pd_len_o,
    input  logic                  claim_done_i,
    input  logic                  claim_won_i,

    // Every packet, stale or not, is acknowledged
    output logic    acc_valid_o,
    input  logic    acc_ready_i,
    output accept_t acc_o,
    output logic    acc_ack_req_o,

    output logic stale_o
);

  typedef enum logic [2:0] {
    D_IDLE,
    D_READ,
    D_CHECK,
    D_CLAIM,
    D_WAIT,
    D_STREAM,
    D_END
  } pd_state_e;

  pd_state_e    state_q;
  rx_pkt_meta_t meta_q;
  logic         ack_req_q;
  tag_t         tag_q;
  logic deliver_q, won_q;
  logic acc_done_q, fin_done_q;
  logic [CIW-1:0] conn;
  logic           handle_ok;

  assign conn = meta_q.conn[CIW-1:0];
  assign handle_ok = (int'(rx_meta_i.handle) < int'(POOL)) && (int'(rx_meta_i.conn) < int'(NUM_CONN));

  // ===========================================================================
  // Ports
  // ===========================================================================

  assign st_rd_valid_o = (state_q == D_READ);
  assign st_rd_desc_o = desc_t'(meta_q.handle[DIW-1:0]);

  assign pd_valid_o = ((state_q == D_CLAIM) || ((state_q == D_END) && won_q && !fin_done_q));
  assign pd_finish_o = (state_q == D_END);
  assign pd_desc_o = meta_q.handle[DIW-1:0];
  assign pd_conn_o = conn;
  assign pd_status_o = !meta_q.error ? CPL_OK :
                       (meta_q.kind == PD_KIND_CIE) ? CPL_CIE : CPL_REMOTE_ERR;
  assign pd_code_o = meta_q.error ? meta_q.code : '0;
  assign pd_len_o = meta_q.error ? '0 : meta_q.len;

  // Beats pass as they come; a ULP holding ready low backs up the class
  logic streaming;

  assign streaming     = (state_q == D_STREAM);
  assign pdata_valid_o = streaming && deliver_q && rx_valid_i;
  assign pdata_data_o  = rx_data_i;
  assign pdata_keep_o  = rx_keep_i;
  assign pdata_last_o  = rx_last_i;
  assign pdata_meta_o  = '{conn: meta_q.conn, tag: tag_q};
  assign rx_ready_o    = streaming && (deliver_q ? pdata_ready_i : 1'b1);

  assign acc_valid_o   = (state_q == D_END) && !acc_done_q;
  assign acc_o         = '{conn: meta_q.conn, window: WIN_DATA, psn: meta_q.psn};
  assign acc_ack_req_o = ack_req_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic match, beat_last, end_ok;

  assign match = (st_rsp_data_i.kind == DK_PULL_REQ) && (st_rsp_data_i.conn == meta_q.conn) &&
                 (st_rsp_data_i.gen == meta_q.gen) && (st_rsp_data_i.rsn == meta_q.rsn);
  assign beat_last = streaming && rx_valid_i && rx_ready_o && rx_last_i;
  assign end_ok    = (acc_done_q || acc_ready_i) &&
                     (!won_q || fin_done_q || (pd_valid_o && pd_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= D_IDLE;
      deliver_q  <= 1'b0;
      won_q      <= 1'b0;
      acc_done_q <= 1'b0;
      fin_done_q <= 1'b0;
      stale_o    <= 1'b0;
    end else begin
      stale_o <= 1'b0;
      case (state_q)
        D_IDLE: begin
          if (rx_valid_i && init_ok_i) begin
            won_q     <= 1'b0;
            deliver_q <= 1'b0;
            state_q   <= handle_ok ? D_READ : D_STREAM;
            stale_o   <= !handle_ok;
          end
        end
        D_READ:   if (st_rd_ready_i) state_q <= D_CHECK;
        D_CHECK: begin
          if (st_rsp_valid_i) begin
            state_q <= match ? D_CLAIM : D_STREAM;
            stale_o <= !match;
          end
        end
        D_CLAIM:  if (pd_ready_i) state_q <= D_WAIT;
        D_WAIT: begin
          if (claim_done_i) begin
            won_q     <= claim_won_i;
            // An empty or error response passes no beat to the ULP
            deliver_q <= claim_won_i && !meta_q.error && (meta_q.len != '0);
            stale_o   <= !claim_won_i;
            state_q   <= D_STREAM;
          end
        end
        D_STREAM: if (beat_last) state_q <= D_END;
        default: begin
          if (acc_valid_o && acc_ready_i) acc_done_q <= 1'b1;
          if ((state_q == D_END) && won_q && pd_valid_o && pd_ready_i) fin_done_q <= 1'b1;
          if (end_ok) begin
            acc_done_q <= 1'b0;
            fin_done_q <= 1'b0;
            state_q    <= D_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == D_IDLE) && rx_valid_i) begin
      meta_q    <= rx_meta_i;
      ack_req_q <= rx_ack_req_i;
    end
    if ((state_q == D_CHECK) && st_rsp_valid_i) begin
      tag_q <= st_rsp_data_i.tag;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_pdata, pdata_valid_o, pdata_ready_i, {
                        pdata_data_o, pdata_keep_o, pdata_last_o, pdata_meta_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_acc, acc_valid_o, acc_ready_i, {acc_o, acc_ack_req_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_pd, pd_valid_o, pd_ready_i, {pd_finish_o, pd_desc_o, pd_status_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_st_rd, st_rd_valid_o, st_rd_ready_i, st_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, st_rsp_valid_i |-> (state_q == D_CHECK), clk_i, rst_ni)
  `HRM_ASSERT(a_claim_expected, claim_done_i |-> (state_q == D_WAIT), clk_i, rst_ni)
  // The packet's sideband holds still across its beats
  `HRM_ASSERT(
      a_meta_steady,
      (streaming && rx_valid_i) |-> (rx_meta_i.handle == meta_q.handle) && (rx_meta_i.psn == meta_q.psn),
      clk_i, rst_ni)

endmodule
