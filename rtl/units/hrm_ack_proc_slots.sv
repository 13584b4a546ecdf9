// =============================================================================
// hrm_ack_proc_slots.sv : RNR slot RAM and its clearing sweep
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_slots
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    localparam int unsigned IDX_W    = (NUM_CONN > 1) ? $clog2(NUM_CONN) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Slots of one connection
    input  logic                                   re_i,
    input  logic                                   we_i,
    input  logic  [                     IDX_W-1:0] conn_i,
    input  slot_t [                   NUM_WIN-1:0] slots_i,
    input  logic                                   us_seen_i,
    input  time_t                                  us_last_i,
    output logic  [NUM_WIN*$bits(slot_t)+TIME_W:0] rdata_o,
    output logic                                   sweep_o,

    // Kept packets for the release path
    output logic                kept_we_o,
    output logic  [  IDX_W-1:0] kept_waddr_o,
    output kept_t [NUM_WIN-1:0] kept_wdata_o,

    // Slots that are not empty, over all connections
    output logic [15:0] rnr_used_o
);

  // ===========================================================================
  // Sweep after reset
  // ===========================================================================

  logic             sweep_q;
  logic [IDX_W-1:0] sweep_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == IDX_W'(NUM_CONN - 1)) sweep_q <= 1'b0;
    end
  end

  assign sweep_o = sweep_q;

  // ===========================================================================
  // Slot RAM
  // ===========================================================================

  logic             slot_we;
  logic [IDX_W-1:0] slot_waddr;

  assign slot_we    = sweep_q || we_i;
  assign slot_waddr = sweep_q ? sweep_addr_q : conn_i;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(NUM_WIN * $bits(slot_t) + TIME_W + 1)
  ) u_slot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(conn_i),
      .rdata_o(rdata_o),
      .we_i   (slot_we),
      .waddr_i(slot_waddr),
      .wdata_i(sweep_q ? '0 : {slots_i, us_seen_i, us_last_i})
  );

  // ===========================================================================
  // Kept packets
  // ===========================================================================

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      kept_wdata_o[w].waiting = !sweep_q && (slots_i[w].state == SLOT_WAITING);
      kept_wdata_o[w].psn     = sweep_q ? '0 : slots_i[w].psn;
    end
  end

  assign kept_we_o    = slot_we;
  assign kept_waddr_o = slot_waddr;

  // ===========================================================================
  // Slots in use
  // ===========================================================================

  // The slots a job finds in use at its dispatch read are replaced in the
  // count by those of its write-back
  function automatic logic [1:0] slots_used(slot_t [NUM_WIN-1:0] slot);
    slots_used = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      slots_used = slots_used + 2'(slot[w].state != SLOT_EMPTY);
    end
  endfunction

  slot_t [NUM_WIN-1:0] slot_read;
  logic slot_read_q;
  logic [1:0] slot_old_q, slot_old;
  logic [15:0] rnr_used_q;

  assign slot_read = rdata_o[TIME_W+1+:NUM_WIN*$bits(slot_t)];
  assign slot_old  = slot_read_q ? slots_used(slot_read) : slot_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_read_q <= 1'b0;
      slot_old_q  <= '0;
      rnr_used_q  <= '0;
    end else begin
      slot_read_q <= re_i;
      slot_old_q  <= slot_old;
      if (we_i) rnr_used_q <= rnr_used_q - 16'(slot_old) + 16'(slots_used(slots_i));
    end
  end

  assign rnr_used_o = rnr_used_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_no_access_in_sweep, sweep_q |-> !re_i && !we_i, clk_i, rst_ni)
  `HRM_ASSERT(a_sweep_addr, sweep_q |-> (32'(sweep_addr_q) < NUM_CONN), clk_i, rst_ni)

endmodule
