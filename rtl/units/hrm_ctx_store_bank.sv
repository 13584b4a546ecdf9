// =============================================================================
// hrm_ctx_store_bank.sv : one bank of the context store
// =============================================================================

`include "hrm_assert.svh"

module hrm_ctx_store_bank
  import hrm_pkg::*;
#(
    parameter  int unsigned             DEPTH         = 512,
    parameter  int unsigned             WIDTH         = 64,
    parameter  int unsigned             NUM_CLIENTS   = 4,
    parameter  int unsigned             CACHE_ENTRIES = 32,
    parameter  int unsigned             LOCK_SLOTS    = 4,
    parameter  logic        [WIDTH-1:0] CLOSED_VALUE  = '0,
    localparam int unsigned             BANK_AW       = $clog2(DEPTH),
    localparam int unsigned             CLI_W         = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Init sweep and request enable
    input logic               sweep_i,
    input logic [BANK_AW-1:0] sweep_addr_i,
    input logic               enable_i,

    // Requests that address this bank
    input  logic    [NUM_CLIENTS-1:0]              req_valid_i,
    input  logic    [NUM_CLIENTS-1:0]              req_urgent_i,
    input  ctx_op_e [NUM_CLIENTS-1:0]              req_op_i,
    input  logic    [NUM_CLIENTS-1:0][BANK_AW-1:0] req_addr_i,
    input  logic    [NUM_CLIENTS-1:0][  WIDTH-1:0] req_wdata_i,
    output logic    [NUM_CLIENTS-1:0]              grant_o,

    // Writes that address this bank
    input  logic [NUM_CLIENTS-1:0]              wr_valid_i,
    input  logic [NUM_CLIENTS-1:0][BANK_AW-1:0] wr_addr_i,
    input  logic [NUM_CLIENTS-1:0][  WIDTH-1:0] wr_data_i,
    output logic [NUM_CLIENTS-1:0]              wr_rmw_o,
    output logic [NUM_CLIENTS-1:0]              wr_release_o,

    // Response, three cycles after the grant
    output logic             rsp_valid_o,
    output logic [CLI_W-1:0] rsp_client_o,
    output logic [WIDTH-1:0] rsp_data_o
);

  localparam int unsigned IDX_W = $clog2(CACHE_ENTRIES);
  localparam int unsigned CTAG_W = (BANK_AW > IDX_W) ? BANK_AW - IDX_W : 1;
  localparam int unsigned LOCK_W = (LOCK_SLOTS > 1) ? $clog2(LOCK_SLOTS) : 1;

  typedef enum logic [1:0] {
    LK_FREE = 2'd0,
    LK_HELD = 2'd1,
    LK_PEND = 2'd2
  } lock_state_e;

  typedef struct packed {
    logic               valid;
    ctx_op_e            op;
    logic [CLI_W-1:0]   client;
    logic [BANK_AW-1:0] addr;
  } stage_t;

  function automatic logic [CTAG_W-1:0] tag_of(logic [BANK_AW-1:0] addr);
    return CTAG_W'(addr >> IDX_W);
  endfunction

  function automatic logic is_rmw(logic valid, ctx_op_e op);
    return valid && (op == CTX_RMW);
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  // Grant pipeline: s1 reads the RAM, s2 selects the newest data, s3
  // responds, s5 is the client's write-back slot of an RMW
  stage_t s1_q, s2_q, s3_q, s4_q, s5_q;
  logic        [        WIDTH-1:0]              s1_wdata_q;
  logic        [        WIDTH-1:0]              s3_data_q;

  // Lock table, which also holds a released value until the RAM takes it
  lock_state_e [   LOCK_SLOTS-1:0]              lock_state_q;
  logic        [   LOCK_SLOTS-1:0][  CLI_W-1:0] lock_client_q;
  logic        [   LOCK_SLOTS-1:0][BANK_AW-1:0] lock_addr_q;
  logic        [        WIDTH-1:0]              lock_data_q   [   LOCK_SLOTS];

  // Direct-mapped write-through cache
  logic        [CACHE_ENTRIES-1:0]              cache_valid_q;
  logic        [       CTAG_W-1:0]              cache_tag_q   [CACHE_ENTRIES];
  logic        [        WIDTH-1:0]              cache_data_q  [CACHE_ENTRIES];

  logic        [        WIDTH-1:0]              ram_rdata;

  // ===========================================================================
  // Hazards
  // ===========================================================================

  logic [LOCK_SLOTS-1:0] lock_free, lock_pend;
  logic lock_full, pend_any;
  logic s4_rmw, s5_rmw;

  always_comb begin
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      lock_free[e] = (lock_state_q[e] == LK_FREE);
      lock_pend[e] = (lock_state_q[e] == LK_PEND);
    end
  end

  assign lock_full = (lock_free == '0);
  assign pend_any  = (lock_pend != '0);
  assign s4_rmw    = is_rmw(s4_q.valid, s4_q.op);
  assign s5_rmw    = is_rmw(s5_q.valid, s5_q.op);

  logic [NUM_CLIENTS-1:0] held_own, held_other, pend_hit;
  logic [NUM_CLIENTS-1:0] rmw_near_any, rmw_near_other, rmw_far_any;

  // Another client's RMW blocks a read only in s1 and s2: from s3 on its
  // write-back lands no later than the read's data select, which forwards it
  always_comb begin
    for (int unsigned j = 0; j < NUM_CLIENTS; j++) begin
      held_own[j]   = 1'b0;
      held_other[j] = 1'b0;
      pend_hit[j]   = 1'b0;
      for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
        if (lock_addr_q[e] == req_addr_i[j]) begin
          if (lock_state_q[e] == LK_HELD) begin
            if (lock_client_q[e] == CLI_W'(j)) begin
              held_own[j] = 1'b1;
            end else begin
              held_other[j] = 1'b1;
            end
          end
          if (lock_state_q[e] == LK_PEND) begin
            pend_hit[j] = 1'b1;
          end
        end
      end

      rmw_near_any[j] = (is_rmw(s1_q.valid, s1_q.op) && (s1_q.addr == req_addr_i[j])) ||
          (is_rmw(s2_q.valid, s2_q.op) && (s2_q.addr == req_addr_i[j]));
      rmw_near_other[j] = (is_rmw(s1_q.valid, s1_q.op) && (s1_q.addr == req_addr_i[j]) &&
                           (s1_q.client != CLI_W'(j))) ||
          (is_rmw(s2_q.valid, s2_q.op) && (s2_q.addr == req_addr_i[j]) &&
           (s2_q.client != CLI_W'(j)));
      rmw_far_any[j] = rmw_near_any[j] ||
          (is_rmw(s3_q.valid, s3_q.op) && (s3_q.addr == req_addr_i[j])) ||
          (s4_rmw && (s4_q.addr == req_addr_i[j]));
    end
  end

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  logic [NUM_CLIENTS-1:0] reserved, slot_wait, drain_wait, elig_base, elig, urgent_elig;
  logic [NUM_CLIENTS-1:0] pick;
  logic hold_all_locks, hold_other_locks;

  // An aged client reserves its connection against every younger or
  // lower-priority request, so a stream of same-client RMWs cannot starve it
  always_comb begin
    for (int unsigned j = 0; j < NUM_CLIENTS; j++) begin
      reserved[j] = 1'b0;
      for (int unsigned i = 0; i < NUM_CLIENTS; i++) begin
        if ((i != j) && req_valid_i[i] && req_urgent_i[i]
            && (req_addr_i[i] == req_addr_i[j])
            && (!req_urgent_i[j] || (i < j))) begin
          reserved[j] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NUM_CLIENTS; j++) begin
      logic hazard;
      if (req_op_i[j] == CTX_READ) begin
        hazard = held_other[j] || rmw_near_other[j];
      end else if (req_op_i[j] == CTX_RMW) begin
        hazard = held_other[j] || held_own[j] || rmw_near_other[j] || pend_any;
      end else if (req_op_i[j] == CTX_WRITE) begin
        hazard = held_other[j] || held_own[j] || rmw_far_any[j] || pend_any || s4_rmw;
      end else begin
        hazard = held_other[j] || held_own[j] || rmw_near_any[j] || pend_hit[j] || lock_full;
      end
      slot_wait[j]  = (req_op_i[j] == CTX_LOCK) && lock_full;
      drain_wait[j] = ((req_op_i[j] == CTX_RMW) || (req_op_i[j] == CTX_WRITE)) && pend_any;
      elig_base[j]  = enable_i && req_valid_i[j] && !hazard && !reserved[j];
    end
  end

  // An aged RMW or WRITE waiting for released values to drain stops every
  // new lock, and an aged LOCK waiting for a free slot stops the locks of
  // non-aged clients, so the lock table empties for them
  assign hold_all_locks   = ((req_valid_i & req_urgent_i & ~elig_base & drain_wait) != '0);
  assign hold_other_locks = ((req_valid_i & req_urgent_i & ~elig_base & slot_wait) != '0);

  always_comb begin
    for (int unsigned j = 0; j < NUM_CLIENTS; j++) begin
      elig[j] = elig_base[j]
             && !((req_op_i[j] == CTX_LOCK)
                  && (hold_all_locks || (hold_other_locks && !req_urgent_i[j])));
    end
  end

  assign urgent_elig = elig & req_urgent_i;

  // Lowest client first, aged clients ahead of the rest
  always_comb begin
    logic [NUM_CLIENTS-1:0] cand;
    cand = (urgent_elig != '0) ? urgent_elig : elig;
    pick = cand & (~cand + 1'b1);
  end

  assign grant_o = pick;

  stage_t             grant_stage;
  logic   [WIDTH-1:0] grant_wdata;

  always_comb begin
    grant_stage = '0;
    grant_wdata = '0;
    for (int unsigned j = 0; j < NUM_CLIENTS; j++) begin
      if (pick[j]) begin
        grant_stage.valid  = 1'b1;
        grant_stage.op     = req_op_i[j];
        grant_stage.client = CLI_W'(j);
        grant_stage.addr   = req_addr_i[j];
        grant_wdata        = req_wdata_i[j];
      end
    end
  end

  // Free lock slot for a LOCK grant
  logic [LOCK_W-1:0] alloc_slot;
  logic              alloc;

  always_comb begin
    alloc_slot = '0;
    for (int unsigned e = LOCK_SLOTS; e > 0; e--) begin
      if (lock_free[e-1]) begin
        alloc_slot = LOCK_W'(e - 1);
      end
    end
  end

  assign alloc = grant_stage.valid && (grant_stage.op == CTX_LOCK);

  // ===========================================================================
  // Writes
  // ===========================================================================

  // A write in the RMW slot of its client and connection is the write-back;
  // any other write must release a lock that client holds
  logic [NUM_CLIENTS-1:0]                  rmw_wb;
  logic [ LOCK_SLOTS-1:0][NUM_CLIENTS-1:0] release_hit;
  logic [ LOCK_SLOTS-1:0]                  release_slot;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      rmw_wb[c] = wr_valid_i[c] && s5_rmw && (s5_q.client == CLI_W'(c))
               && (s5_q.addr == wr_addr_i[c]);
    end
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        release_hit[e][c] = wr_valid_i[c] && !rmw_wb[c]
                         && (lock_state_q[e] == LK_HELD)
                         && (lock_client_q[e] == CLI_W'(c))
                         && (lock_addr_q[e] == wr_addr_i[c]);
      end
      release_slot[e] = (release_hit[e] != '0);
    end
  end

  always_comb begin
    wr_release_o = '0;
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      wr_release_o |= release_hit[e];
    end
  end

  assign wr_rmw_o = rmw_wb;

  // One RAM write a cycle. An RMW write-back owns the cycle five after its
  // grant and a WRITE the cycle after its grant. A released value drains
  // into any other cycle, lowest lock slot first.
  logic rmw_we, write_we, drain_we;
  logic [LOCK_W-1:0] drain_slot;
  logic ram_we, cache_we;
  logic [BANK_AW-1:0] ram_waddr;
  logic [  WIDTH-1:0] ram_wdata;

  assign rmw_we   = (rmw_wb != '0);
  assign write_we = s1_q.valid && (s1_q.op == CTX_WRITE);
  assign drain_we = pend_any && !s5_rmw && !write_we && !sweep_i;

  always_comb begin
    drain_slot = '0;
    for (int unsigned e = LOCK_SLOTS; e > 0; e--) begin
      if (lock_pend[e-1]) begin
        drain_slot = LOCK_W'(e - 1);
      end
    end
  end

  always_comb begin
    if (sweep_i) begin
      ram_waddr = sweep_addr_i;
      ram_wdata = CLOSED_VALUE;
    end else if (rmw_we) begin
      ram_waddr = s5_q.addr;
      ram_wdata = wr_data_i[s5_q.client];
    end else if (write_we) begin
      ram_waddr = s1_q.addr;
      ram_wdata = s1_wdata_q;
    end else begin
      ram_waddr = lock_addr_q[drain_slot];
      ram_wdata = lock_data_q[drain_slot];
    end
  end

  assign cache_we = !sweep_i && (rmw_we || write_we || drain_we);
  assign ram_we   = sweep_i || cache_we;

  hrm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (s1_q.valid && (s1_q.op != CTX_WRITE)),
      .raddr_i(s1_q.addr),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // ===========================================================================
  // Newest data
  // ===========================================================================

  // Priority: a write in this very cycle, a release not yet in the RAM, the
  // cache (RAM writes of the last cycle), then the RAM
  logic [NUM_CLIENTS-1:0] fwd_wr;
  logic [ LOCK_SLOTS-1:0] fwd_pend;
  logic [      IDX_W-1:0] s2_index;
  logic                   cache_hit;
  logic [WIDTH-1:0] fwd_wr_data, fwd_pend_data, s2_data;

  assign s2_index  = s2_q.addr[IDX_W-1:0];
  assign cache_hit = cache_valid_q[s2_index] && (cache_tag_q[s2_index] == tag_of(s2_q.addr));

  always_comb begin
    fwd_wr_data = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      fwd_wr[c] = wr_valid_i[c] && (wr_addr_i[c] == s2_q.addr);
      if (fwd_wr[c]) begin
        fwd_wr_data = wr_data_i[c];
      end
    end
    fwd_pend_data = '0;
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      fwd_pend[e] = lock_pend[e] && (lock_addr_q[e] == s2_q.addr);
      if (fwd_pend[e]) begin
        fwd_pend_data = lock_data_q[e];
      end
    end
  end

  always_comb begin
    if (fwd_wr != '0) begin
      s2_data = fwd_wr_data;
    end else if (fwd_pend != '0) begin
      s2_data = fwd_pend_data;
    end else if (cache_hit) begin
      s2_data = cache_data_q[s2_index];
    end else begin
      s2_data = ram_rdata;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      s5_q <= '0;
    end else begin
      s1_q <= grant_stage;
      s2_q <= s1_q;
      s3_q <= s2_q;
      s4_q <= s3_q;
      s5_q <= s4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_stage.valid && (grant_stage.op == CTX_WRITE)) begin
      s1_wdata_q <= grant_wdata;
    end
    if (s2_q.valid && (s2_q.op != CTX_WRITE)) begin
      s3_data_q <= s2_data;
    end
  end

  // Lock table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_state_q  <= '{default: LK_FREE};
      lock_client_q <= '0;
      lock_addr_q   <= '0;
    end else begin
      for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
        if (alloc && (alloc_slot == LOCK_W'(e))) begin
          lock_state_q[e]  <= LK_HELD;
          lock_client_q[e] <= grant_stage.client;
          lock_addr_q[e]   <= grant_stage.addr;
        end else if (release_slot[e]) begin
          lock_state_q[e] <= LK_PEND;
        end else if (drain_we && (drain_slot == LOCK_W'(e))) begin
          lock_state_q[e] <= LK_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      if (release_slot[e]) begin
        lock_data_q[e] <= wr_data_i[lock_client_q[e]];
      end
    end
  end

  // Cache
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= '0;
    end else if (cache_we) begin
      cache_valid_q[ram_waddr[IDX_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cache_we) begin
      cache_tag_q[ram_waddr[IDX_W-1:0]]  <= tag_of(ram_waddr);
      cache_data_q[ram_waddr[IDX_W-1:0]] <= ram_wdata;
    end
  end

  // ===========================================================================
  // Response
  // ===========================================================================

  assign rsp_valid_o  = s3_q.valid && (s3_q.op != CTX_WRITE);
  assign rsp_client_o = s3_q.client;
  assign rsp_data_o   = s3_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_grant_onehot, $onehot0(grant_o), clk_i, rst_ni)
  `HRM_ASSERT(a_grant_enabled, (grant_o != '0) |-> enable_i && !sweep_i, clk_i, rst_ni)
  `HRM_ASSERT(a_one_ram_write, $onehot0({rmw_we, write_we, drain_we}), clk_i, rst_ni)
  `HRM_ASSERT(a_write_slot_free, write_we |-> !s5_rmw, clk_i, rst_ni)
  `HRM_ASSERT(a_one_fwd_write, s2_q.valid |-> $onehot0(fwd_wr), clk_i, rst_ni)
  `HRM_ASSERT(a_one_fwd_release, s2_q.valid |-> $onehot0(fwd_pend), clk_i, rst_ni)
  `HRM_ASSERT(a_lock_alloc_free, alloc |-> !lock_full, clk_i, rst_ni)

  // A client never relocks, RMWs or overwrites a connection it holds
  for (genvar j = 0; j < NUM_CLIENTS; j++) begin : g_client_checks
    `HRM_ASSERT(a_no_access_own_lock,
                (req_valid_i[j] && (req_op_i[j] != CTX_READ)) |-> !held_own[j], clk_i, rst_ni)
  end

  // Each lock slot is released by at most one client at a time
  for (genvar e = 0; e < LOCK_SLOTS; e++) begin : g_slot_checks
    `HRM_ASSERT(a_release_onehot, $onehot0(release_hit[e]), clk_i, rst_ni)
  end

  // No two live lock entries name one connection
  for (genvar e = 0; e < LOCK_SLOTS; e++) begin : g_lock_unique
    for (genvar f = e + 1; f < LOCK_SLOTS; f++) begin : g_pair
      `HRM_ASSERT(a_lock_unique,
                  ((lock_state_q[e] != LK_FREE) && (lock_state_q[f] != LK_FREE))
                  |-> (lock_addr_q[e] != lock_addr_q[f]),
                  clk_i, rst_ni)
    end
  end

endmodule
