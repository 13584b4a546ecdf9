// =============================================================================
// hrm_rx_parse_commit.sv : admission base advance and write-back
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_parse_commit
  import hrm_pkg::*;
  import hrm_rx_parse_pkg::*;
#(
    parameter  int unsigned DATA_WIN = 128,
    parameter  int unsigned REQ_WIN  = 32,
    localparam int unsigned RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN),
    localparam int unsigned DIDX_W   = $clog2(DATA_WIN),
    localparam int unsigned RIDX_W   = $clog2(REQ_WIN)
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 0 decision
    input logic                     s0_valid_i,
    input logic                     s0_ctx_i,
    input conn_t                    s0_conn_i,
    input logic                     gap1_i,
    input logic                     wr_i,
    input logic                     adv_r_i,
    input logic                     adv_d_i,
    input logic                     adv_p_i,
    input logic                     adopt_i,
    input logic                     preq_hold_i,
    input logic      [RX_CTX_W-1:0] word_i,
    input rx_disp_t                 disp_i,
    input logic                     ack_valid_i,
    input ack_req_t                 ack_i,
    input logic                     err_valid_i,
    input err_evt_t                 err_i,
    input logic      [  ST_NUM-1:0] stat_i,

    // Bitmaps with the packet's bit assumed set, and their bases
    input logic [ REQ_WIN-1:0] hyp_req_i,
    input logic [DATA_WIN-1:0] hyp_ack_i,
    input logic [DATA_WIN-1:0] hyp_pdata_i,
    input logic [  RIDX_W-1:0] req_start_i,
    input logic [  DIDX_W-1:0] data_start_i,
    input logic [  DIDX_W-1:0] pdata_start_i,

    // Updates still in flight, for forwarding at stage 0
    output logic                s1_valid_o,
    output logic                s1_ctx_o,
    output conn_t               s1_conn_o,
    output logic [RX_CTX_W-1:0] s1_word_o,
    output logic                s2_valid_o,
    output logic                s2_ctx_o,
    output conn_t               s2_conn_o,
    output logic [RX_CTX_W-1:0] s2_word_o,

    output logic                  disp_valid_o,
    output rx_disp_t              disp_o,
    output logic                  ack_valid_o,
    output ack_req_t              ack_o,
    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [ST_NUM-1:0] stat_inc_o,

    output logic                ctx_wr_valid_o,
    output conn_t               ctx_wr_conn_o,
    output logic [RX_CTX_W-1:0] ctx_wr_data_o
);

  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  // ===========================================================================
  // Run lengths
  // ===========================================================================

  logic [RIDX_W-1:0] pos_r;
  logic [DIDX_W-1:0] pos_d, pos_p;
  logic carry_r, carry_d, carry_p;
  logic unused_adv_r, unused_adv_d, unused_adv_p;
  logic [REQ_WIN-1:0] clr_r;
  logic [DATA_WIN-1:0] clr_d, clr_p;

  hrm_win_advance #(
      .WIN(REQ_WIN)
  ) u_adv_req (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (hyp_req_i),
      .start_i(req_start_i),
      .pos_o  (pos_r),
      .carry_o(carry_r),
      .adv_o  (unused_adv_r),
      .clear_o(clr_r)
  );

  hrm_win_advance #(
      .WIN(DATA_WIN)
  ) u_adv_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (hyp_ack_i),
      .start_i(data_start_i),
      .pos_o  (pos_d),
      .carry_o(carry_d),
      .adv_o  (unused_adv_d),
      .clear_o(clr_d)
  );

  hrm_win_advance #(
      .WIN(DATA_WIN)
  ) u_adv_pdata (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (hyp_pdata_i),
      .start_i(pdata_start_i),
      .pos_o  (pos_p),
      .carry_o(carry_p),
      .adv_o  (unused_adv_p),
      .clear_o(clr_p)
  );

  // ===========================================================================
  // Stage 1: finish the base advance, hand on results
  // ===========================================================================

  logic s1_valid_q, s1_ctx_q, s1_wr_q, s1_gap1_q;
  logic s1_adv_r_q, s1_adv_d_q, s1_adv_p_q, s1_adopt_q, s1_hold_q;
  logic s1_ack_v_q, s1_err_q;
  conn_t                 s1_conn_q;
  word_t                 s1_word_q;
  rx_disp_t              s1_disp_q;
  ack_req_t              s1_ack_q;
  err_evt_t              s1_err_evt_q;
  logic     [ST_NUM-1:0] s1_st_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_ctx_q   <= 1'b0;
      s1_wr_q    <= 1'b0;
      s1_gap1_q  <= 1'b0;
      s1_adv_r_q <= 1'b0;
      s1_adv_d_q <= 1'b0;
      s1_adv_p_q <= 1'b0;
      s1_adopt_q <= 1'b0;
      s1_hold_q  <= 1'b0;
      s1_ack_v_q <= 1'b0;
      s1_err_q   <= 1'b0;
      s1_st_q    <= '0;
      s1_conn_q  <= '0;
    end else begin
      s1_valid_q <= s0_valid_i;
      s1_ctx_q   <= s0_valid_i && s0_ctx_i;
      s1_wr_q    <= s0_valid_i && s0_ctx_i && wr_i;
      s1_gap1_q  <= s0_valid_i && s0_ctx_i && gap1_i;
      s1_adv_r_q <= s0_valid_i && adv_r_i;
      s1_adv_d_q <= s0_valid_i && adv_d_i;
      s1_adv_p_q <= s0_valid_i && adv_p_i;
      s1_adopt_q <= s0_valid_i && adopt_i;
      s1_hold_q  <= s0_valid_i && preq_hold_i;
      s1_ack_v_q <= s0_valid_i && ack_valid_i;
      s1_err_q   <= s0_valid_i && err_valid_i;
      s1_st_q    <= s0_valid_i ? stat_i : '0;
      s1_conn_q  <= s0_conn_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_word_q    <= word_t'(word_i);
    s1_disp_q    <= disp_i;
    s1_ack_q     <= ack_i;
    s1_err_evt_q <= err_i;
  end

  word_t fin;
  word_t s2_word_q;
  logic [REQ_WIN-1:0] eff_clr_r, s2_clr_r_q;
  logic [DATA_WIN-1:0] eff_clr_d, eff_clr_p, s2_clr_d_q, s2_clr_p_q;
  logic carry_en, release_wait, release_ack;

  assign carry_en = s1_gap1_q && !s1_adopt_q;

  always_comb begin
    fin       = s1_word_q;
    eff_clr_r = '0;
    eff_clr_d = '0;
    eff_clr_p = '0;
    if (s1_adv_r_q) begin
      fin.c.req_base = {s1_word_q.c.req_base[SEQ_W-1:RIDX_W] + (SEQ_W - RIDX_W)'(carry_r), pos_r};
      eff_clr_r      = clr_r;
    end else if (carry_en) begin
      fin.c.req_base = s2_word_q.c.req_base;
      eff_clr_r      = s2_clr_r_q;
    end
    if (s1_adv_d_q) begin
      fin.c.data_base = {s1_word_q.c.data_base[SEQ_W-1:DIDX_W] + (SEQ_W - DIDX_W)'(carry_d), pos_d};
      eff_clr_d = clr_d;
    end else if (carry_en) begin
      fin.c.data_base = s2_word_q.c.data_base;
      eff_clr_d       = s2_clr_d_q;
    end
    if (s1_adv_p_q) begin
      fin.c.pdata_base = {
        s1_word_q.c.pdata_base[SEQ_W-1:DIDX_W] + (SEQ_W - DIDX_W)'(carry_p), pos_p
      };
      eff_clr_p = clr_p;
    end else if (carry_en) begin
      fin.c.pdata_base = s2_word_q.c.pdata_base;
      eff_clr_p        = s2_clr_p_q;
    end
    fin.req   = s1_word_q.req & ~eff_clr_r;
    fin.ack   = s1_word_q.ack & ~eff_clr_d;
    fin.rx    = s1_word_q.rx & ~eff_clr_d;
    fin.pdata = s1_word_q.pdata & ~eff_clr_p;
  end

  // Wait of ordered pull requests. An update forwarded from stage 1 still
  // holds a wait that the update ahead of it ended and acknowledged. A pull
  // request that finds its wait already over is acknowledged here.
  seq_t base_before;

  assign base_before  = s1_gap1_q ? s2_word_q.c.data_base : s1_word_q.c.data_base;
  assign release_wait = fin.c.preq_wait && !seq_lt(fin.c.data_base, fin.c.preq_data);
  assign release_ack  = release_wait && s1_wr_q && fin.c.preq_ack &&
                        (s1_hold_q || seq_lt(base_before, fin.c.preq_data));

  always_comb begin
    ack_o = s1_ack_q;
    if (release_ack) ack_o.reason = AR_IMMEDIATE;
  end

  assign disp_valid_o = s1_valid_q && (s1_disp_q.dest != DEST_NONE || s1_disp_q.hold);
  assign disp_o       = s1_disp_q;
  assign ack_valid_o  = s1_ack_v_q || release_ack;
  assign stat_inc_o   = s1_st_q;
  assign err_valid_o  = s1_err_q;
  assign err_o        = s1_err_evt_q;

  assign s1_valid_o   = s1_valid_q;
  assign s1_ctx_o     = s1_ctx_q;
  assign s1_conn_o    = s1_conn_q;
  assign s1_word_o    = s1_word_q;

  // ===========================================================================
  // Stage 2: write-back, two cycles after the response
  // ===========================================================================

  logic s2_valid_q, s2_ctx_q, s2_wr_q;
  conn_t s2_conn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_ctx_q   <= 1'b0;
      s2_wr_q    <= 1'b0;
      s2_conn_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_ctx_q   <= s1_ctx_q;
      s2_wr_q    <= s1_wr_q;
      s2_conn_q  <= s1_conn_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_word_q             <= fin;
    s2_word_q.c.preq_wait <= fin.c.preq_wait && !release_wait;
    s2_clr_r_q            <= eff_clr_r;
    s2_clr_d_q            <= eff_clr_d;
    s2_clr_p_q            <= eff_clr_p;
  end

  assign s2_valid_o     = s2_valid_q;
  assign s2_ctx_o       = s2_ctx_q;
  assign s2_conn_o      = s2_conn_q;
  assign s2_word_o      = s2_word_q;

  assign ctx_wr_valid_o = s2_valid_q && s2_wr_q;
  assign ctx_wr_conn_o  = s2_conn_q;
  assign ctx_wr_data_o  = s2_word_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_carry_source, s1_gap1_q |-> (s2_valid_q && (s2_conn_q == s1_conn_q)), clk_i, rst_ni)
  `HRM_ASSERT(a_release_is_ack, release_ack |-> (!s1_ack_v_q || (s1_ack_q.reason != AR_NACK)),
              clk_i, rst_ni)

endmodule
