// =============================================================================
// hrm_timer_mgr_wheel.sv : three-level timer wheel on linked slot lists
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_wheel
  import hrm_pkg::*;
  import hrm_timer_mgr_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024,
    parameter int unsigned OBJ_W    = $clog2(3 * NUM_CONN + POOL)
) (
    input logic clk_i,
    input logic rst_ni,

    // Tick configuration, registered by the parent
    input logic  [4:0] shift_i,
    input time_t       tick_ns_i,
    input time_t       mask_i,
    input time_t       mask8_i,
    input time_t       mask16_i,
    input time_t       mask24_i,
    input time_t       tick_mask_i,
    input time_t       ts_lo_i,

    input  logic                  cmd_valid_i,
    output logic                  cmd_ready_o,
    input  tmr_op_e               cmd_op_i,
    input  tmr_kind_e             cmd_kind_i,
    input  gen_t                  cmd_gen_i,
    input  logic      [OBJ_W-1:0] cmd_obj_i,
    input  time_t                 cmd_expiry_i,
    input  logic      [     23:0] cmd_tick_i,

    // Expiries by owner: 0 ack_proc, 1 tgt_tl, 2 init_tl, 3 ack_gen
    output logic     [3:0] exp_valid_o,
    input  logic     [3:0] exp_ready_i,
    output tmr_exp_t [3:0] exp_o,

    output logic init_done_o,

    // Objects armed: linked in the wheel or parked for their owner
    output logic [15:0] armed_o
);

  localparam int unsigned NOBJ = 3 * NUM_CONN + POOL;
  localparam int unsigned CMD_RUN = 2;
  localparam int unsigned EXP_DEPTH = 2;
  localparam int unsigned EXP_CNT_W = $clog2(EXP_DEPTH + 1);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic             valid;
    logic [OBJ_W-1:0] obj;
  } link_t;


  // ===========================================================================
  // Signals
  // ===========================================================================

  // Time base
  time_t                                cur_ns_q;
  time_t                                cur_next_q;
  time_t                                cur_tick_q;
  phase_e                               phase_q;
  phase_e                               phase_d;
  logic      [      4:0]                cur_shift_q;
  time_t                                lag;
  logic                                 tick_ready;
  logic                                 realign;
  logic                                 realign_pending;
  logic                                 wheel_idle;
  logic                                 wrap_next;
  logic                                 next_al8;
  logic                                 next_al16;
  logic                                 advance;

  // Initialization
  logic                                 init_done_q;
  logic      [OBJ_W-1:0]                sweep_obj_q;

  // Slot heads and tails
  logic      [      2:0][          9:0] head_where;
  logic      [      2:0]                head_valid;
  logic      [      2:0][    OBJ_W-1:0] head_obj;
  logic      [      2:0][    OBJ_W-1:0] head_tail;
  logic      [      3:0]                park_valid;
  logic      [      3:0][    OBJ_W-1:0] park_head;
  logic      [      3:0][    OBJ_W-1:0] park_tail;
  logic                                 hwa_en;
  where_t                               hwa_where;
  link_t                                hwa_link;
  logic                                 hwa_tail_en;
  logic      [OBJ_W-1:0]                hwa_tail;
  logic                                 hwb_en;
  where_t                               hwb_where;
  logic                                 hwb_first;
  logic      [OBJ_W-1:0]                hwb_obj;

  // Entry and link RAMs
  logic                                 ram_re;
  logic      [OBJ_W-1:0]                ram_raddr;
  logic                                 data_we;
  logic      [OBJ_W-1:0]                data_waddr;
  entry_t                               data_wdata;
  logic                                 next_we;
  logic      [OBJ_W-1:0]                next_waddr;
  logic      [OBJ_W-1:0]                next_wdata;
  logic                                 prev_we;
  logic      [OBJ_W-1:0]                prev_waddr;
  logic      [OBJ_W-1:0]                prev_wdata;

  // Issue
  where_t                               ph_where;
  link_t                                ph_link;
  logic                                 ph_want;
  logic                                 ph_ok;
  wheel_op_e                            ph_op;
  logic                                 park_want;
  logic                                 park_ok;
  logic                                 park_take;
  where_t                               park_where;
  logic      [OBJ_W-1:0]                park_obj;
  logic                                 park_last;
  logic                                 wm_pop;
  logic                                 wm_cmd;
  logic                                 ph_busy;
  logic                                 cmd_new;
  logic                                 cmd_old;
  logic                                 park_touched;
  logic                                 limbo;
  logic                                 wheel_want;
  logic                                 wheel_ok;
  logic                                 cmd_ok;
  logic                                 hold;
  logic                                 grant_cmd;
  logic                                 grant_wheel;
  logic      [      1:0]                cmd_run_q;
  wheel_op_e                            iss_op;
  logic      [OBJ_W-1:0]                iss_obj;
  where_t                               iss_where;
  logic                                 iss_last;

  // R stage: the read data arrives and is registered with the writes made
  // since the read
  logic                                 r_valid_q;
  wheel_op_e                            r_op_q;
  logic      [OBJ_W-1:0]                r_obj_q;
  where_t                               r_where_q;
  logic                                 r_last_q;
  tmr_op_e                              r_cmd_op_q;
  tmr_kind_e                            r_kind_q;
  gen_t                                 r_gen_q;
  time_t                                r_expiry_q;
  logic      [     23:0]                r_tick_q;
  logic                                 r_held_q;
  entry_t                               r_data;
  logic      [OBJ_W-1:0]                r_next;
  logic      [OBJ_W-1:0]                r_prev;
  logic      [OBJ_W-1:0]                r_chain;
  logic                                 r_pop;
  logic                                 r_cas;
  logic                                 r_exp;

  // Main W stage: a command or a pop, two cycles after its read
  logic                                 wm_valid_q;
  wheel_op_e                            wm_op_q;
  logic                                 wm_move2_q;
  logic      [OBJ_W-1:0]                wm_obj_q;
  where_t                               wm_where_q;
  logic                                 wm_last_q;
  tmr_op_e                              wm_cmd_op_q;
  tmr_kind_e                            wm_kind_q;
  gen_t                                 wm_gen_q;
  time_t                                wm_expiry_q;
  logic      [     23:0]                wm_tick_q;
  time_t                                wm_delta_q;
  entry_t                               wm_data_q;
  logic      [OBJ_W-1:0]                wm_next_q;
  logic      [OBJ_W-1:0]                wm_prev_q;
  logic                                 pop_valid;
  logic                                 pop_done;
  logic                                 pop_drop;
  logic                                 wm_cas;
  logic                                 wm_exp;

  // Lists the command in W touched in the last cycle
  logic                                 lt_new_q;
  where_t                               lt_new_where_q;
  logic                                 lt_old_q;
  where_t                               lt_old_where_q;

  // Cascaded entry on its way back into the wheel
  logic                                 k1_valid_q;
  logic      [OBJ_W-1:0]                k1_obj_q;
  entry_t                               k1_entry_q;
  time_t                                k1_delta_q;
  logic      [     23:0]                k1_tick_q;
  logic                                 k1_load;
  time_t                                pop_delta;

  // W-stage actions
  where_t                               cmd_where;
  where_t                               old_where;
  link_t                                old_head;
  logic                                 old_is_head;
  logic                                 old_is_tail;
  logic                                 same_list;
  logic                                 move_start;
  where_t                               ins_place;
  logic                                 push_en;
  logic      [      1:0]                push_owner;
  tmr_exp_t                             push_exp;

  // Owner queues
  logic      [      3:0][EXP_CNT_W-1:0] exp_count;

  // ===========================================================================
  // Time base
  // ===========================================================================

  assign lag             = ts_lo_i - cur_ns_q;
  assign tick_ready      = !lag[TIME_W-1];
  assign wheel_idle      = !r_valid_q && !wm_valid_q && !k1_valid_q;
  assign realign_pending = (cur_shift_q != shift_i);
  assign realign         = !init_done_q || (realign_pending && wheel_idle);

  assign wrap_next       = (cur_tick_q == tick_mask_i);
  assign next_al8        = wrap_next || (cur_tick_q[7:0] == 8'hFF);
  assign next_al16       = wrap_next || (cur_tick_q[15:0] == 16'hFFFF);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_ns_q    <= '0;
      cur_next_q  <= '0;
      cur_tick_q  <= '0;
      cur_shift_q <= '0;
      phase_q     <= PH_L0;
    end else if (realign) begin
      cur_ns_q    <= ts_lo_i & ~mask_i;
      cur_next_q  <= (ts_lo_i & ~mask_i) + tick_ns_i;
      cur_tick_q  <= ts_lo_i >> shift_i;
      cur_shift_q <= shift_i;
      phase_q     <= PH_L0;
    end else if (advance) begin
      cur_ns_q   <= cur_next_q;
      cur_next_q <= cur_next_q + tick_ns_i;
      cur_tick_q <= (cur_tick_q + 32'd1) & tick_mask_i;
      phase_q    <= next_al16 ? PH_L2 : (next_al8 ? PH_L1 : PH_L0);
    end else begin
      phase_q <= phase_d;
    end
  end

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_obj_q <= '0;
    end else if (!init_done_q) begin
      sweep_obj_q <= sweep_obj_q + 1'b1;
      init_done_q <= (32'(sweep_obj_q) == NOBJ - 1);
    end
  end

  assign init_done_o   = init_done_q;

  // Armed objects: up at the arm of an idle object, down at its push to the
  // owner queue or its cancel
  logic [15:0] armed_q;
  logic arm_up, arm_down;

  assign arm_up = wm_cmd && !wm_move2_q && (wm_cmd_op_q == TMR_ARM) && !wm_data_q.armed;
  assign arm_down = push_en ||
      (wm_cmd && !wm_move2_q && (wm_cmd_op_q != TMR_ARM) && wm_data_q.armed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
    end else if (arm_up != arm_down) begin
      armed_q <= arm_up ? armed_q + 1'b1 : armed_q - 1'b1;
    end
  end

  assign armed_o = armed_q;

  // ===========================================================================
  // Slot heads and tails
  // ===========================================================================

  // Read ports: the phase list at issue, and the old and new lists in W
  assign head_where[0] = 10'(ph_where);
  assign head_where[1] = 10'(old_where);
  assign head_where[2] = 10'(ins_place);

  hrm_timer_mgr_heads #(
      .OBJ_W(OBJ_W)
  ) u_heads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_list_i   (head_where),
      .rd_valid_o  (head_valid),
      .rd_obj_o    (head_obj),
      .rd_tail_o   (head_tail),
      .park_valid_o(park_valid),
      .park_obj_o  (park_head),
      .park_tail_o (park_tail),
      .wa_en_i     (hwa_en),
      .wa_list_i   (hwa_where),
      .wa_valid_i  (hwa_link.valid),
      .wa_obj_i    (hwa_link.obj),
      .wa_tail_en_i(hwa_tail_en),
      .wa_tail_i   (hwa_tail),
      .wb_en_i     (hwb_en),
      .wb_list_i   (hwb_where),
      .wb_first_i  (hwb_first),
      .wb_obj_i    (hwb_obj)
  );

  // ===========================================================================
  // Entry and link RAMs
  // ===========================================================================

  hrm_timer_mgr_links #(
      .DEPTH(NOBJ),
      .OBJ_W(OBJ_W)
  ) u_links (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .re_i        (ram_re),
      .raddr_i     (ram_raddr),
      .obj_i       (r_obj_q),
      .hold_i      (move_start),
      .held_i      (r_held_q),
      .data_o      (r_data),
      .next_o      (r_next),
      .prev_o      (r_prev),
      .chain_o     (r_chain),
      .data_we_i   (data_we),
      .data_waddr_i(data_waddr),
      .data_wdata_i(data_wdata),
      .next_we_i   (next_we),
      .next_waddr_i(next_waddr),
      .next_wdata_i(next_wdata),
      .prev_we_i   (prev_we),
      .prev_waddr_i(prev_waddr),
      .prev_wdata_i(prev_wdata)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================

  // Serialization: an operation reads its object at issue, registers the
  // data in R and writes in W. R applies the writes of the read cycle and of
  // its own cycle, so W sees every earlier operation. Slot heads are read in
  // W. A pop issues on the head read at issue, or on the next link of a pop
  // of the same list still in R or W. A command in W blocks pops of the
  // lists it leaves or enters, but one in R cannot be seen yet, so a pop
  // that reaches W right behind a command on its list becomes a bubble and
  // its list waits a cycle. A cascaded entry is off every list from its pop
  // until its re-insert one cycle after W, so no command is in W then.
  // An append leaves the next link of the tail as it was, so each pop
  // carries a mark, taken at issue, of whether it takes the tail of its
  // list, and the pop behind it follows no link past the tail.

  always_comb begin
    if (phase_q == PH_L2) begin
      ph_where = '{lvl: 2'd2, slot: cur_tick_q[23:16]};
    end else if (phase_q == PH_L1) begin
      ph_where = '{lvl: 2'd1, slot: cur_tick_q[15:8]};
    end else begin
      ph_where = '{lvl: 2'd0, slot: cur_tick_q[7:0]};
    end
  end

  assign r_pop = r_valid_q && (r_op_q inside {OP_CAS, OP_EXP, OP_PARK});
  assign r_cas = r_valid_q && (r_op_q == OP_CAS);
  assign r_exp = r_valid_q && (r_op_q == OP_EXP);
  assign wm_pop = wm_valid_q && (wm_op_q inside {OP_CAS, OP_EXP, OP_PARK});
  assign wm_cmd = wm_valid_q && (wm_op_q == OP_CMD);
  assign wm_cas = wm_valid_q && (wm_op_q == OP_CAS);
  assign wm_exp = wm_valid_q && (wm_op_q == OP_EXP);
  assign limbo = r_cas || wm_cas || k1_valid_q;

  // A command in W may change the lists it leaves or enters, so a pop or a
  // tick advance on one of them waits a cycle. So does the list of a pop
  // dropped in W.
  assign cmd_new = wm_cmd && (wm_cmd_op_q == TMR_ARM);
  assign cmd_old = wm_cmd && wm_data_q.armed;
  assign pop_valid = !(lt_new_q && (lt_new_where_q == wm_where_q)) &&
                     !(lt_old_q && (lt_old_where_q == wm_where_q));
  assign pop_done = wm_pop && pop_valid;
  assign pop_drop = wm_pop && !pop_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lt_new_q <= 1'b0;
      lt_old_q <= 1'b0;
    end else begin
      lt_new_q <= cmd_new;
      lt_old_q <= cmd_old;
    end
  end

  always_ff @(posedge clk_i) begin
    lt_new_where_q <= cmd_where;
    lt_old_where_q <= old_where;
  end

  // Head of the phase list after the pops in flight
  always_comb begin
    ph_link = '{valid: head_valid[0], obj: head_obj[0]};
    if (on_list(ph_where, wm_pop, wm_where_q)) ph_link = '{valid: !wm_last_q, obj: wm_next_q};
    if (on_list(ph_where, r_pop, r_where_q)) ph_link = '{valid: !r_last_q, obj: r_chain};
    ph_busy = on_list(ph_where, cmd_new, cmd_where) || on_list(ph_where, cmd_old, old_where) ||
        on_list(ph_where, pop_drop, wm_where_q);
  end

  // Phase work of the current tick
  always_comb begin
    phase_d = phase_q;
    if (phase_q == PH_L0) begin
      ph_op   = OP_EXP;
      ph_want = tick_ready && ph_link.valid;
      ph_ok   = ph_want && !limbo && !ph_busy;
    end else begin
      ph_op   = OP_CAS;
      ph_want = ph_link.valid;
      ph_ok   = ph_link.valid && !ph_busy;
      if (!ph_link.valid && !ph_busy) begin
        phase_d = (phase_q == PH_L2) ? PH_L1 : PH_L0;
      end
    end
  end

  // Parked expiries, waiting for their owner, and the owner queues
  hrm_timer_mgr_owner #(
      .OBJ_W    (OBJ_W),
      .EXP_DEPTH(EXP_DEPTH)
  ) u_owner (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .park_valid_i(park_valid),
      .park_head_i (park_head),
      .park_tail_i (park_tail),
      .r_pop_i     (r_pop),
      .r_where_i   (r_where_q),
      .r_last_i    (r_last_q),
      .r_chain_i   (r_chain),
      .wm_pop_i    (wm_pop),
      .wm_where_i  (wm_where_q),
      .wm_last_i   (wm_last_q),
      .wm_next_i   (wm_next_q),
      .pop_drop_i  (pop_drop),
      .park_want_o (park_want),
      .park_take_i (park_take),
      .park_where_o(park_where),
      .park_obj_o  (park_obj),
      .park_last_o (park_last),
      .push_i      (push_en),
      .push_owner_i(push_owner),
      .push_exp_i  (push_exp),
      .count_o     (exp_count),
      .exp_valid_o (exp_valid_o),
      .exp_ready_i (exp_ready_i),
      .exp_o       (exp_o)
  );

  // An expiry in R or W may park on these lists and a cascade in R needs
  // W free at its re-insert, so park pops wait for both
  assign park_touched = on_list(
      park_where, cmd_new, cmd_where
  ) || on_list(
      park_where, cmd_old, old_where
  );
  assign park_ok = park_want && !r_exp && !wm_exp && !r_cas && !park_touched;

  // Commands take two issue slots for each of the wheel's when both have
  // work. A waiting command backs up the ACK generator and then admission,
  // while a late wheel pop only delays an expiry. A command behind a cascade
  // pop in R would be in W at its re-insert.
  assign wheel_want = park_want || ph_want;
  assign wheel_ok = park_ok || ph_ok;
  assign cmd_ok = cmd_valid_i && !r_cas;
  assign hold = !init_done_q || realign_pending || move_start;

  // An empty tick is passed without an issue slot, so the wheel catches up
  // one tick per cycle under any command load. A command measures its
  // expiry from the tick of its W cycle.
  assign advance = !hold && (phase_q == PH_L0) && tick_ready && !ph_link.valid && !limbo &&
                   !ph_busy;

  always_comb begin
    grant_cmd   = 1'b0;
    grant_wheel = 1'b0;
    iss_op      = OP_NONE;
    iss_obj     = cmd_obj_i;
    iss_where   = ph_where;
    iss_last    = (ph_link.obj == head_tail[0]);
    park_take   = 1'b0;

    if (!hold) begin
      if (cmd_valid_i && wheel_want) begin
        grant_cmd   = (cmd_run_q != 2'(CMD_RUN)) && cmd_ok;
        grant_wheel = (cmd_run_q == 2'(CMD_RUN)) && wheel_ok;
      end else begin
        grant_cmd   = cmd_ok;
        grant_wheel = wheel_ok;
      end
    end

    if (grant_cmd) begin
      iss_op = OP_CMD;
    end else if (grant_wheel) begin
      if (park_ok) begin
        iss_op    = OP_PARK;
        iss_obj   = park_obj;
        iss_where = park_where;
        iss_last  = park_last;
        park_take = 1'b1;
      end else begin
        iss_op  = ph_op;
        iss_obj = ph_link.obj;
      end
    end
  end

  assign cmd_ready_o = grant_cmd;
  assign ram_re      = (iss_op != OP_NONE);
  assign ram_raddr   = iss_obj;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_run_q <= '0;
    end else if (grant_wheel) begin
      cmd_run_q <= '0;
    end else if (grant_cmd && (cmd_run_q != 2'(CMD_RUN))) begin
      cmd_run_q <= cmd_run_q + 1'b1;
    end
  end

  // ===========================================================================
  // R stage
  // ===========================================================================

  // A move keeps W for a second cycle, and R waits with it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q  <= 1'b0;
      r_op_q     <= OP_NONE;
      r_held_q   <= 1'b0;
      wm_valid_q <= 1'b0;
      wm_op_q    <= OP_NONE;
      wm_move2_q <= 1'b0;
      k1_valid_q <= 1'b0;
    end else begin
      if (move_start) begin
        wm_move2_q <= 1'b1;
        r_held_q   <= r_valid_q;
      end else begin
        wm_valid_q <= r_valid_q;
        wm_op_q    <= r_op_q;
        wm_move2_q <= 1'b0;
        r_valid_q  <= (iss_op != OP_NONE);
        r_op_q     <= iss_op;
        r_held_q   <= 1'b0;
      end
      k1_valid_q <= k1_load;
    end
  end

  // A command measures its expiry from the tick that W will see
  always_ff @(posedge clk_i) begin
    if (!move_start) begin
      if (r_valid_q) begin
        wm_obj_q    <= r_obj_q;
        wm_where_q  <= r_where_q;
        wm_last_q   <= r_last_q;
        wm_cmd_op_q <= r_cmd_op_q;
        wm_kind_q   <= r_kind_q;
        wm_gen_q    <= r_gen_q;
        wm_expiry_q <= r_expiry_q;
        wm_tick_q   <= r_tick_q;
        wm_delta_q  <= advance ? (r_expiry_q - cur_next_q) : (r_expiry_q - cur_ns_q);
        wm_data_q   <= r_data;
        wm_next_q   <= r_next;
        wm_prev_q   <= r_prev;
      end
      if (iss_op != OP_NONE) begin
        r_obj_q    <= iss_obj;
        r_where_q  <= iss_where;
        r_last_q   <= iss_last;
        r_cmd_op_q <= cmd_op_i;
        r_kind_q   <= cmd_kind_i;
        r_gen_q    <= cmd_gen_i;
        r_expiry_q <= cmd_expiry_i;
        r_tick_q   <= cmd_tick_i;
      end
    end
    if (k1_load) begin
      k1_obj_q   <= wm_obj_q;
      k1_entry_q <= wm_data_q;
      k1_delta_q <= pop_delta;
      k1_tick_q  <= 24'(wm_data_q.expiry >> shift_i);
    end
  end

  assign pop_delta = wm_data_q.expiry - cur_ns_q;

  // ===========================================================================
  // W stage actions
  // ===========================================================================

  assign cmd_where = place_of(
      wm_delta_q, wm_tick_q, cur_tick_q[7:0], cur_tick_q[23:16], mask8_i, mask16_i, mask24_i
  );
  assign old_where = wm_data_q.place;
  assign old_head = link_t'{valid: head_valid[1], obj: head_obj[1]};
  assign old_is_head = old_head.valid && (old_head.obj == wm_obj_q);
  assign old_is_tail = old_head.valid && (head_tail[1] == wm_obj_q);
  assign same_list = wm_data_q.armed && (old_where == cmd_where);

  // A move unlinks in W and inserts in the cycle after, because each link
  // RAM takes one write per cycle. Nothing issues in between.
  assign move_start = wm_cmd && !wm_move2_q && (wm_cmd_op_q == TMR_ARM) && wm_data_q.armed &&
                      !same_list;

  hrm_timer_mgr_update #(
      .NUM_CONN (NUM_CONN),
      .OBJ_W    (OBJ_W),
      .EXP_DEPTH(EXP_DEPTH)
  ) u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_q),
      .sweep_obj_i     (sweep_obj_q),
      .tick_i          (cur_tick_q),
      .mask8_i         (mask8_i),
      .mask16_i        (mask16_i),
      .mask24_i        (mask24_i),
      .wm_valid_i      (wm_valid_q),
      .wm_op_i         (wm_op_q),
      .wm_move2_i      (wm_move2_q),
      .wm_obj_i        (wm_obj_q),
      .wm_where_i      (wm_where_q),
      .wm_cmd_op_i     (wm_cmd_op_q),
      .wm_kind_i       (wm_kind_q),
      .wm_gen_i        (wm_gen_q),
      .wm_expiry_i     (wm_expiry_q),
      .wm_data_i       (wm_data_q),
      .wm_next_i       (wm_next_q),
      .wm_prev_i       (wm_prev_q),
      .pop_valid_i     (pop_valid),
      .cmd_where_i     (cmd_where),
      .same_list_i     (same_list),
      .old_is_head_i   (old_is_head),
      .old_is_tail_i   (old_is_tail),
      .exp_count_i     (exp_count),
      .park_valid_i    (park_valid),
      .k1_valid_i      (k1_valid_q),
      .k1_obj_i        (k1_obj_q),
      .k1_entry_i      (k1_entry_q),
      .k1_delta_i      (k1_delta_q),
      .k1_tick_i       (k1_tick_q),
      .k1_load_o       (k1_load),
      .ins_place_o     (ins_place),
      .ins_head_valid_i(head_valid[2]),
      .ins_tail_i      (head_tail[2]),
      .push_o          (push_en),
      .push_owner_o    (push_owner),
      .push_exp_o      (push_exp),
      .hwa_en_o        (hwa_en),
      .hwa_where_o     (hwa_where),
      .hwa_link_o      (hwa_link),
      .hwa_tail_en_o   (hwa_tail_en),
      .hwa_tail_o      (hwa_tail),
      .hwb_en_o        (hwb_en),
      .hwb_where_o     (hwb_where),
      .hwb_first_o     (hwb_first),
      .hwb_obj_o       (hwb_obj),
      .data_we_o       (data_we),
      .data_waddr_o    (data_waddr),
      .data_wdata_o    (data_wdata),
      .next_we_o       (next_we),
      .next_waddr_o    (next_waddr),
      .next_wdata_o    (next_wdata),
      .prev_we_o       (prev_we),
      .prev_waddr_o    (prev_waddr),
      .prev_wdata_o    (prev_wdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  time_t tick_past;
  time_t ts_past;

  assign tick_past = cur_ns_q - wm_data_q.expiry;
  assign ts_past   = ts_lo_i - wm_data_q.expiry;

  // A pop that goes ahead takes the head of the list it names
  `HRM_ASSERT(a_pop_head,
              pop_done |-> (wm_data_q.armed && (old_where == wm_where_q) && old_is_head), clk_i,
              rst_ni)
  // The tail mark taken at issue still holds in W
  `HRM_ASSERT(a_pop_last, pop_done |-> (wm_last_q == old_is_tail), clk_i, rst_ni)
  // Never early: an expiry is at or before the tick and the timestamp
  `HRM_ASSERT(a_exp_not_early,
              (wm_exp && pop_valid) |-> (!tick_past[TIME_W-1] && !ts_past[TIME_W-1]), clk_i, rst_ni)
  // A cascade is never late
  `HRM_ASSERT(a_cascade_ahead, k1_load |-> !pop_delta[TIME_W-1], clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_not_limbo, grant_cmd |-> !r_cas, clk_i, rst_ni)
  `HRM_ASSERT(a_reinsert_alone, k1_valid_q |-> (!wm_valid_q || (wm_op_q == OP_CAS)), clk_i, rst_ni)
  `HRM_ASSERT(a_advance_empty, advance |-> (!ph_link.valid && !limbo && !ph_busy), clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_kind, wm_cmd |-> (wm_kind_q <= TMR_TGT), clk_i, rst_ni)
  `HRM_ASSERT(a_issue_one, !(grant_cmd && grant_wheel), clk_i, rst_ni)
  `HRM_ASSERT(a_ready_init, cmd_ready_o |-> init_done_q, clk_i, rst_ni)
  `HRM_ASSERT(a_move_no_issue, move_start |-> (iss_op == OP_NONE), clk_i, rst_ni)
  `HRM_ASSERT(a_armed_floor, arm_down && !arm_up |-> (armed_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_held_move, r_held_q |-> (wm_cmd && wm_move2_q), clk_i, rst_ni)

  `HRM_COVER(c_move, move_start, clk_i, rst_ni)
  `HRM_COVER(c_move_held, move_start && r_valid_q, clk_i, rst_ni)
  `HRM_COVER(c_cascade_l2, wm_cas && (wm_where_q.lvl == 2'd2), clk_i, rst_ni)
  `HRM_COVER(c_pop_bubble, wm_pop && !pop_valid, clk_i, rst_ni)
  `HRM_COVER(c_chain, ram_re && r_pop && (iss_obj == r_chain), clk_i, rst_ni)

endmodule
