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

    // Queued requests that address this bank
    input  logic    [NUM_CLIENTS-1:0]              req_valid_i,
    input  logic    [NUM_CLIENTS-1:0]              req_urgent_i,
    input  ctx_op_e [NUM_CLIENTS-1:0]              req_op_i,
    input  logic    [NUM_CLIENTS-1:0][BANK_AW-1:0] req_addr_i,
    output logic    [NUM_CLIENTS-1:0]              grant_o,

    // Write data of each client's request granted in the previous cycle
    input logic [NUM_CLIENTS-1:0][WIDTH-1:0] taken_wdata_i,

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

  // A committed RAM write, held one cycle in front of the RAM
  typedef struct packed {
    logic               valid;
    logic               cache;
    logic [BANK_AW-1:0] addr;
  } commit_t;

  // Source of the newest data of a read, chosen the cycle before the select
  typedef struct packed {
    logic [LOCK_SLOTS-1:0] pend;
    logic                  last;
    logic                  prior;
    logic                  cache;
    logic                  ram;
  } source_t;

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
  logic        [NUM_CLIENTS-1:0]              s1_pick_q;
  logic                                       s1_read_q;
  logic        [    BANK_AW-1:0]              s1_raddr_q;
  source_t                                    s2_source_q;
  logic                                       s2_hit_q;
  logic        [      WIDTH-1:0]              s3_data_q;

  // Lock table, which also holds a released value until the RAM takes it
  lock_state_e [ LOCK_SLOTS-1:0]              lock_state_q;
  logic        [ LOCK_SLOTS-1:0][  CLI_W-1:0] lock_client_q;
  logic        [ LOCK_SLOTS-1:0][BANK_AW-1:0] lock_addr_q;
  logic        [      WIDTH-1:0]              lock_data_q   [LOCK_SLOTS];

  // RAM writes committed one (last) and two (prior) cycles ago
  commit_t                                    last_q;
  logic [WIDTH-1:0] last_data_q, prior_data_q;

  // Tags of the direct-mapped write-through cache, whose data is in a RAM
  logic [CACHE_ENTRIES-1:0] cache_valid_q;
  logic [       CTAG_W-1:0] cache_tag_q   [CACHE_ENTRIES];

  logic [WIDTH-1:0] ram_rdata, cache_rdata;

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

  stage_t grant_stage;

  always_comb begin
    grant_stage = '0;
    for (int unsigned j = 0; j < NUM_CLIENTS; j++) begin
      if (pick[j]) begin
        grant_stage.valid  = 1'b1;
        grant_stage.op     = req_op_i[j];
        grant_stage.client = CLI_W'(j);
        grant_stage.addr   = req_addr_i[j];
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

  // A held slot takes every write of its client, so the wide capture waits
  // on no address compare. Only the release, the last of them, is ever read.
  logic [LOCK_SLOTS-1:0] holder_wr;
  logic [     WIDTH-1:0] holder_data[LOCK_SLOTS];

  always_comb begin
    wr_release_o = '0;
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      wr_release_o |= release_hit[e];
      holder_wr[e]   = 1'b0;
      holder_data[e] = '0;
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (lock_client_q[e] == CLI_W'(c)) begin
          holder_wr[e]   = wr_valid_i[c] && (lock_state_q[e] == LK_HELD);
          holder_data[e] = wr_data_i[c];
        end
      end
    end
  end

  assign wr_rmw_o = rmw_wb;

  // One RAM write a cycle. An RMW write-back owns the cycle five after its
  // grant and a WRITE the cycle after its grant. A released value drains
  // into any other cycle, lowest lock slot first.
  logic rmw_we, write_we, drain_we, commit_any;
  logic [LOCK_SLOTS-1:0] drain_pick;
  logic [WIDTH-1:0] rmw_data, write_data, drain_data;
  logic    [BANK_AW-1:0] drain_addr;
  commit_t               commit;
  logic    [  WIDTH-1:0] commit_data;

  assign rmw_we     = (rmw_wb != '0);
  assign write_we   = s1_q.valid && (s1_q.op == CTX_WRITE);
  assign drain_we   = pend_any && !s5_rmw && !write_we && !sweep_i;
  assign drain_pick = lock_pend & (~lock_pend + 1'b1);

  // Data selects come from registers: the RMW slot excludes every other
  // write, and the client compare only decides whether the write happens.
  // Selects are one-hot, so a client number past NUM_CLIENTS never indexes.
  always_comb begin
    rmw_data   = '0;
    write_data = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      rmw_data |= {WIDTH{s5_q.client == CLI_W'(c)}} & wr_data_i[c];
      write_data |= {WIDTH{s1_pick_q[c]}} & taken_wdata_i[c];
    end
    drain_addr = '0;
    drain_data = '0;
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      drain_addr |= {BANK_AW{drain_pick[e]}} & lock_addr_q[e];
      drain_data |= {WIDTH{drain_pick[e]}} & lock_data_q[e];
    end
  end

  assign commit_any = sweep_i || s5_rmw || write_we || drain_we;

  always_comb begin
    commit.valid = sweep_i || rmw_we || write_we || drain_we;
    commit.cache = !sweep_i;
    if (sweep_i) begin
      commit.addr = sweep_addr_i;
      commit_data = CLOSED_VALUE;
    end else if (s5_rmw) begin
      commit.addr = s5_q.addr;
      commit_data = rmw_data;
    end else if (write_we) begin
      commit.addr = s1_q.addr;
      commit_data = write_data;
    end else begin
      commit.addr = drain_addr;
      commit_data = drain_data;
    end
  end

  // The RAMs take a write one cycle after its commit, from a register, so the
  // choice of the write stays off the wide write port
  hrm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (s1_read_q),
      .raddr_i(s1_raddr_q),
      .rdata_o(ram_rdata),
      .we_i   (last_q.valid),
      .waddr_i(last_q.addr),
      .wdata_i(last_data_q)
  );

  hrm_ram_1r1w #(
      .DEPTH(CACHE_ENTRIES),
      .WIDTH(WIDTH)
  ) u_cache (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (s1_read_q),
      .raddr_i(s1_raddr_q[IDX_W-1:0]),
      .rdata_o(cache_rdata),
      .we_i   (last_q.valid && last_q.cache),
      .waddr_i(last_q.addr[IDX_W-1:0]),
      .wdata_i(last_data_q)
  );

  // ===========================================================================
  // Newest data
  // ===========================================================================

  // The RAM and the cache read in s1 miss the writes committed in the two
  // cycles before s2 and in s2 itself. The source is chosen in s1, in the
  // order: a release not yet in the RAM, the write committed in s1 (last in
  // s2), the one before it (prior in s2), the cache, then the RAM. A write on
  // the client ports in s2 overrides them all.
  logic [LOCK_SLOTS-1:0] lock_match, pend_next;
  logic    [IDX_W-1:0] s1_index;
  logic                s1_hit;
  source_t             s1_source;

  assign s1_index = s1_q.addr[IDX_W-1:0];
  assign s1_hit   = cache_valid_q[s1_index] && (cache_tag_q[s1_index] == tag_of(s1_q.addr));

  always_comb begin
    logic last_match, prior_match;
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      lock_match[e] = (lock_addr_q[e] == s1_q.addr);
      pend_next[e]  = (lock_pend[e] && !(drain_we && drain_pick[e])) || release_slot[e];
    end
    last_match = (rmw_we && (s5_q.addr == s1_q.addr))
              || (drain_we && ((drain_pick & lock_match) != '0));
    prior_match = last_q.valid && (last_q.addr == s1_q.addr);

    s1_source = '0;
    s1_source.pend = lock_match & pend_next;
    s1_source.last = (s1_source.pend == '0) && last_match;
    s1_source.prior = (s1_source.pend == '0) && !last_match && prior_match;
    s1_source.cache = (s1_source.pend == '0) && !last_match && !prior_match && s1_hit;
    s1_source.ram = (s1_source.pend == '0) && !last_match && !prior_match && !s1_hit;
  end

  logic [NUM_CLIENTS-1:0] fwd_wr;
  logic [WIDTH-1:0] fwd_wr_data, held_data, s2_data;

  always_comb begin
    fwd_wr_data = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      fwd_wr[c] = wr_valid_i[c] && (wr_addr_i[c] == s2_q.addr);
      fwd_wr_data |= {WIDTH{fwd_wr[c]}} & wr_data_i[c];
    end
    held_data = ({WIDTH{s2_source_q.last}} & last_data_q)
              | ({WIDTH{s2_source_q.prior}} & prior_data_q)
              | ({WIDTH{s2_source_q.cache}} & cache_rdata)
              | ({WIDTH{s2_source_q.ram}} & ram_rdata);
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      held_data |= {WIDTH{s2_source_q.pend[e]}} & lock_data_q[e];
    end
    s2_data = (fwd_wr != '0) ? fwd_wr_data : held_data;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q        <= '0;
      s2_q        <= '0;
      s3_q        <= '0;
      s4_q        <= '0;
      s5_q        <= '0;
      s1_pick_q   <= '0;
      s1_read_q   <= 1'b0;
      s2_source_q <= '0;
      s2_hit_q    <= 1'b0;
    end else begin
      s1_q        <= grant_stage;
      s2_q        <= s1_q;
      s3_q        <= s2_q;
      s4_q        <= s3_q;
      s5_q        <= s4_q;
      s1_pick_q   <= pick;
      s1_read_q   <= grant_stage.valid && (grant_stage.op != CTX_WRITE);
      s2_source_q <= s1_source;
      s2_hit_q    <= s1_hit;
    end
  end

  // The RAM read address has its own register, because it drives every
  // macro row and the hazard compares read s1_q
  always_ff @(posedge clk_i) begin
    if (grant_stage.valid) begin
      s1_raddr_q <= grant_stage.addr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_q.valid && (s2_q.op != CTX_WRITE)) begin
      s3_data_q <= s2_data;
    end
  end

  // Committed writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
    end else begin
      last_q <= commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_any) begin
      last_data_q <= commit_data;
    end
    if (last_q.valid) begin
      prior_data_q <= last_data_q;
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
        end else if (drain_we && drain_pick[e]) begin
          lock_state_q[e] <= LK_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < LOCK_SLOTS; e++) begin
      if (holder_wr[e]) begin
        lock_data_q[e] <= holder_data[e];
      end
    end
  end

  // Cache tags, written with the cache RAM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= '0;
    end else if (last_q.valid && last_q.cache) begin
      cache_valid_q[last_q.addr[IDX_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_q.valid && last_q.cache) begin
      cache_tag_q[last_q.addr[IDX_W-1:0]] <= tag_of(last_q.addr);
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
  `HRM_ASSERT(a_one_ram_write, $onehot0({sweep_i, rmw_we, write_we, drain_we}), clk_i, rst_ni)
  `HRM_ASSERT(a_write_slot_free, write_we |-> !s5_rmw, clk_i, rst_ni)
  `HRM_ASSERT(a_one_fwd_write, s2_q.valid |-> $onehot0(fwd_wr), clk_i, rst_ni)
  `HRM_ASSERT(a_one_source, s1_q.valid |-> $onehot(s1_source), clk_i, rst_ni)
  `HRM_ASSERT(a_lock_alloc_free, alloc |-> !lock_full, clk_i, rst_ni)
  `HRM_ASSERT(a_raddr_copy, s1_read_q |-> (s1_raddr_q == s1_q.addr), clk_i, rst_ni)
  `HRM_ASSERT(a_no_read_in_sweep, (s1_q.valid || s2_q.valid) |-> !sweep_i, clk_i, rst_ni)

  // The cache holds exactly the RAM's value of every connection it tags
  `HRM_ASSERT(a_cache_matches_ram,
              (s2_q.valid && (s2_q.op != CTX_WRITE) && s2_hit_q) |-> (cache_rdata == ram_rdata),
              clk_i, rst_ni)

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
