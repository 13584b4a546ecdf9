// =============================================================================
// hrm_timer_mgr_cmd.sv : timer command arbitration and expiry rounding
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_cmd
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024,
    parameter int unsigned OBJ_W    = $clog2(3 * NUM_CONN + POOL),
    parameter int unsigned NCMD     = 5
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        enable_i,
    input logic  [4:0] shift_i,
    input time_t       mask_i,

    // Commands: 0 ack_proc, 1 tgt_tl, 2 init_tl, 3 ack_gen, 4 tx_sched
    input  logic     [NCMD-1:0] tmr_valid_i,
    output logic     [NCMD-1:0] tmr_ready_o,
    input  tmr_cmd_t [NCMD-1:0] tmr_cmd_i,

    // One command at a time toward the wheel
    output logic                  cmd_valid_o,
    input  logic                  cmd_ready_i,
    output tmr_op_e               cmd_op_o,
    output tmr_kind_e             cmd_kind_o,
    output gen_t                  cmd_gen_o,
    output logic      [OBJ_W-1:0] cmd_obj_o,
    output time_t                 cmd_expiry_o,
    output logic      [     23:0] cmd_tick_o
);

  localparam int unsigned QUEUE_DEPTH = 5;
  localparam int unsigned HALF = TIME_W / 2;
  localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    tmr_op_e          op;
    tmr_kind_e        kind;
    gen_t             gen;
    logic [OBJ_W-1:0] obj;
    time_t            expiry;
  } rounded_t;

  typedef struct packed {
    rounded_t    cmd;
    logic [23:0] tick;
  } wheel_cmd_t;

  // Object numbering: RETX, RNR and ACK by connection, then descriptors
  function automatic logic [OBJ_W-1:0] object_base(tmr_kind_e kind);
    case (kind)
      TMR_RETX: object_base = '0;
      TMR_RNR: object_base = OBJ_W'(NUM_CONN);
      TMR_ACK: object_base = OBJ_W'(2 * NUM_CONN);
      TMR_TXN, TMR_REDELIVER, TMR_TGT: object_base = OBJ_W'(3 * NUM_CONN);
      default: object_base = OBJ_W'(3 * NUM_CONN);
    endcase
  endfunction

  logic       [  NCMD-1:0] grant;
  logic                    room;
  logic                    accept;
  logic       [QCNT_W-1:0] queue_count;
  logic       [QCNT_W-1:0] in_flight;
  tmr_cmd_t                picked;

  logic                    sel_valid_q;
  tmr_cmd_t                sel_q;
  logic                    half_valid_q;
  rounded_t                half_q;
  logic                    half_carry_q;
  logic       [  HALF-1:0] half_mask_q;
  logic       [    HALF:0] low_sum;
  logic       [  HALF-1:0] high_sum;
  logic                    round_valid_q;
  rounded_t                round_q;
  wheel_cmd_t              queue_in;
  wheel_cmd_t              queue_out;
  logic                    queue_ready;

  // ===========================================================================
  // Client arbitration
  // ===========================================================================

  // Credits cover the three stages ahead of the queue, so a grant never
  // waits on the wheel.
  assign in_flight = QCNT_W'(sel_valid_q) + QCNT_W'(half_valid_q) + QCNT_W'(round_valid_q);
  assign room      = enable_i && ((queue_count + in_flight) < QCNT_W'(QUEUE_DEPTH));

  hrm_rr_arb #(
      .N(NCMD)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (tmr_valid_i & {NCMD{room}}),
      .advance_i(accept),
      .grant_o  (grant)
  );

  assign accept      = |grant;
  assign tmr_ready_o = grant;

  always_comb begin
    picked = '0;
    for (int i = 0; i < NCMD; i++) begin
      if (grant[i]) begin
        picked = tmr_cmd_i[i];
      end
    end
  end

  // ===========================================================================
  // Object index and rounding
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q   <= 1'b0;
      half_valid_q  <= 1'b0;
      round_valid_q <= 1'b0;
    end else begin
      sel_valid_q   <= accept;
      half_valid_q  <= sel_valid_q;
      round_valid_q <= half_valid_q;
    end
  end

  // Expiry rounds up to a tick boundary, so an entry never fires early. The
  // sum is split in halves over two stages, low half first.
  assign low_sum  = ({1'b0, sel_q.expiry[HALF-1:0]} + {1'b0, mask_i[HALF-1:0]}) &
                    {1'b1, ~mask_i[HALF-1:0]};
  assign high_sum = (half_q.expiry[TIME_W-1:HALF] + half_mask_q + HALF'(half_carry_q)) &
                    ~half_mask_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      sel_q <= picked;
    end
    if (sel_valid_q) begin
      half_q.op     <= sel_q.op;
      half_q.kind   <= sel_q.kind;
      half_q.gen    <= sel_q.gen;
      half_q.obj    <= object_base(sel_q.kind) + OBJ_W'(sel_q.index);
      half_q.expiry <= {sel_q.expiry[TIME_W-1:HALF], low_sum[HALF-1:0]};
      half_carry_q  <= low_sum[HALF];
      half_mask_q   <= mask_i[TIME_W-1:HALF];
    end
    if (half_valid_q) begin
      round_q        <= half_q;
      round_q.expiry <= {high_sum, half_q.expiry[HALF-1:0]};
    end
  end

  // ===========================================================================
  // Queue toward the wheel
  // ===========================================================================

  assign queue_in = '{cmd: round_q, tick: 24'(round_q.expiry >> shift_i)};

  hrm_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(wheel_cmd_t))
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (round_valid_q),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  assign cmd_op_o     = queue_out.cmd.op;
  assign cmd_kind_o   = queue_out.cmd.kind;
  assign cmd_gen_o    = queue_out.cmd.gen;
  assign cmd_obj_o    = queue_out.cmd.obj;
  assign cmd_expiry_o = queue_out.cmd.expiry;
  assign cmd_tick_o   = queue_out.tick;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_queue_room, round_valid_q |-> queue_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_grant_one, $onehot0(grant), clk_i, rst_ni)
  `HRM_ASSERT(a_ready_init, (|tmr_ready_o) |-> enable_i, clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_op, sel_valid_q |-> (sel_q.op inside {TMR_ARM, TMR_CANCEL}), clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_kind, sel_valid_q |-> (sel_q.kind <= TMR_TGT), clk_i, rst_ni)
  `HRM_ASSERT(
      a_conn_index,
      (sel_valid_q && (sel_q.kind inside {TMR_RETX, TMR_RNR, TMR_ACK})) |-> (32'(sel_q.index) < NUM_CONN),
      clk_i, rst_ni)
  `HRM_ASSERT(
      a_desc_index,
      (sel_valid_q && (sel_q.kind inside {TMR_TXN, TMR_REDELIVER, TMR_TGT})) |-> (32'(sel_q.index) < POOL),
      clk_i, rst_ni)

`ifdef HRM_ASSERTIONS
  // The split sum equals the whole one
  time_t round_whole;
  assign round_whole = (sel_q.expiry + mask_i) & ~mask_i;

  `HRM_ASSERT(a_round_split, round_valid_q |-> (round_q.expiry == $past(round_whole, 2)), clk_i,
              rst_ni)
`endif

endmodule
