// =============================================================================
// hrm_tgt_tl_tmo.sv : target timeout queue in presentation order
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_tmo
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter  int unsigned POOL  = 1024,
    localparam int unsigned PW    = $clog2(POOL),
    localparam int unsigned DEPTH = POOL
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // Match-word writes, mirrored into the live table
    input logic            wr_valid_i,
    input logic   [PW-1:0] wr_addr_i,
    input dword_t          wr_data_i,

    // A delivery reserves its entry and serial in the cycle of its
    // match-word write, and its timer starts when the pull is presented
    output logic           room_o,
    output logic           first_room_o,
    output logic           redlv_room_o,
    output tser_t          serial_o,
    input  logic           push_i,
    input  logic           redlv_i,
    input  logic  [PW-1:0] push_desc_i,
    input  logic           show_i,
    input  logic           show_redlv_i,

    // Head entry still at the ULP: its deadline has passed, or the queue
    // is full and it moves to the timer wheel
    output logic   op_valid_o,
    input  logic   op_ready_i,
    output tq_op_t op_o
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ENT_W = PW + TSER_W + TIME_W;
  localparam int unsigned FIRST_DEPTH = 4;
  localparam int unsigned REDLV_DEPTH = 8;

  // ===========================================================================
  // Live table: serial of the delivery each descriptor is in at the ULP
  // ===========================================================================

  logic          live_re;
  logic [PW-1:0] live_raddr;
  logic [TSER_W:0] live_rdata, live_wdata;

  assign live_wdata = {(wr_data_i.st == DS_AT_ULP) && !wr_data_i.spilled, wr_data_i.serial};

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(TSER_W + 1)
  ) u_live (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (live_re),
      .raddr_i(live_raddr),
      .rdata_o(live_rdata),
      .we_i   (wr_valid_i),
      .waddr_i(wr_addr_i),
      .wdata_i(live_wdata)
  );

  // ===========================================================================
  // Queue state
  // ===========================================================================

  logic [PW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CNT_W-1:0] count_q, ram_count_q;
  tser_t push_serial_q;
  logic ram_re, ram_pend_q, pf_ready, pf_valid, pf_pop;
  logic [ENT_W-1:0] ram_rdata, pf_data;
  logic  [   1:0] pf_level;
  logic           resolve;

  // ===========================================================================
  // Reservations waiting for presentation
  // ===========================================================================

  // First deliveries and re-deliveries are each presented in the order of
  // their reservations, but a re-delivery can pass first deliveries
  // reserved before it, so the two wait apart
  logic first_in, first_in_ready, first_valid, first_pop;
  logic redlv_in_ready, redlv_valid, redlv_pop;
  logic [PW-1:0] first_desc, redlv_desc;
  tser_t first_serial, redlv_serial;
  logic [$clog2(FIRST_DEPTH+1)-1:0] first_level;
  logic [$clog2(REDLV_DEPTH+1)-1:0] redlv_level;

  hrm_fifo #(
      .DEPTH(FIRST_DEPTH),
      .WIDTH(PW + TSER_W)
  ) u_first (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (first_in),
      .in_ready_o (first_in_ready),
      .in_data_i  ({push_desc_i, push_serial_q}),
      .out_valid_o(first_valid),
      .out_ready_i(first_pop),
      .out_data_o ({first_desc, first_serial}),
      .count_o    (first_level)
  );

  hrm_fifo #(
      .DEPTH(REDLV_DEPTH),
      .WIDTH(PW + TSER_W)
  ) u_redlv (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i && redlv_i),
      .in_ready_o (redlv_in_ready),
      .in_data_i  ({push_desc_i, push_serial_q}),
      .out_valid_o(redlv_valid),
      .out_ready_i(redlv_pop),
      .out_data_o ({redlv_desc, redlv_serial}),
      .count_o    (redlv_level)
  );

  // The first beat of a two-beat pull request can reach the port before
  // its delivery has written the match word. Its start time is kept until
  // the reservation comes, and no other pull is presented before that.
  logic show_first, owed_q, owed_take, direct;
  time_t owed_deadline_q;

  assign show_first = show_i && !show_redlv_i;
  assign first_pop  = show_first && first_valid;
  assign redlv_pop  = show_i && show_redlv_i;
  assign direct     = push_i && !redlv_i && show_first && !first_valid;
  assign owed_take  = push_i && !redlv_i && owed_q;
  assign first_in   = push_i && !redlv_i && !direct && !owed_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else if (owed_take) begin
      owed_q <= 1'b0;
    end else if (show_first && !first_valid && !direct) begin
      owed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (show_first && !first_valid) owed_deadline_q <= now_i + cfg_i.tgt_timeout_ns;
  end

  // ===========================================================================
  // Entries: descriptor, serial and deadline, in push order
  // ===========================================================================

  // The deadline is computed by the push and written a cycle later, so the
  // adder on the time input does not share a cycle with the macro
  logic           ent_push, push_q;
  logic  [PW-1:0] push_desc_q;
  tser_t          push_ser_q;
  time_t          push_deadline_q;

  assign ent_push = first_pop || redlv_pop || direct || owed_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= ent_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ent_push) begin
      push_desc_q     <= redlv_pop ? redlv_desc : first_pop ? first_desc : push_desc_i;
      push_ser_q      <= redlv_pop ? redlv_serial : first_pop ? first_serial : push_serial_q;
      push_deadline_q <= owed_take ? owed_deadline_q : now_i + cfg_i.tgt_timeout_ns;
    end
  end

  assign room_o       = (count_q < CNT_W'(DEPTH));
  assign first_room_o = first_in_ready;
  assign redlv_room_o = redlv_in_ready;
  assign serial_o     = push_serial_q;
  assign ram_re       = (ram_count_q != '0) && ((pf_level + {1'b0, ram_pend_q}) < 2'd2);

  hrm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENT_W)
  ) u_entries (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (push_q),
      .waddr_i(wr_ptr_q),
      .wdata_i({push_desc_q, push_ser_q, push_deadline_q})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q      <= '0;
      rd_ptr_q      <= '0;
      count_q       <= '0;
      ram_count_q   <= '0;
      ram_pend_q    <= 1'b0;
      push_serial_q <= '0;
    end else begin
      if (push_i) push_serial_q <= push_serial_q + 1'b1;
      if (push_q) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (ram_re) rd_ptr_q <= rd_ptr_q + 1'b1;
      count_q     <= count_q + CNT_W'(push_i) - CNT_W'(resolve);
      ram_count_q <= ram_count_q + CNT_W'(push_q) - CNT_W'(ram_re);
      ram_pend_q  <= ram_re;
    end
  end

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH(ENT_W)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ram_pend_q),
      .in_ready_o (pf_ready),
      .in_data_i  (ram_rdata),
      .out_valid_o(pf_valid),
      .out_ready_i(pf_pop),
      .out_data_o (pf_data),
      .count_o    (pf_level)
  );

  // ===========================================================================
  // Head check
  // ===========================================================================

  // The live table is read every cycle for the entry that will be at the
  // head in the next cycle, so the head always sees the table as written
  // up to the cycle before. An entry is pushed no earlier than its own
  // table write, so a head never reads a table older than its delivery.
  logic           head_valid_q;
  logic  [PW-1:0] head_desc_q;
  time_t          head_deadline_q;
  tser_t          head_serial_q;
  logic head_live, head_due_q, head_out, load, offer_q, spill_q;
  time_t late, due_deadline;

  // An offer stays up until taken, and the match checks it again
  assign head_live = live_rdata[TSER_W] && (live_rdata[TSER_W-1:0] == head_serial_q);

  // The deadline is compared with the time of the cycle before, so the
  // time input ends in a flop and a timeout may come one cycle late
  assign due_deadline = load ? pf_data[TIME_W-1:0] : head_deadline_q;
  assign late = now_i - due_deadline;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_due_q <= 1'b0;
    end else begin
      head_due_q <= !late[TIME_W-1];
    end
  end

  assign head_out  = head_valid_q &&
                     (offer_q || (head_live && (head_due_q || (count_q == CNT_W'(DEPTH)))));

  assign op_valid_o = head_out;
  assign op_o.desc = desc_t'(head_desc_q);
  assign op_o.serial = head_serial_q;
  // A full queue always moves its head to the wheel, even when it is due,
  // because a delivery waiting for room may hold the match's job queue
  assign op_o.spill = offer_q ? spill_q : (!head_due_q || (count_q == CNT_W'(DEPTH)));
  assign op_o.deadline = head_deadline_q;

  assign resolve = head_valid_q && (head_out ? op_ready_i : !head_live);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
      spill_q <= 1'b0;
    end else begin
      offer_q <= head_out && !op_ready_i;
      spill_q <= op_o.spill;
    end
  end
  assign load       = pf_valid && (!head_valid_q || resolve);
  assign pf_pop     = load;
  assign live_re    = load || head_valid_q;
  assign live_raddr = load ? pf_data[ENT_W-1-:PW] : head_desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
    end else begin
      if (load) begin
        head_valid_q <= 1'b1;
      end else if (resolve) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      head_desc_q     <= pf_data[ENT_W-1-:PW];
      head_serial_q   <= pf_data[TIME_W+:TSER_W];
      head_deadline_q <= pf_data[TIME_W-1:0];
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_push_room, push_i |-> room_o, clk_i, rst_ni)
  `HRM_ASSERT(a_first_room, first_in |-> first_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_redlv_room, (push_i && redlv_i) |-> redlv_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_redlv_waiting, redlv_pop |-> redlv_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_owed_alone, owed_q |-> !show_i, clk_i, rst_ni)
  `HRM_ASSERT(a_owed_first, show_first && !first_valid && !direct |-> !owed_q, clk_i, rst_ni)
  `HRM_ASSERT(a_prefetch_room, ram_pend_q |-> pf_ready, clk_i, rst_ni)
  `HRM_ASSERT(
      a_count,
      32'(count_q) == 32'(first_level) + 32'(redlv_level) + 32'(ram_count_q) + 32'(push_q) +
          32'(ram_pend_q) + 32'(pf_level) + 32'(head_valid_q),
      clk_i, rst_ni)
  `HRM_ASSERT(a_depth_fits_serial, DEPTH < (2 ** TSER_W), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_op, op_valid_o, op_ready_i, op_o, clk_i, rst_ni)

endmodule
