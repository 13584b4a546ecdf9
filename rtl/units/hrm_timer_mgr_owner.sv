// =============================================================================
// hrm_timer_mgr_owner.sv : timer expiry queues and parked lists per owner
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_owner
  import hrm_pkg::*;
  import hrm_timer_mgr_pkg::*;
#(
    parameter  int unsigned OBJ_W     = 12,
    parameter  int unsigned EXP_DEPTH = 2,
    localparam int unsigned EXP_CNT_W = $clog2(EXP_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Heads and tails of the parked lists
    input logic [3:0]            park_valid_i,
    input logic [3:0][OBJ_W-1:0] park_head_i,
    input logic [3:0][OBJ_W-1:0] park_tail_i,

    // Pops in flight in R and W, each marked when it takes the tail, and a
    // pop dropped in W
    input logic               r_pop_i,
    input where_t             r_where_i,
    input logic               r_last_i,
    input logic   [OBJ_W-1:0] r_chain_i,
    input logic               wm_pop_i,
    input where_t             wm_where_i,
    input logic               wm_last_i,
    input logic   [OBJ_W-1:0] wm_next_i,
    input logic               pop_drop_i,

    // Park pop to issue: a parked entry whose owner queue has room
    output logic               park_want_o,
    input  logic               park_take_i,
    output where_t             park_where_o,
    output logic   [OBJ_W-1:0] park_obj_o,
    output logic               park_last_o,

    // Expiries from the W stage
    input  logic                          push_i,
    input  logic     [1:0]                push_owner_i,
    input  tmr_exp_t                      push_exp_i,
    output logic     [3:0][EXP_CNT_W-1:0] count_o,

    // Expiries by owner: 0 ack_proc, 1 tgt_tl, 2 init_tl, 3 ack_gen
    output logic     [3:0] exp_valid_o,
    input  logic     [3:0] exp_ready_i,
    output tmr_exp_t [3:0] exp_o
);

  typedef struct packed {
    logic             valid;
    logic [OBJ_W-1:0] obj;
  } link_t;

  link_t [3:0] park_link;
  logic  [3:0] park_req;
  logic  [3:0] park_grant;
  logic  [3:0] in_ready;

  // ===========================================================================
  // Parked lists
  // ===========================================================================

  // A park pop in R or W takes a place in its owner queue ahead of time
  always_comb begin
    for (int unsigned o = 0; o < 4; o++) begin
      logic   [EXP_CNT_W-1:0] used;
      where_t                 list;
      list         = '{lvl: LVL_PARK, slot: 8'(o)};
      park_link[o] = '{valid: park_valid_i[o], obj: park_head_i[o]};
      if (on_list(list, wm_pop_i, wm_where_i)) park_link[o] = '{valid: !wm_last_i, obj: wm_next_i};
      if (on_list(list, r_pop_i, r_where_i)) park_link[o] = '{valid: !r_last_i, obj: r_chain_i};
      used = count_o[o] + EXP_CNT_W'(on_list(list, wm_pop_i, wm_where_i)) +
          EXP_CNT_W'(on_list(list, r_pop_i, r_where_i));
      park_req[o] = park_link[o].valid && (used < EXP_CNT_W'(EXP_DEPTH)) &&
          !on_list(list, pop_drop_i, wm_where_i);
    end
  end

  hrm_rr_arb #(
      .N(4)
  ) u_park_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (park_req),
      .advance_i(park_take_i),
      .grant_o  (park_grant)
  );

  always_comb begin
    park_where_o = '{lvl: LVL_PARK, slot: '0};
    park_obj_o   = '0;
    park_last_o  = 1'b0;
    for (int unsigned o = 0; o < 4; o++) begin
      if (park_grant[o]) begin
        park_where_o.slot = 8'(o);
        park_obj_o        = park_link[o].obj;
        park_last_o       = (park_link[o].obj == park_tail_i[o]);
      end
    end
  end

  assign park_want_o = |park_req;

  // ===========================================================================
  // Owner queues
  // ===========================================================================

  for (genvar o = 0; o < 4; o++) begin : g_owner
    localparam logic [1:0] OWNER = 2'(o);

    hrm_fifo #(
        .DEPTH(EXP_DEPTH),
        .WIDTH($bits(tmr_exp_t))
    ) u_exp_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (push_i && (push_owner_i == OWNER)),
        .in_ready_o (in_ready[o]),
        .in_data_i  (push_exp_i),
        .out_valid_o(exp_valid_o[o]),
        .out_ready_i(exp_ready_i[o]),
        .out_data_o (exp_o[o]),
        .count_o    (count_o[o])
    );

    `HRM_ASSERT_HANDSHAKE(a_exp, exp_valid_o[o], exp_ready_i[o], exp_o[o], clk_i, rst_ni)
    `HRM_ASSERT(a_exp_owner, exp_valid_o[o] |-> (owner_of(exp_o[o].kind) == OWNER), clk_i, rst_ni)
    `HRM_ASSERT(a_exp_room, (push_i && (push_owner_i == OWNER)) |-> in_ready[o], clk_i, rst_ni)
  end

  `HRM_ASSERT(a_take_granted, park_take_i |-> (park_want_o && $onehot(park_grant)), clk_i, rst_ni)

endmodule
