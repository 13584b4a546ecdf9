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
    input logic [  DESC_W:0] free_count_i,
    input logic              ini_held_i,

    output logic init_done_o
);

  // Every queued send holds a command slot between the scheduler and the
  // formatter's done report, fewer than 128 in all. Resends of an RTO, a
  // NACK and a probe can queue one descriptor more than three times while
  // the formatter waits on slow host reads.
  localparam int unsigned SEND_W = 7;

  typedef struct packed {
    logic              list;
    logic              txn;
    logic [SEND_W-1:0] send;
  } refs_t;

  // State of every descriptor before its first use and after each release
  localparam refs_t REFS_NEW = '{list: 1'b1, txn: 1'b1, send: '0};

  logic     [       4:0] grant;
  ref_msg_t              picked;
  logic                  accept;
  logic                  init_done_q;
  logic     [PIDX_W-1:0] sweep_q;

  logic                  msg_valid_q;
  ref_msg_t              msg_q;
  logic                  upd_valid_q;
  ref_msg_t              upd_q;
  refs_t                 refs_old;
  refs_t                 refs_new;
  logic                  illegal;
  logic                  release_now;

  logic                  ram_we;
  logic     [PIDX_W-1:0] ram_waddr;
  refs_t                 ram_wdata;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  hrm_rr_arb #(
      .N(5)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ref_valid_i & {5{enable_i}}),
      .advance_i(accept),
      .grant_o  (grant)
  );

  assign accept      = |grant;
  assign ref_ready_o = grant;

  always_comb begin
    picked = '0;
    for (int i = 0; i < 5; i++) begin
      if (grant[i]) begin
        picked = ref_i[i];
      end
    end
  end

  // ===========================================================================
  // Read, modify, write
  // ===========================================================================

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
      .DEPTH (POOL),
      .WIDTH ($bits(refs_t)),
      .ADDR_W(PIDX_W)
  ) u_refs_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (msg_valid_q),
      .raddr_i(msg_q.desc[PIDX_W-1:0]),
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

  assign release_now = upd_valid_q && !refs_new.list && !refs_new.txn && (refs_new.send == '0);

  always_comb begin
    ram_we    = upd_valid_q;
    ram_waddr = upd_q.desc[PIDX_W-1:0];
    ram_wdata = release_now ? REFS_NEW : refs_new;
    if (!init_done_q) begin
      ram_we    = 1'b1;
      ram_waddr = sweep_q;
      ram_wdata = REFS_NEW;
    end
  end

  assign free_valid_o = release_now;
  assign free_desc_o  = upd_q.desc[PIDX_W-1:0];

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_q     <= '0;
    end else if (!init_done_q) begin
      sweep_q     <= sweep_q + 1'b1;
      init_done_q <= (32'(sweep_q) == POOL - 1);
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_legal_msg, upd_valid_q |-> !illegal, clk_i, rst_ni)
  `HRM_ASSERT(a_desc_range, accept |-> (32'(picked.desc) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_grant_one, $onehot0(grant), clk_i, rst_ni)
  `HRM_ASSERT(a_no_sweep_msg, upd_valid_q |-> init_done_q, clk_i, rst_ni)

`ifdef HRM_ASSERTIONS
  // Shadow of the allocated set, for the exclusivity checks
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
      if (release_now) begin
        allocated_q[free_desc_o] <= 1'b0;
      end
    end
  end

  assign allocated_count = unsigned'($countones(allocated_q));

  `HRM_ASSERT(a_ini_once, ini_take_i |-> !allocated_q[ini_desc_i], clk_i, rst_ni)
  `HRM_ASSERT(a_tgt_once, tgt_take_i |-> !allocated_q[tgt_desc_i], clk_i, rst_ni)
  `HRM_ASSERT(a_alloc_apart, (ini_take_i && tgt_take_i) |-> (ini_desc_i != tgt_desc_i), clk_i,
              rst_ni)
  `HRM_ASSERT(a_msg_allocated, upd_valid_q |-> allocated_q[upd_q.desc[PIDX_W-1:0]], clk_i, rst_ni)
  `HRM_ASSERT(a_release_allocated, release_now |-> allocated_q[free_desc_o], clk_i, rst_ni)
  `HRM_ASSERT(a_pool_balance, (allocated_count + 32'(free_count_i) + 32'(ini_held_i)) == POOL,
              clk_i, rst_ni)
`endif

endmodule
