// =============================================================================
// hrm_timer_mgr_ref.sv : descriptor reference tracking and release
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_ref
  import hrm_pkg::*;
#(
    parameter int unsigned POOL   = 1024,
    parameter int unsigned PIDX_W = $clog2(POOL)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Takes and drops: 0 init_tl, 1 tgt_tl, 2 tx_sched, 3 tx_fmt, 4 ack_proc
    input  logic     [4:0] ref_valid_i,
    output logic     [4:0] ref_ready_o,
    input  ref_msg_t [4:0] ref_i,

    // The last reference ended
    output logic              free_valid_o,
    output logic [PIDX_W-1:0] free_desc_o,

    // Allocations and counts, seen by the assertions only
    input logic              ini_take_i,
    input logic [PIDX_W-1:0] ini_desc_i,
    input logic              tgt_take_i,
    input logic [PIDX_W-1:0] tgt_desc_i,
    input logic              back_i,
    input logic [PIDX_W-1:0] back_desc_i,
    input logic [  DESC_W:0] free_count_i,
    input logic [       1:0] ini_held_i,

    output logic init_done_o
);

  // A descriptor is queued for sending again on every retransmission, while
  // its earlier sends may still wait in the scheduler's queues and the
  // formatter's pipeline behind slow host reads. Those hold about a hundred
  // commands at most, so the count has seven bits.
  localparam int unsigned SEND_W = 7;
  localparam int unsigned CLIENTS = 5;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BSEL_W = $clog2(BANKS);
  localparam int unsigned BANK_DEPTH = POOL / BANKS;
  localparam int unsigned BIDX_W = PIDX_W - BSEL_W;
  localparam int unsigned FREE_DEPTH = 4;
  localparam int unsigned FCNT_W = $clog2(FREE_DEPTH + 1);

  // Equal banks
  if (((POOL % BANKS) != 0) || (POOL < BANKS)) begin : g_bad_size
    $error("hrm_timer_mgr_ref: POOL must be a multiple of four");
  end

  typedef struct packed {
    logic              list;
    logic              txn;
    logic [SEND_W-1:0] send;
  } refs_t;

  // State of every descriptor before its first use and after each release
  localparam refs_t REFS_NEW = '{list: 1'b1, txn: 1'b1, send: '0};

  logic                           init_done_q;
  logic [BIDX_W-1:0]              sweep_q;

  logic [ BANKS-1:0][CLIENTS-1:0] grant;
  logic [ BANKS-1:0]              release_now;
  logic [ BANKS-1:0][ PIDX_W-1:0] release_desc;
  logic [ BANKS-1:0]              free_valid;
  logic [ BANKS-1:0]              free_pop;
  logic [ BANKS-1:0][ PIDX_W-1:0] free_desc;
  logic [ BANKS-1:0][ FCNT_W-1:0] free_count;
  logic [ BANKS-1:0]              free_grant;

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Descriptors are split over four banks by their two lowest bits. Each
  // bank takes one message per cycle. A packet costs about four messages
  // (send take and drop, list drop, transaction drop), which two banks
  // could not take at one packet every two cycles.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic     [CLIENTS-1:0] want;
    ref_msg_t               picked;
    logic                   accept;
    logic                   room;
    logic     [ FCNT_W-1:0] drops_ahead;
    logic                   free_room;

    logic                   msg_valid_q;
    ref_msg_t               msg_q;
    logic                   upd_valid_q;
    ref_msg_t               upd_q;
    refs_t                  refs_old;
    refs_t                  refs_new;
    logic                   illegal;

    logic                   ram_we;
    logic     [ BIDX_W-1:0] ram_waddr;
    refs_t                  ram_wdata;

    // A drop may free, so one is taken only while the free queue has a
    // place for it and for every drop ahead of it in the bank
    for (genvar c = 0; c < CLIENTS; c++) begin : g_want
      assign want[c] = ref_valid_i[c] && (ref_i[c].desc[BSEL_W-1:0] == BSEL_W'(b)) &&
                       (room || ref_i[c].take);
    end

    assign drops_ahead = free_count[b] + FCNT_W'(msg_valid_q && !msg_q.take) +
                         FCNT_W'(upd_valid_q && !upd_q.take);
    assign room = (drops_ahead < FCNT_W'(FREE_DEPTH));

    hrm_rr_arb #(
        .N(CLIENTS)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (want & {CLIENTS{enable_i}}),
        .advance_i(accept),
        .grant_o  (grant[b])
    );

    assign accept = |grant[b];

    always_comb begin
      picked = '0;
      for (int c = 0; c < CLIENTS; c++) begin
        if (grant[b][c]) begin
          picked = ref_i[c];
        end
      end
    end

    // Read, modify, write
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        msg_valid_q <= 1'b0;
        upd_valid_q <= 1'b0;
      end else begin
        msg_valid_q <= accept;
        upd_valid_q <= msg_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept) begin
        msg_q <= picked;
      end
      if (msg_valid_q) begin
        upd_q <= msg_q;
      end
    end

    hrm_timer_mgr_ram #(
        .DEPTH (BANK_DEPTH),
        .WIDTH ($bits(refs_t)),
        .ADDR_W(BIDX_W)
    ) u_refs_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (msg_valid_q),
        .raddr_i(msg_q.desc[PIDX_W-1:BSEL_W]),
        .rdata_o(refs_old),
        .we_i   (ram_we),
        .waddr_i(ram_waddr),
        .wdata_i(ram_wdata)
    );

    // A drop of a reference not held, or a second take of LIST or TXN,
    // leaves the state as it was.
    always_comb begin
      refs_new = refs_old;
      illegal  = 1'b0;
      case (upd_q.kind)
        REF_LIST: begin
          illegal       = (refs_old.list == upd_q.take);
          refs_new.list = upd_q.take;
        end
        REF_TXN: begin
          illegal      = (refs_old.txn == upd_q.take);
          refs_new.txn = upd_q.take;
        end
        REF_SEND: begin
          if (upd_q.take) begin
            illegal       = (refs_old.send == '1);
            refs_new.send = refs_old.send + 1'b1;
          end else begin
            illegal       = (refs_old.send == '0);
            refs_new.send = refs_old.send - 1'b1;
          end
        end
        default: illegal = 1'b1;
      endcase
      if (illegal) begin
        refs_new = refs_old;
      end
    end

    assign release_now[b] = upd_valid_q && !refs_new.list && !refs_new.txn && (refs_new.send == '0);
    assign release_desc[b] = upd_q.desc[PIDX_W-1:0];

    always_comb begin
      ram_we    = upd_valid_q;
      ram_waddr = upd_q.desc[PIDX_W-1:BSEL_W];
      ram_wdata = release_now[b] ? REFS_NEW : refs_new;
      if (!init_done_q) begin
        ram_we    = 1'b1;
        ram_waddr = sweep_q;
        ram_wdata = REFS_NEW;
      end
    end

    // Released descriptors wait here for the free list's one push a cycle
    hrm_fifo #(
        .DEPTH(FREE_DEPTH),
        .WIDTH(PIDX_W)
    ) u_free_q (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (release_now[b]),
        .in_ready_o (free_room),
        .in_data_i  (release_desc[b]),
        .out_valid_o(free_valid[b]),
        .out_ready_i(free_pop[b]),
        .out_data_o (free_desc[b]),
        .count_o    (free_count[b])
    );

    `HRM_ASSERT(a_legal_msg, upd_valid_q |-> !illegal, clk_i, rst_ni)
    `HRM_ASSERT(a_desc_range, accept |-> (32'(picked.desc) < POOL), clk_i, rst_ni)
    `HRM_ASSERT(a_grant_one, $onehot0(grant[b]), clk_i, rst_ni)
    `HRM_ASSERT(a_no_sweep_msg, upd_valid_q |-> init_done_q, clk_i, rst_ni)
    `HRM_ASSERT(a_free_room, release_now[b] |-> free_room, clk_i, rst_ni)
    `HRM_ASSERT(a_msg_bank, upd_valid_q |-> (upd_q.desc[BSEL_W-1:0] == BSEL_W'(b)), clk_i, rst_ni)
  end

  always_comb begin
    ref_ready_o = '0;
    for (int b = 0; b < BANKS; b++) begin
      ref_ready_o = ref_ready_o | grant[b];
    end
  end

  // ===========================================================================
  // Free output
  // ===========================================================================

  // The banks take turns when several hold a released descriptor
  hrm_rr_arb #(
      .N(BANKS)
  ) u_free_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (free_valid),
      .advance_i(free_valid_o),
      .grant_o  (free_grant)
  );

  assign free_pop     = free_valid & free_grant;
  assign free_valid_o = |free_valid;

  always_comb begin
    free_desc_o = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (free_grant[b]) free_desc_o = free_desc[b];
    end
  end

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_q     <= '0;
    end else if (!init_done_q) begin
      sweep_q     <= sweep_q + 1'b1;
      init_done_q <= (32'(sweep_q) == BANK_DEPTH - 1);
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // No message is taken by two banks
  logic [CLIENTS-1:0] granted_twice;

  always_comb begin
    logic [CLIENTS-1:0] seen;
    seen          = '0;
    granted_twice = '0;
    for (int b = 0; b < BANKS; b++) begin
      granted_twice = granted_twice | (seen & grant[b]);
      seen          = seen | grant[b];
    end
  end

  `HRM_ASSERT(a_bank_apart, granted_twice == '0, clk_i, rst_ni)
  `HRM_ASSERT(a_one_free, $onehot0(free_pop), clk_i, rst_ni)
  `HRM_ASSERT(a_free_taken, free_valid_o |-> (free_pop != '0), clk_i, rst_ni)

`ifdef HRM_ASSERTIONS
  // Shadow of the allocated set, for the exclusivity checks. A descriptor
  // leaves it at its release, ahead of the free queue.
  logic        [POOL-1:0] allocated_q;
  int unsigned            allocated_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      if (ini_take_i) begin
        allocated_q[ini_desc_i] <= 1'b1;
      end
      if (tgt_take_i) begin
        allocated_q[tgt_desc_i] <= 1'b1;
      end
      if (back_i) begin
        allocated_q[back_desc_i] <= 1'b0;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (release_now[b]) begin
          allocated_q[release_desc[b]] <= 1'b0;
        end
      end
    end
  end

  assign allocated_count = unsigned'($countones(allocated_q));

  `HRM_ASSERT(a_ini_once, ini_take_i |-> !allocated_q[ini_desc_i], clk_i, rst_ni)
  `HRM_ASSERT(a_tgt_once, tgt_take_i |-> !allocated_q[tgt_desc_i], clk_i, rst_ni)
  `HRM_ASSERT(a_back_held, back_i |-> allocated_q[back_desc_i], clk_i, rst_ni)
  `HRM_ASSERT(a_alloc_apart, (ini_take_i && tgt_take_i) |-> (ini_desc_i != tgt_desc_i), clk_i,
              rst_ni)
  int unsigned queued_count;

  always_comb begin
    queued_count = 0;
    for (int b = 0; b < BANKS; b++) begin
      queued_count = queued_count + 32'(free_count[b]);
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_alloc_checks
    `HRM_ASSERT(a_msg_allocated,
                g_bank[b].upd_valid_q |-> allocated_q[g_bank[b].upd_q.desc[PIDX_W-1:0]], clk_i,
                rst_ni)
    `HRM_ASSERT(a_release_allocated, release_now[b] |-> allocated_q[release_desc[b]], clk_i,
                rst_ni)
  end

  `HRM_ASSERT(a_pool_balance,
              (allocated_count + queued_count + 32'(free_count_i) + 32'(ini_held_i)) == POOL,
              clk_i, rst_ni)
`endif

endmodule
