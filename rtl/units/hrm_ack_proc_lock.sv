// =============================================================================
// hrm_ack_proc_lock.sv : locks, kept packets and write-back of the entries
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_lock
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned JOBS     = 8,
    localparam int unsigned JOB_W    = (JOBS > 1) ? $clog2(JOBS) : 1,
    localparam int unsigned IDX_W    = (NUM_CONN > 1) ? $clog2(NUM_CONN) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input logic  [JOBS-1:0] waiting_i,
    input logic  [JOBS-1:0] active_i,
    input logic  [JOBS-1:0] open_i,
    input logic  [JOBS-1:0] is_req_i,
    input conn_t [JOBS-1:0] conn_i,

    // Allocation of an entry, and the entries already on its connection
    input logic [JOBS-1:0] alloc_i,
    input logic [JOBS-1:0] same_conn_i,

    // Serial engine: the connection it works on, and the entries on the
    // connection of the job it waits for
    input logic            slow_act_i,
    input conn_t           slow_act_conn_i,
    input logic            slow_want_i,
    input logic [JOBS-1:0] slow_want_hit_i,

    output logic [JOBS-1:0] may_lock_o,
    output logic            req_load_o,
    output logic [JOBS-1:0] promote_o,

    // tx_ctx lock request of the entry in E_REQ
    output logic             ctx_req_valid_o,
    input  logic             ctx_req_ready_i,
    output conn_t            ctx_req_conn_o,
    output logic [JOB_W-1:0] ctx_req_tag_o,

    // Kept packets, written by the serial engine with its slots
    input  logic                             kept_we_i,
    input  logic  [               IDX_W-1:0] kept_waddr_i,
    input  kept_t [             NUM_WIN-1:0] kept_wdata_i,
    output logic                             kept_ld_o,
    output logic  [               JOB_W-1:0] kept_idx_o,
    output logic  [NUM_WIN*$bits(kept_t)-1:0] kept_rdata_o,

    // Write-back of the entries whose walks are done
    input  logic    [JOBS-1:0] wb_ready_i,
    input  tx_ctx_t [JOBS-1:0] wb_ctx_i,
    input  logic    [JOBS-1:0] wb_wake_i,
    output logic    [JOBS-1:0] wr_grant_o,
    output logic               ctx_wr_valid_o,
    input  logic               ctx_wr_ready_i,
    output conn_t              ctx_wr_conn_o,
    output tx_ctx_t            ctx_wr_data_o,
    output logic               wake_in_ready_o,
    output logic               wake_valid_o,
    input  logic               wake_ready_i,
    output conn_t              wake_o
);

  // ===========================================================================
  // Lock eligibility
  // ===========================================================================

  // Entries on one connection, kept from the allocations so that the lock
  // choice needs no compare of connections. Only pairs of entries that are
  // both in use are read.
  logic [JOBS-1:0] same_q[JOBS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < JOBS; e++) same_q[e] <= '0;
    end else begin
      for (int unsigned e = 0; e < JOBS; e++) begin
        if (alloc_i[e]) begin
          same_q[e] <= same_conn_i & ~(JOBS'(1) << e);
          for (int unsigned f = 0; f < JOBS; f++) begin
            if (f != e) same_q[f][e] <= same_conn_i[f];
          end
        end
      end
    end
  end

  // An entry may lock once no other entry and not the serial engine works on
  // its connection. An entry that gave its lock up with an ACK still to
  // apply goes ahead of the newer entry of its connection.
  logic [JOBS-1:0] may_lock;
  logic [JOBS-1:0] ahead;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      ahead[e]    = active_i[e] || (waiting_i[e] && !open_i[e]);
      may_lock[e] = waiting_i[e] &&
                    !(slow_act_i && (slow_act_conn_i == conn_i[e])) &&
                    !(slow_want_i && slow_want_hit_i[e]);
    end
    for (int unsigned e = 0; e < JOBS; e++) begin
      if ((same_q[e] & (active_i | (open_i[e] ? ahead : '0))) != '0) may_lock[e] = 1'b0;
    end
  end

  assign may_lock_o = may_lock;

  // ===========================================================================
  // Request
  // ===========================================================================

  // One entry presents its request. The next one is chosen round robin in
  // the cycle the store takes it, so a lock can be requested every cycle.
  logic            req_any;
  logic            req_load;
  logic [JOBS-1:0] lock_grant;

  assign req_any    = (is_req_i != '0);
  assign req_load   = !req_any || ctx_req_ready_i;
  assign req_load_o = req_load;
  assign promote_o  = req_load ? lock_grant : '0;

  // Round robin from the last entry promoted. The register holds that
  // entry rather than the mask, so the mask is formed in the next cycle
  // beside the eligibility and not behind the grant.
  logic [JOBS-1:0] last_q;
  logic [JOBS-1:0] mask;
  logic [JOBS-1:0] above;

  assign mask       = (last_q == '0) ? '1 : (~((last_q << 1) - 1'b1) & ~last_q);
  assign above      = may_lock & mask;
  assign lock_grant = (above != '0) ? (above & (~above + 1'b1)) : (may_lock & (~may_lock + 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else if (req_load && (lock_grant != '0)) begin
      last_q <= lock_grant;
    end
  end

  logic [JOB_W-1:0] req_idx;
  always_comb begin
    req_idx = '0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (is_req_i[e]) req_idx = JOB_W'(e);
    end
  end

  assign ctx_req_valid_o = req_any;
  assign ctx_req_conn_o  = conn_i[req_idx];
  assign ctx_req_tag_o   = req_idx;

  // ===========================================================================
  // Kept packets of each connection
  // ===========================================================================

  logic kept_re;
  logic kept_ld_q;
  logic [JOB_W-1:0] kept_idx_q;

  assign kept_re = ctx_req_valid_o && ctx_req_ready_i;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(NUM_WIN * $bits(kept_t))
  ) u_kept (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (kept_re),
      .raddr_i(IDX_W'(ctx_req_conn_o)),
      .rdata_o(kept_rdata_o),
      .we_i   (kept_we_i),
      .waddr_i(kept_waddr_i),
      .wdata_i(kept_wdata_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_ld_q <= 1'b0;
    end else begin
      kept_ld_q <= kept_re;
    end
  end

  always_ff @(posedge clk_i) begin
    if (kept_re) kept_idx_q <= req_idx;
  end

  assign kept_ld_o  = kept_ld_q;
  assign kept_idx_o = kept_idx_q;

  // ===========================================================================
  // Write-back, round robin
  // ===========================================================================

  // The write leaves from a register. An entry is free once its write is
  // taken, and a new lock of the connection waits in the store until the
  // write has reached it.
  logic                wr_take;
  logic                wr_valid_q;
  conn_t               wr_conn_q;
  tx_ctx_t             wr_data_q;
  logic    [ JOBS-1:0] wb_grant;
  logic    [JOB_W-1:0] wb_idx;
  logic    [ JOBS-1:0] wr_grant;
  logic    [      1:0] wake_count;

  assign wr_take    = !wr_valid_q || ctx_wr_ready_i;
  assign wr_grant   = wr_take ? wb_grant : '0;
  assign wr_grant_o = wr_grant;

  hrm_rr_arb #(
      .N(JOBS)
  ) u_wb_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wb_ready_i),
      .advance_i(wr_take),
      .grant_o  (wb_grant)
  );

  always_comb begin
    wb_idx = '0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (wb_grant[e]) wb_idx = JOB_W'(e);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (wr_take) begin
      wr_valid_q <= (wb_ready_i != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take && (wb_ready_i != '0)) begin
      wr_conn_q <= conn_i[wb_idx];
      wr_data_q <= wb_ctx_i[wb_idx];
    end
  end

  assign ctx_wr_valid_o = wr_valid_q;
  assign ctx_wr_conn_o  = wr_conn_q;
  assign ctx_wr_data_o  = wr_data_q;

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(conn_t))
  ) u_wake_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i ((wr_grant != '0) && wb_wake_i[wb_idx]),
      .in_ready_o (wake_in_ready_o),
      .in_data_i  (conn_i[wb_idx]),
      .out_valid_o(wake_valid_o),
      .out_ready_i(wake_ready_i),
      .out_data_o (wake_o),
      .count_o    (wake_count)
  );

  logic unused_count;
  assign unused_count = ^wake_count;

  `HRM_ASSERT(a_grant_onehot, $onehot0(lock_grant), clk_i, rst_ni)
  `HRM_ASSERT(a_grant_eligible, (lock_grant & ~may_lock) == '0, clk_i, rst_ni)

endmodule
