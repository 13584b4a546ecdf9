// =============================================================================
// hrm_timer_mgr_links.sv : timer entry and list-link RAMs
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_links
  import hrm_pkg::*;
  import hrm_timer_mgr_pkg::*;
#(
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned OBJ_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read at issue, data in the R stage for the object in R
    input logic             re_i,
    input logic [OBJ_W-1:0] raddr_i,
    input logic [OBJ_W-1:0] obj_i,

    // A move holds the R stage's data for a second cycle
    input logic hold_i,
    input logic held_i,

    output entry_t             data_o,
    output logic   [OBJ_W-1:0] next_o,
    output logic   [OBJ_W-1:0] prev_o,
    output logic   [OBJ_W-1:0] chain_o,

    // Writes of the W stage, one per RAM and cycle
    input logic               data_we_i,
    input logic   [OBJ_W-1:0] data_waddr_i,
    input entry_t             data_wdata_i,
    input logic               next_we_i,
    input logic   [OBJ_W-1:0] next_waddr_i,
    input logic   [OBJ_W-1:0] next_wdata_i,
    input logic               prev_we_i,
    input logic   [OBJ_W-1:0] prev_waddr_i,
    input logic   [OBJ_W-1:0] prev_wdata_i
);

  entry_t             ram_data;
  logic   [OBJ_W-1:0] ram_next;
  logic   [OBJ_W-1:0] ram_prev;

  // Writes of the last cycle, for the read made in that cycle
  logic               lw_data_we_q;
  logic   [OBJ_W-1:0] lw_data_addr_q;
  entry_t             lw_data_q;
  logic               lw_next_we_q;
  logic   [OBJ_W-1:0] lw_next_addr_q;
  logic   [OBJ_W-1:0] lw_next_q;
  logic               lw_prev_we_q;
  logic   [OBJ_W-1:0] lw_prev_addr_q;
  logic   [OBJ_W-1:0] lw_prev_q;

  // Data held through a move
  entry_t             hold_data_q;
  logic   [OBJ_W-1:0] hold_next_q;
  logic   [OBJ_W-1:0] hold_prev_q;

  // ===========================================================================
  // RAMs
  // ===========================================================================

  hrm_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH ($bits(entry_t)),
      .ADDR_W(OBJ_W)
  ) u_data_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(ram_data),
      .we_i   (data_we_i),
      .waddr_i(data_waddr_i),
      .wdata_i(data_wdata_i)
  );

  hrm_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (OBJ_W),
      .ADDR_W(OBJ_W)
  ) u_next_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(ram_next),
      .we_i   (next_we_i),
      .waddr_i(next_waddr_i),
      .wdata_i(next_wdata_i)
  );

  hrm_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (OBJ_W),
      .ADDR_W(OBJ_W)
  ) u_prev_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(ram_prev),
      .we_i   (prev_we_i),
      .waddr_i(prev_waddr_i),
      .wdata_i(prev_wdata_i)
  );

  // ===========================================================================
  // Forwarding
  // ===========================================================================

  // The RAMs return old data for a write of the read cycle, so every write
  // is kept one cycle and applied in R. No RAM read reaches the address of
  // a write this way.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_data_we_q <= 1'b0;
      lw_next_we_q <= 1'b0;
      lw_prev_we_q <= 1'b0;
    end else begin
      lw_data_we_q <= data_we_i;
      lw_next_we_q <= next_we_i;
      lw_prev_we_q <= prev_we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lw_data_addr_q <= data_waddr_i;
    lw_data_q      <= data_wdata_i;
    lw_next_addr_q <= next_waddr_i;
    lw_next_q      <= next_wdata_i;
    lw_prev_addr_q <= prev_waddr_i;
    lw_prev_q      <= prev_wdata_i;
  end

  // Read data, or the data held through a move, with the writes of the
  // read cycle and of this cycle applied in that order
  always_comb begin
    data_o = held_i ? hold_data_q : ram_data;
    next_o = held_i ? hold_next_q : ram_next;
    prev_o = held_i ? hold_prev_q : ram_prev;
    if (!held_i && lw_data_we_q && (lw_data_addr_q == obj_i)) data_o = lw_data_q;
    if (!held_i && lw_next_we_q && (lw_next_addr_q == obj_i)) next_o = lw_next_q;
    if (!held_i && lw_prev_we_q && (lw_prev_addr_q == obj_i)) prev_o = lw_prev_q;
    if (data_we_i && (data_waddr_i == obj_i)) data_o = data_wdata_i;
    if (next_we_i && (next_waddr_i == obj_i)) next_o = next_wdata_i;
    if (prev_we_i && (prev_waddr_i == obj_i)) prev_o = prev_wdata_i;
  end

  always_ff @(posedge clk_i) begin
    if (hold_i) begin
      hold_data_q <= data_o;
      hold_next_q <= next_o;
      hold_prev_q <= prev_o;
    end
  end

  // The next link of a pop in R comes straight from the RAM, without the
  // writes since its read. A write to that link is an append behind the pop,
  // either by a command on the list, which has blocked this pop's successor,
  // or by an expiry parked on it, which park pops wait for.
  assign chain_o = held_i ? hold_next_q : ram_next;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_no_read_at_hold, hold_i |-> !re_i, clk_i, rst_ni)
  `HRM_COVER(c_read_cycle_write, !held_i && lw_data_we_q && (lw_data_addr_q == obj_i), clk_i,
             rst_ni)

endmodule
