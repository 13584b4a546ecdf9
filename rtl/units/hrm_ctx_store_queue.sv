// =============================================================================
// hrm_ctx_store_queue.sv : two-entry request queue of one client
// =============================================================================

`include "hrm_assert.svh"

module hrm_ctx_store_queue
  import hrm_pkg::*;
#(
    parameter int unsigned             WIDTH     = 64,
    parameter int unsigned             INDEX_W   = 10,
    parameter int unsigned             AGE_W     = 4,
    parameter logic        [AGE_W-1:0] AGE_LIMIT = AGE_W'(8)
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests may be accepted from the next cycle on
    input logic accept_en_i,

    // Client request
    input  logic                  req_valid_i,
    output logic                  req_ready_o,
    input  ctx_op_e               req_op_i,
    input  logic    [INDEX_W-1:0] req_conn_i,
    input  logic    [  WIDTH-1:0] req_wdata_i,

    // Oldest request, offered to the arbiter of its bank
    output logic                  head_valid_o,
    output ctx_op_e               head_op_o,
    output logic    [INDEX_W-1:0] head_conn_o,
    output logic                  head_urgent_o,
    input  logic                  grant_i,

    // Write data of the request granted in the previous cycle
    output logic [WIDTH-1:0] taken_wdata_o
);

  typedef struct packed {
    logic               valid;
    ctx_op_e            op;
    logic [INDEX_W-1:0] conn;
    logic               slot;
  } entry_t;

  // ===========================================================================
  // Entries
  // ===========================================================================

  // The op and connection shift from the second entry to the head, while the
  // write data stays in its slot until the cycle after the grant
  entry_t head_q, next_q, head_d, next_d, incoming;
  logic [WIDTH-1:0] wdata_q      [2];
  logic             free_slot_q;
  logic             taken_slot_q;
  logic             ready_q;
  logic             accept;
  logic [AGE_W-1:0] age_q;

  assign accept   = req_valid_i && ready_q;
  assign incoming = '{valid: accept, op: req_op_i, conn: req_conn_i, slot: free_slot_q};

  always_comb begin
    if (!head_q.valid || grant_i) begin
      head_d = next_q.valid ? next_q : incoming;
      next_d = '0;
    end else begin
      head_d = head_q;
      next_d = next_q.valid ? next_q : incoming;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      next_q       <= '0;
      free_slot_q  <= 1'b0;
      taken_slot_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      head_q  <= head_d;
      next_q  <= next_d;
      ready_q <= accept_en_i && !next_d.valid;
      if (accept) begin
        free_slot_q <= !free_slot_q;
      end
      if (grant_i) begin
        taken_slot_q <= head_q.slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      wdata_q[free_slot_q] <= req_wdata_i;
    end
  end

  // ===========================================================================
  // Aging
  // ===========================================================================

  // A head left waiting AGE_LIMIT cycles turns urgent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (!head_q.valid || grant_i) begin
      age_q <= '0;
    end else if (age_q != AGE_LIMIT) begin
      age_q <= age_q + 1'b1;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign req_ready_o   = ready_q;
  assign head_valid_o  = head_q.valid;
  assign head_op_o     = head_q.op;
  assign head_conn_o   = head_q.conn;
  assign head_urgent_o = (age_q == AGE_LIMIT);
  assign taken_wdata_o = wdata_q[taken_slot_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_grant_has_head, grant_i |-> head_q.valid, clk_i, rst_ni)
  `HRM_ASSERT(a_next_behind_head, next_q.valid |-> head_q.valid, clk_i, rst_ni)
  `HRM_ASSERT(a_full_not_ready, next_q.valid |-> !ready_q, clk_i, rst_ni)
  `HRM_ASSERT(a_slots_differ, next_q.valid |-> (next_q.slot != head_q.slot), clk_i, rst_ni)
  // A new request never lands in the slot of the head, which is read in the
  // cycle after its grant
  `HRM_ASSERT(a_free_slot, (accept && head_q.valid) |-> (head_q.slot != free_slot_q), clk_i, rst_ni)
  `HRM_ASSERT(a_head_waits, (head_q.valid && !grant_i) |=> (head_q.valid && $stable
                            ({head_q.op, head_q.conn, head_q.slot})), clk_i, rst_ni)

endmodule
