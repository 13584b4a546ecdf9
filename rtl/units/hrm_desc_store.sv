// =============================================================================
// hrm_desc_store.sv : packet descriptor RAMs and list links
// =============================================================================

`include "hrm_assert.svh"

module hrm_desc_store
  import hrm_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Fields fixed at allocation: writers 0 init_tl, 1 tgt_tl
    input  logic         [1:0] st_wr_valid_i,
    output logic         [1:0] st_wr_ready_o,
    input  desc_t        [1:0] st_wr_desc_i,
    input  desc_static_t [1:0] st_wr_data_i,

    // Readers 0 tx_fmt, 1 init_tl, 2 tgt_tl, 3 ack_proc
    input  logic         [3:0] st_rd_valid_i,
    output logic         [3:0] st_rd_ready_o,
    input  desc_t        [3:0] st_rd_desc_i,
    output logic         [3:0] st_rsp_valid_o,
    output desc_static_t [3:0] st_rsp_data_o,
    output desc_conv_t         st_rsp_conv_o,
    output logic    [POOL-1:0] filled_o,

    // Conversions: setters 0 ack_proc, 1 tx_sched
    input logic       [1:0] cv_set_valid_i,
    input desc_t      [1:0] cv_set_desc_i,
    input desc_conv_t [1:0] cv_set_data_i,

    // Per-send fields: PSN from the scheduler
    input  logic            psn_wr_valid_i,
    input  desc_t           psn_wr_desc_i,
    input  desc_psn_t       psn_wr_data_i,
    // readers 0 ack_proc, 1 init_tl
    input  logic      [1:0] psn_rd_valid_i,
    output logic      [1:0] psn_rd_ready_o,
    input  desc_t     [1:0] psn_rd_desc_i,
    output logic      [1:0] psn_rsp_valid_o,
    output desc_psn_t [1:0] psn_rsp_data_o,

    // Per-send fields: send time from the formatter
    input  logic       time_wr_valid_i,
    input  desc_t      time_wr_desc_i,
    input  desc_time_t time_wr_data_i,
    input  logic       time_rd_valid_i,
    output logic       time_rd_ready_o,
    input  desc_t      time_rd_desc_i,
    output logic       time_rsp_valid_o,
    output desc_time_t time_rsp_data_o,

    // List links: writers 0 init_tl, 1 tgt_tl, 2 tx_sched
    input  logic       [2:0] lk_wr_valid_i,
    output logic       [2:0] lk_wr_ready_o,
    input  desc_t      [2:0] lk_wr_desc_i,
    input  desc_t      [2:0] lk_wr_next_i,
    // readers 0 tx_sched, 1 ack_proc
    input  logic       [1:0] lk_rd_valid_i,
    output logic       [1:0] lk_rd_ready_o,
    input  desc_t      [1:0] lk_rd_desc_i,
    output logic       [1:0] lk_rsp_valid_o,
    output desc_t      [1:0] lk_rsp_next_o,
    output desc_kind_e [1:0] lk_rsp_kind_o,   // kind of the next descriptor
    // With self set, the scheduler's answer carries the kind and RSN of the
    // descriptor read rather than of the next one
    input  logic             lk_rd_self_i,
    output seq_t             lk_rsp_rsn_o,

    // Release walk of ack_proc: a private copy of the links, always ready.
    // With self set the answer is the kind of the descriptor read.
    input  logic       rl_rd_valid_i,
    input  desc_t      rl_rd_desc_i,
    input  logic       rl_rd_self_i,
    output logic       rl_rsp_valid_o,
    output desc_t      rl_rsp_next_o,
    output desc_kind_e rl_rsp_kind_o
);

  localparam int unsigned AW = $clog2(POOL);
  localparam int unsigned STATIC_W = $bits(desc_static_t);
  localparam int unsigned PSN_W = $bits(desc_psn_t);
  localparam int unsigned SENT_W = $bits(desc_time_t);
  localparam int unsigned KIND_W = $bits(desc_kind_e);

  // Requests are taken from the first cycle after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Fields fixed at allocation
  // ===========================================================================

  logic         [         1:0] st_wr_grant;
  logic                        st_we;
  logic         [      AW-1:0] st_waddr;
  desc_static_t                st_wdata;
  logic         [STATIC_W-1:0] st_rdata;

  hrm_rr_arb #(
      .N(2)
  ) u_st_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (st_wr_valid_i),
      .advance_i(active_q),
      .grant_o  (st_wr_grant)
  );

  assign st_wr_ready_o = active_q ? st_wr_grant : '0;

  always_comb begin
    st_we    = 1'b0;
    st_waddr = '0;
    st_wdata = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (st_wr_valid_i[i] && st_wr_ready_o[i]) begin
        st_we    = 1'b1;
        st_waddr = st_wr_desc_i[i][AW-1:0];
        st_wdata = st_wr_data_i[i];
      end
    end
  end

  hrm_desc_store_array #(
      .DEPTH (POOL),
      .WIDTH (STATIC_W),
      .NUM_RD(4)
  ) u_static (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .active_i   (active_q),
      .we_i       (st_we),
      .waddr_i    (st_waddr),
      .wdata_i    (st_wdata),
      .rd_valid_i (st_rd_valid_i),
      .rd_ready_o (st_rd_ready_o),
      .rd_desc_i  (st_rd_desc_i),
      .rsp_valid_o(st_rsp_valid_o),
      .rsp_data_o (st_rdata)
  );

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      st_rsp_data_o[i] = desc_static_t'(st_rdata);
    end
  end

  // ===========================================================================
  // Conversions
  // ===========================================================================

  // Flops rather than a RAM, so that both setters and the clear at
  // allocation are taken in the same cycle. The answer joins the static
  // answer of the same read.
  desc_conv_t [POOL-1:0] conv_q;
  logic       [  AW-1:0] conv_raddr_q;
  logic       [  AW-1:0] cv_addr       [2];
  logic                  cv_same;

  assign cv_addr[0] = cv_set_desc_i[0][AW-1:0];
  assign cv_addr[1] = cv_set_desc_i[1][AW-1:0];
  assign cv_same    = (cv_set_valid_i == 2'b11) && (cv_addr[0] == cv_addr[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_q       <= '0;
      conv_raddr_q <= '0;
    end else begin
      if (st_we) conv_q[st_waddr] <= '0;
      if (cv_set_valid_i[0]) begin
        conv_q[cv_addr[0]] <= conv_q[cv_addr[0]] | cv_set_data_i[0] |
                              (cv_same ? cv_set_data_i[1] : '0);
      end
      if (cv_set_valid_i[1]) begin
        conv_q[cv_addr[1]] <= conv_q[cv_addr[1]] | cv_set_data_i[1] |
                              (cv_same ? cv_set_data_i[0] : '0);
      end
      for (int unsigned i = 0; i < 4; i++) begin
        if (st_rd_valid_i[i] && st_rd_ready_o[i]) conv_raddr_q <= st_rd_desc_i[i][AW-1:0];
      end
    end
  end

  assign st_rsp_conv_o = conv_q[conv_raddr_q];

  always_comb begin
    for (int unsigned i = 0; i < POOL; i++) begin
      filled_o[i] = conv_q[i].fill;
    end
  end

  // ===========================================================================
  // Per-send fields
  // ===========================================================================

  // Single writers without ready: every write is taken
  logic [ PSN_W-1:0] psn_rdata;
  logic [SENT_W-1:0] time_rdata;

  hrm_desc_store_array #(
      .DEPTH (POOL),
      .WIDTH (PSN_W),
      .NUM_RD(2)
  ) u_psn (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .active_i   (active_q),
      .we_i       (psn_wr_valid_i),
      .waddr_i    (psn_wr_desc_i[AW-1:0]),
      .wdata_i    (psn_wr_data_i),
      .rd_valid_i (psn_rd_valid_i),
      .rd_ready_o (psn_rd_ready_o),
      .rd_desc_i  (psn_rd_desc_i),
      .rsp_valid_o(psn_rsp_valid_o),
      .rsp_data_o (psn_rdata)
  );

  // The PSN word of a descriptor holds the value of its previous use until
  // the scheduler first writes it, so such a read answers with the unused
  // window code WIN_UNSENT and never matches a window. The mark is taken as
  // the read is accepted, before that cycle's writes, because the RAM may
  // still return the old word for a write in the same cycle.
  logic [POOL-1:0] picked_q;
  logic            psn_picked_q;
  logic [  AW-1:0] psn_raddr;
  logic            psn_rd_take;
  desc_psn_t       psn_word;

  always_comb begin
    psn_raddr   = '0;
    psn_rd_take = 1'b0;
    for (int unsigned i = 0; i < 2; i++) begin
      if (psn_rd_valid_i[i] && psn_rd_ready_o[i]) begin
        psn_raddr   = psn_rd_desc_i[i][AW-1:0];
        psn_rd_take = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q     <= '0;
      psn_picked_q <= 1'b0;
    end else begin
      if (st_we) picked_q[st_waddr] <= 1'b0;
      if (psn_wr_valid_i) picked_q[psn_wr_desc_i[AW-1:0]] <= 1'b1;
      if (psn_rd_take) psn_picked_q <= picked_q[psn_raddr];
    end
  end

  always_comb begin
    psn_word = desc_psn_t'(psn_rdata);
    if (!psn_picked_q) psn_word.window = WIN_UNSENT;
    for (int unsigned i = 0; i < 2; i++) begin
      psn_rsp_data_o[i] = psn_word;
    end
  end

  hrm_desc_store_array #(
      .DEPTH (POOL),
      .WIDTH (SENT_W),
      .NUM_RD(1)
  ) u_time (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .active_i   (active_q),
      .we_i       (time_wr_valid_i),
      .waddr_i    (time_wr_desc_i[AW-1:0]),
      .wdata_i    (time_wr_data_i),
      .rd_valid_i (time_rd_valid_i),
      .rd_ready_o (time_rd_ready_o),
      .rd_desc_i  (time_rd_desc_i),
      .rsp_valid_o(time_rsp_valid_o),
      .rsp_data_o (time_rdata)
  );

  assign time_rsp_data_o = desc_time_t'(time_rdata);

  // ===========================================================================
  // List links
  // ===========================================================================

  // The link RAM keeps only the pool index bits of the next pointer
  logic [   2:0] lk_wr_grant;
  logic          lk_we;
  logic [AW-1:0] lk_waddr;
  logic [AW-1:0] lk_wnext;

  hrm_rr_arb #(
      .N(3)
  ) u_lk_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (lk_wr_valid_i),
      .advance_i(active_q),
      .grant_o  (lk_wr_grant)
  );

  assign lk_wr_ready_o = active_q ? lk_wr_grant : '0;

  always_comb begin
    lk_we    = 1'b0;
    lk_waddr = '0;
    lk_wnext = '0;
    for (int unsigned i = 0; i < 3; i++) begin
      if (lk_wr_valid_i[i] && lk_wr_ready_o[i]) begin
        lk_we    = 1'b1;
        lk_waddr = lk_wr_desc_i[i][AW-1:0];
        lk_wnext = lk_wr_next_i[i][AW-1:0];
      end
    end
  end

  // Each reader has a copy of its own, written with every link write, so the
  // scheduler's pops and resend walks never wait for the acknowledgment
  // processor's walks. A kind RAM addressed by the link read returns the kind
  // of the next descriptor a cycle later.
  logic [1:0][AW-1:0] lk_next;
  logic [1:0][KIND_W-1:0] kind_rdata;
  logic [1:0] lk_next_valid;
  logic [1:0] lk_rsp_valid_q;
  logic [1:0][AW-1:0] lk_next_q;
  seq_t               rsn_rdata;
  logic               lk_self_q;
  logic [AW-1:0]      lk_self_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_self_q <= 1'b0;
    end else begin
      lk_self_q <= lk_rd_valid_i[0] && lk_rd_ready_o[0] && lk_rd_self_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_rd_valid_i[0] && lk_rd_ready_o[0]) begin
      lk_self_desc_q <= lk_rd_desc_i[0][AW-1:0];
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_link
    hrm_desc_store_array #(
        .DEPTH (POOL),
        .WIDTH (AW),
        .NUM_RD(1)
    ) u_link (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .active_i   (active_q),
        .we_i       (lk_we),
        .waddr_i    (lk_waddr),
        .wdata_i    (lk_wnext),
        .rd_valid_i (lk_rd_valid_i[i]),
        .rd_ready_o (lk_rd_ready_o[i]),
        .rd_desc_i  (lk_rd_desc_i[i]),
        .rsp_valid_o(lk_next_valid[i]),
        .rsp_data_o (lk_next[i])
    );

    // The scheduler's copy also returns the RSN, for the merged walks
    if (i == 0) begin : g_rsn
      hrm_ram_1r1w #(
          .DEPTH(POOL),
          .WIDTH(KIND_W + SEQ_W)
      ) u_kind (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (lk_next_valid[i]),
          .raddr_i(lk_self_q ? lk_self_desc_q : lk_next[i]),
          .rdata_o({kind_rdata[i], rsn_rdata}),
          .we_i   (st_we),
          .waddr_i(st_waddr),
          .wdata_i({st_wdata.kind, st_wdata.rsn})
      );
    end else begin : g_kind
      hrm_ram_1r1w #(
          .DEPTH(POOL),
          .WIDTH(KIND_W)
      ) u_kind (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (lk_next_valid[i]),
          .raddr_i(lk_next[i]),
          .rdata_o(kind_rdata[i]),
          .we_i   (st_we),
          .waddr_i(st_waddr),
          .wdata_i(st_wdata.kind)
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lk_rsp_valid_q[i] <= 1'b0;
      end else begin
        lk_rsp_valid_q[i] <= lk_next_valid[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (lk_next_valid[i]) begin
        lk_next_q[i] <= lk_next[i];
      end
    end

    assign lk_rsp_valid_o[i] = lk_rsp_valid_q[i];
    assign lk_rsp_next_o[i]  = desc_t'(lk_next_q[i]);
    assign lk_rsp_kind_o[i]  = desc_kind_e'(kind_rdata[i]);
  end

  assign lk_rsp_rsn_o = rsn_rdata;

  // ===========================================================================
  // Release-walk copy of the links
  // ===========================================================================

  // Same writes as the readers' copies, so the release walk never waits
  logic [    AW-1:0] rl_next;
  logic [KIND_W-1:0] rl_kind;
  logic              rl_valid_q;
  logic              rl_valid_qq;
  logic              rl_self_q;
  logic [    AW-1:0] rl_desc_q;
  logic [    AW-1:0] rl_next_q;

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(AW)
  ) u_link_rel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rl_rd_valid_i),
      .raddr_i(rl_rd_desc_i[AW-1:0]),
      .rdata_o(rl_next),
      .we_i   (lk_we),
      .waddr_i(lk_waddr),
      .wdata_i(lk_wnext)
  );

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(KIND_W)
  ) u_kind_rel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rl_valid_q),
      .raddr_i(rl_self_q ? rl_desc_q : rl_next),
      .rdata_o(rl_kind),
      .we_i   (st_we),
      .waddr_i(st_waddr),
      .wdata_i(st_wdata.kind)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rl_valid_q  <= 1'b0;
      rl_valid_qq <= 1'b0;
    end else begin
      rl_valid_q  <= rl_rd_valid_i;
      rl_valid_qq <= rl_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rl_rd_valid_i) begin
      rl_self_q <= rl_rd_self_i;
      rl_desc_q <= rl_rd_desc_i[AW-1:0];
    end
    if (rl_valid_q) begin
      rl_next_q <= rl_next;
    end
  end

  assign rl_rsp_valid_o = rl_valid_qq;
  assign rl_rsp_next_o  = desc_t'(rl_next_q);
  assign rl_rsp_kind_o  = desc_kind_e'(rl_kind);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Link reads accepted, by age
  logic [1:0][1:0] lk_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_due_q <= '0;
    end else begin
      lk_due_q <= {lk_due_q[0], lk_rd_valid_i & lk_rd_ready_o};
    end
  end

  `HRM_ASSERT(a_lk_rsp_matches_read, lk_rsp_valid_o == lk_due_q[1], clk_i, rst_ni)
  `HRM_ASSERT(a_one_static_write, $onehot0(st_wr_valid_i & st_wr_ready_o), clk_i, rst_ni)
  `HRM_ASSERT(a_one_link_write, $onehot0(lk_wr_valid_i & lk_wr_ready_o), clk_i, rst_ni)
  `HRM_ASSERT(a_psn_range, psn_wr_valid_i |-> (32'(psn_wr_desc_i) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_time_range, time_wr_valid_i |-> (32'(time_wr_desc_i) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_rl_range, rl_rd_valid_i |-> (32'(rl_rd_desc_i) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_conv_set_live, st_we |-> !((cv_set_valid_i[0] && (cv_set_desc_i[0][AW-1:0] == st_waddr)) ||
                                           (cv_set_valid_i[1] && (cv_set_desc_i[1][AW-1:0] == st_waddr))),
              clk_i, rst_ni)

  for (genvar i = 0; i < 2; i++) begin : g_conv_checks
    `HRM_ASSERT(a_cv_range, cv_set_valid_i[i] |-> (32'(cv_set_desc_i[i]) < POOL), clk_i, rst_ni)
  end

  for (genvar i = 0; i < 2; i++) begin : g_static_checks
    `HRM_ASSERT_HANDSHAKE(a_st_wr, st_wr_valid_i[i], st_wr_ready_o[i], {
                          st_wr_desc_i[i], st_wr_data_i[i]}, clk_i, rst_ni)
    `HRM_ASSERT(a_st_range, st_wr_valid_i[i] |-> (32'(st_wr_desc_i[i]) < POOL), clk_i, rst_ni)
  end

  for (genvar i = 0; i < 3; i++) begin : g_link_checks
    `HRM_ASSERT_HANDSHAKE(a_lk_wr, lk_wr_valid_i[i], lk_wr_ready_o[i], {
                          lk_wr_desc_i[i], lk_wr_next_i[i]}, clk_i, rst_ni)
    `HRM_ASSERT(a_lk_range, lk_wr_valid_i[i] |-> (32'(lk_wr_desc_i[i]) < POOL), clk_i, rst_ni)
    `HRM_ASSERT(a_lk_next_range, lk_wr_valid_i[i] |-> (32'(lk_wr_next_i[i]) < POOL), clk_i, rst_ni)
  end

endmodule
