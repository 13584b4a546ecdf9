// =============================================================================
// hrm_timer_mgr_wheel.sv : three-level timer wheel on linked slot lists
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_wheel
  import hrm_pkg::*;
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

    output logic init_done_o
);

  localparam int unsigned NOBJ = 3 * NUM_CONN + POOL;
  localparam int unsigned EXP_DEPTH = 2;
  localparam int unsigned EXP_CNT_W = $clog2(EXP_DEPTH + 1);
  localparam logic [1:0] LVL_PARK = 2'd3;

  // ===========================================================================
  // Types
  // ===========================================================================

  // Level 3 holds the parked lists, one per owner, in slots 0 to 3
  typedef struct packed {
    logic [1:0] lvl;
    logic [7:0] slot;
  } where_t;

  typedef struct packed {
    logic      armed;
    tmr_kind_e kind;
    gen_t      gen;
    time_t     expiry;
    where_t    place;
  } entry_t;

  typedef struct packed {
    logic             valid;
    logic [OBJ_W-1:0] obj;
  } link_t;

  typedef enum logic [2:0] {
    OP_NONE = 3'd0,
    OP_CMD  = 3'd1,
    OP_CAS  = 3'd2,
    OP_EXP  = 3'd3,
    OP_PARK = 3'd4
  } wheel_op_e;

  typedef enum logic [1:0] {
    PH_L0 = 2'd0,
    PH_L1 = 2'd1,
    PH_L2 = 2'd2
  } phase_e;

  // ===========================================================================
  // Functions
  // ===========================================================================

  // Level and slot for an expiry d ns after the current tick. Past entries
  // go to the current slot, and those beyond the wheel to the last level-2
  // slot, which re-files them when it cascades.
  function automatic where_t place_of(time_t d, logic [23:0] tick, logic [7:0] cur0,
                                      logic [7:0] cur2, time_t m8, time_t m16, time_t m24);
    where_t w;
    if (d[TIME_W-1]) begin
      w = '{lvl: 2'd0, slot: cur0};
    end else if ((d & ~m8) == '0) begin
      w = '{lvl: 2'd0, slot: tick[7:0]};
    end else if ((d & ~m16) == '0) begin
      w = '{lvl: 2'd1, slot: tick[15:8]};
    end else if ((d & ~m24) == '0) begin
      w = '{lvl: 2'd2, slot: tick[23:16]};
    end else begin
      w = '{lvl: 2'd2, slot: cur2 - 8'd1};
    end
    return w;
  endfunction

  function automatic logic [1:0] owner_of(tmr_kind_e kind);
    case (kind)
      TMR_RETX, TMR_RNR:      owner_of = 2'd0;
      TMR_REDELIVER, TMR_TGT: owner_of = 2'd1;
      TMR_TXN:                owner_of = 2'd2;
      TMR_ACK:                owner_of = 2'd3;
      default:                owner_of = 2'd3;
    endcase
  endfunction

  function automatic logic on_list(where_t w, logic valid, where_t list);
    return valid && (list == w);
  endfunction

  function automatic logic [OBJ_W-1:0] object_base(tmr_kind_e kind);
    case (kind)
      TMR_RETX: object_base = '0;
      TMR_RNR: object_base = OBJ_W'(NUM_CONN);
      TMR_ACK: object_base = OBJ_W'(2 * NUM_CONN);
      TMR_TXN, TMR_REDELIVER, TMR_TGT: object_base = OBJ_W'(3 * NUM_CONN);
      default: object_base = OBJ_W'(3 * NUM_CONN);
    endcase
  endfunction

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

  // Slot heads
  logic      [      2:0][          9:0] head_where;
  logic      [      2:0]                head_valid;
  logic      [      2:0][    OBJ_W-1:0] head_obj;
  logic      [      3:0]                park_valid;
  logic      [      3:0][    OBJ_W-1:0] park_head;
  logic                                 hwa_en;
  where_t                               hwa_where;
  link_t                                hwa_link;
  logic                                 hwb_en;
  where_t                               hwb_where;
  logic      [OBJ_W-1:0]                hwb_obj;

  // RAMs
  logic                                 ram_re;
  logic      [OBJ_W-1:0]                ram_raddr;
  entry_t                               ram_data;
  link_t                                ram_next;
  logic      [OBJ_W-1:0]                ram_prev;
  logic                                 data_we;
  logic      [OBJ_W-1:0]                data_waddr;
  entry_t                               data_wdata;
  logic                                 next_we;
  logic      [OBJ_W-1:0]                next_waddr;
  link_t                                next_wdata;
  logic                                 prev_we;
  logic      [OBJ_W-1:0]                prev_waddr;
  logic      [OBJ_W-1:0]                prev_wdata;

  // Writes of the last cycle, for the read made in that cycle
  logic                                 lw_data_we_q;
  logic      [OBJ_W-1:0]                lw_data_addr_q;
  entry_t                               lw_data_q;
  logic                                 lw_next_we_q;
  logic      [OBJ_W-1:0]                lw_next_addr_q;
  link_t                                lw_next_q;
  logic                                 lw_prev_we_q;
  logic      [OBJ_W-1:0]                lw_prev_addr_q;
  logic      [OBJ_W-1:0]                lw_prev_q;

  // Issue
  where_t                               ph_where;
  link_t                                ph_link;
  logic                                 ph_want;
  logic                                 ph_ok;
  wheel_op_e                            ph_op;
  link_t     [      3:0]                park_link;
  logic      [      3:0]                park_req;
  logic      [      3:0]                park_grant;
  logic                                 park_ok;
  logic                                 park_take;
  where_t                               park_where;
  logic      [OBJ_W-1:0]                park_obj;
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
  logic                                 turn_q;
  wheel_op_e                            iss_op;
  logic      [OBJ_W-1:0]                iss_obj;
  where_t                               iss_where;

  // R stage: the read data arrives and is registered with the writes made
  // since the read
  logic                                 r_valid_q;
  wheel_op_e                            r_op_q;
  logic      [OBJ_W-1:0]                r_obj_q;
  where_t                               r_where_q;
  tmr_op_e                              r_cmd_op_q;
  tmr_kind_e                            r_kind_q;
  gen_t                                 r_gen_q;
  time_t                                r_expiry_q;
  logic      [     23:0]                r_tick_q;
  logic                                 r_held_q;
  entry_t                               r_hold_data_q;
  link_t                                r_hold_next_q;
  logic      [OBJ_W-1:0]                r_hold_prev_q;
  entry_t                               r_data;
  link_t                                r_next;
  logic      [OBJ_W-1:0]                r_prev;
  link_t                                r_chain;
  logic                                 r_pop;
  logic                                 r_cas;
  logic                                 r_exp;

  // Main W stage: a command or a pop, two cycles after its read
  logic                                 wm_valid_q;
  wheel_op_e                            wm_op_q;
  logic                                 wm_move2_q;
  logic      [OBJ_W-1:0]                wm_obj_q;
  where_t                               wm_where_q;
  tmr_op_e                              wm_cmd_op_q;
  tmr_kind_e                            wm_kind_q;
  gen_t                                 wm_gen_q;
  time_t                                wm_expiry_q;
  logic      [     23:0]                wm_tick_q;
  time_t                                wm_delta_q;
  entry_t                               wm_data_q;
  link_t                                wm_next_q;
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
  logic                                 same_list;
  logic                                 move_start;
  logic                                 ins_en;
  logic      [OBJ_W-1:0]                ins_obj;
  entry_t                               ins_entry;
  link_t                                ins_head;
  logic                                 unl_en;
  logic                                 unl_is_head;
  where_t                               unl_where;
  logic                                 pop_en;
  logic                                 dwr_en;
  entry_t                               dwr_entry;
  logic                                 push_en;
  logic      [      1:0]                push_owner;
  tmr_exp_t                             push_exp;
  logic      [      1:0]                exp_owner;
  logic      [OBJ_W-1:0]                exp_index;

  // Owner queues
  logic      [      3:0]                exp_in_ready;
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

  // ===========================================================================
  // Slot heads
  // ===========================================================================

  // Read ports: the phase list at issue, and the old and new lists in W
  assign head_where[0] = 10'(ph_where);
  assign head_where[1] = 10'(old_where);
  assign head_where[2] = 10'(ins_entry.place);

  hrm_timer_mgr_heads #(
      .OBJ_W(OBJ_W)
  ) u_heads (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_list_i   (head_where),
      .rd_valid_o  (head_valid),
      .rd_obj_o    (head_obj),
      .park_valid_o(park_valid),
      .park_obj_o  (park_head),
      .wa_en_i     (hwa_en),
      .wa_list_i   (hwa_where),
      .wa_valid_i  (hwa_link.valid),
      .wa_obj_i    (hwa_link.obj),
      .wb_en_i     (hwb_en),
      .wb_list_i   (hwb_where),
      .wb_obj_i    (hwb_obj)
  );

  // ===========================================================================
  // Entry, next and previous RAMs
  // ===========================================================================

  hrm_ram_1r1w #(
      .DEPTH (NOBJ),
      .WIDTH ($bits(entry_t)),
      .ADDR_W(OBJ_W)
  ) u_data_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_data),
      .we_i   (data_we),
      .waddr_i(data_waddr),
      .wdata_i(data_wdata)
  );

  hrm_ram_1r1w #(
      .DEPTH (NOBJ),
      .WIDTH ($bits(link_t)),
      .ADDR_W(OBJ_W)
  ) u_next_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_next),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(next_wdata)
  );

  hrm_ram_1r1w #(
      .DEPTH (NOBJ),
      .WIDTH (OBJ_W),
      .ADDR_W(OBJ_W)
  ) u_prev_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_prev),
      .we_i   (prev_we),
      .waddr_i(prev_waddr),
      .wdata_i(prev_wdata)
  );

  // The RAMs return old data for a write of the read cycle, so every write
  // is kept one cycle and applied in R. No RAM read reaches the address of
  // a write this way.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lw_data_we_q <= 1'b0;
      lw_next_we_q <= 1'b0;
      lw_prev_we_q <= 1'b0;
    end else begin
      lw_data_we_q <= data_we;
      lw_next_we_q <= next_we;
      lw_prev_we_q <= prev_we;
    end
  end

  always_ff @(posedge clk_i) begin
    lw_data_addr_q <= data_waddr;
    lw_data_q      <= data_wdata;
    lw_next_addr_q <= next_waddr;
    lw_next_q      <= next_wdata;
    lw_prev_addr_q <= prev_waddr;
    lw_prev_q      <= prev_wdata;
  end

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

  // The next link of a pop in R comes straight from the RAM, without the
  // writes since its read. A write to that link comes from a command on the
  // list, which has blocked this pop's successor.
  assign r_chain = r_held_q ? r_hold_next_q : ram_next;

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
    if (on_list(ph_where, wm_pop, wm_where_q)) ph_link = wm_next_q;
    if (on_list(ph_where, r_pop, r_where_q)) ph_link = r_chain;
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

  // Parked expiries, waiting for their owner. A park pop in R or W takes a
  // place in its owner queue ahead of time.
  always_comb begin
    for (int unsigned o = 0; o < 4; o++) begin
      logic   [EXP_CNT_W-1:0] used;
      where_t                 list;
      list         = '{lvl: LVL_PARK, slot: 8'(o)};
      park_link[o] = '{valid: park_valid[o], obj: park_head[o]};
      if (on_list(list, wm_pop, wm_where_q)) park_link[o] = wm_next_q;
      if (on_list(list, r_pop, r_where_q)) park_link[o] = r_chain;
      used = exp_count[o] + EXP_CNT_W'(on_list(list, wm_pop, wm_where_q)) +
          EXP_CNT_W'(on_list(list, r_pop, r_where_q));
      park_req[o] = park_link[o].valid && (used < EXP_CNT_W'(EXP_DEPTH)) &&
          !on_list(list, pop_drop, wm_where_q);
    end
  end

  hrm_rr_arb #(
      .N(4)
  ) u_park_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (park_req),
      .advance_i(park_take),
      .grant_o  (park_grant)
  );

  always_comb begin
    park_where = '{lvl: LVL_PARK, slot: '0};
    park_obj   = '0;
    for (int unsigned o = 0; o < 4; o++) begin
      if (park_grant[o]) begin
        park_where.slot = 8'(o);
        park_obj        = park_link[o].obj;
      end
    end
  end

  // An expiry in R or W may park on these lists and a cascade in R needs
  // W free at its re-insert, so park pops wait for both
  assign park_touched = on_list(
      park_where, cmd_new, cmd_where
  ) || on_list(
      park_where, cmd_old, old_where
  );
  assign park_ok = (|park_req) && !r_exp && !wm_exp && !r_cas && !park_touched;

  // Commands and the wheel take turns when both have work. A command behind
  // a cascade pop in R would be in W at its re-insert.
  assign wheel_want = (|park_req) || ph_want;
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
    park_take   = 1'b0;

    if (!hold) begin
      if (cmd_valid_i && wheel_want) begin
        grant_cmd   = turn_q && cmd_ok;
        grant_wheel = !turn_q && wheel_ok;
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
      turn_q <= 1'b0;
    end else if (grant_cmd) begin
      turn_q <= 1'b0;
    end else if (grant_wheel) begin
      turn_q <= 1'b1;
    end
  end

  // ===========================================================================
  // R stage
  // ===========================================================================

  // Read data, or the data held through a move in W, with the writes of
  // the read cycle and of this cycle applied in that order
  always_comb begin
    r_data = r_held_q ? r_hold_data_q : ram_data;
    r_next = r_held_q ? r_hold_next_q : ram_next;
    r_prev = r_held_q ? r_hold_prev_q : ram_prev;
    if (!r_held_q && lw_data_we_q && (lw_data_addr_q == r_obj_q)) r_data = lw_data_q;
    if (!r_held_q && lw_next_we_q && (lw_next_addr_q == r_obj_q)) r_next = lw_next_q;
    if (!r_held_q && lw_prev_we_q && (lw_prev_addr_q == r_obj_q)) r_prev = lw_prev_q;
    if (data_we && (data_waddr == r_obj_q)) r_data = data_wdata;
    if (next_we && (next_waddr == r_obj_q)) r_next = next_wdata;
    if (prev_we && (prev_waddr == r_obj_q)) r_prev = prev_wdata;
  end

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
    if (move_start) begin
      r_hold_data_q <= r_data;
      r_hold_next_q <= r_next;
      r_hold_prev_q <= r_prev;
    end else begin
      if (r_valid_q) begin
        wm_obj_q    <= r_obj_q;
        wm_where_q  <= r_where_q;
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
  assign same_list = wm_data_q.armed && (old_where == cmd_where);
  assign exp_owner = owner_of(wm_data_q.kind);
  assign exp_index = wm_obj_q - object_base(wm_data_q.kind);

  // A move unlinks in W and inserts in the cycle after, because each link
  // RAM takes one write per cycle. Nothing issues in between.
  assign move_start = wm_cmd && !wm_move2_q && (wm_cmd_op_q == TMR_ARM) && wm_data_q.armed &&
                      !same_list;

  always_comb begin
    ins_en      = 1'b0;
    ins_obj     = wm_obj_q;
    ins_entry   = '0;
    unl_en      = 1'b0;
    unl_where   = old_where;
    unl_is_head = old_is_head;
    pop_en      = 1'b0;
    dwr_en      = 1'b0;
    dwr_entry   = wm_data_q;
    push_en     = 1'b0;
    push_owner  = exp_owner;
    k1_load     = 1'b0;

    // Re-insert of a cascaded entry
    if (k1_valid_q) begin
      ins_en = 1'b1;
      ins_obj = k1_obj_q;
      ins_entry = k1_entry_q;
      ins_entry.place = place_of(k1_delta_q, k1_tick_q, cur_tick_q[7:0], cur_tick_q[23:16], mask8_i,
                                 mask16_i, mask24_i);
    end

    if (wm_valid_q) begin
      case (wm_op_q)
        OP_CAS: begin
          pop_en  = pop_valid;
          k1_load = pop_valid;
        end
        OP_EXP: begin
          pop_en = pop_valid;
          if (pop_valid && (exp_count[exp_owner] < EXP_CNT_W'(EXP_DEPTH))) begin
            push_en         = 1'b1;
            dwr_en          = 1'b1;
            dwr_entry.armed = 1'b0;
          end else if (pop_valid) begin
            // Owner queue full: park the entry on its owner's list
            ins_en          = 1'b1;
            ins_entry       = wm_data_q;
            ins_entry.place = '{lvl: LVL_PARK, slot: 8'(exp_owner)};
          end
        end
        OP_PARK: begin
          pop_en          = pop_valid;
          push_en         = pop_valid;
          push_owner      = wm_where_q.slot[1:0];
          dwr_en          = pop_valid;
          dwr_entry.armed = 1'b0;
        end
        OP_CMD: begin
          ins_entry = '{
              armed: 1'b1,
              kind: wm_kind_q,
              gen: wm_gen_q,
              expiry: wm_expiry_q,
              place: cmd_where
          };
          if (wm_move2_q) begin
            ins_en = 1'b1;
          end else if (wm_cmd_op_q == TMR_ARM) begin
            if (!wm_data_q.armed) begin
              ins_en = 1'b1;
            end else if (same_list) begin
              dwr_en    = 1'b1;
              dwr_entry = ins_entry;
            end else begin
              unl_en = 1'b1;
            end
          end else if (wm_data_q.armed) begin
            unl_en          = 1'b1;
            dwr_en          = 1'b1;
            dwr_entry.armed = 1'b0;
          end
        end
        OP_NONE: ;
        default: ;
      endcase
    end
  end

  assign ins_head = link_t'{valid: head_valid[2], obj: head_obj[2]};

  assign push_exp = '{kind: wm_data_q.kind, index: CONN_W'(exp_index), gen: wm_data_q.gen};

  // Head writes
  always_comb begin
    hwa_en    = 1'b0;
    hwa_where = wm_where_q;
    hwa_link  = wm_next_q;
    if (pop_en) begin
      hwa_en = 1'b1;
    end else if (unl_en && unl_is_head) begin
      hwa_en    = 1'b1;
      hwa_where = unl_where;
    end
    hwb_en    = ins_en;
    hwb_where = ins_entry.place;
    hwb_obj   = ins_obj;
  end

  // Link writes
  always_comb begin
    next_we    = 1'b0;
    next_waddr = ins_obj;
    next_wdata = ins_head;
    prev_we    = 1'b0;
    prev_waddr = ins_head.obj;
    prev_wdata = ins_obj;
    if (ins_en) begin
      next_we = 1'b1;
      prev_we = ins_head.valid;
    end else if (unl_en && !unl_is_head) begin
      next_we    = 1'b1;
      next_waddr = wm_prev_q;
      next_wdata = wm_next_q;
      prev_we    = wm_next_q.valid;
      prev_waddr = wm_next_q.obj;
      prev_wdata = wm_prev_q;
    end
  end

  // Entry writes
  always_comb begin
    data_we    = 1'b0;
    data_waddr = ins_obj;
    data_wdata = ins_entry;
    if (!init_done_q) begin
      data_we    = 1'b1;
      data_waddr = sweep_obj_q;
      data_wdata = '0;
    end else if (ins_en) begin
      data_we = 1'b1;
    end else if (dwr_en) begin
      data_we    = 1'b1;
      data_waddr = wm_obj_q;
      data_wdata = dwr_entry;
    end
  end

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
        .in_valid_i (push_en && (push_owner == OWNER)),
        .in_ready_o (exp_in_ready[o]),
        .in_data_i  (push_exp),
        .out_valid_o(exp_valid_o[o]),
        .out_ready_i(exp_ready_i[o]),
        .out_data_o (exp_o[o]),
        .count_o    (exp_count[o])
    );

    `HRM_ASSERT_HANDSHAKE(a_exp, exp_valid_o[o], exp_ready_i[o], exp_o[o], clk_i, rst_ni)
    `HRM_ASSERT(a_exp_owner, exp_valid_o[o] |-> (owner_of(exp_o[o].kind) == OWNER), clk_i, rst_ni)
    `HRM_ASSERT(a_exp_room, (push_en && (push_owner == OWNER)) |-> exp_in_ready[o], clk_i, rst_ni)
  end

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
  // Never early: an expiry is at or before the tick and the timestamp
  `HRM_ASSERT(a_exp_not_early,
              (wm_exp && pop_valid) |-> (!tick_past[TIME_W-1] && !ts_past[TIME_W-1]), clk_i, rst_ni)
  // A cascade is never late
  `HRM_ASSERT(a_cascade_ahead, k1_load |-> !pop_delta[TIME_W-1], clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_not_limbo, grant_cmd |-> !r_cas, clk_i, rst_ni)
  `HRM_ASSERT(a_reinsert_alone, k1_valid_q |-> (!wm_valid_q || (wm_op_q == OP_CAS)), clk_i, rst_ni)
  `HRM_ASSERT(a_advance_empty, advance |-> (!ph_link.valid && !limbo && !ph_busy), clk_i, rst_ni)
  `HRM_ASSERT(a_write_exclusive, !(ins_en && (unl_en || dwr_en)), clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_kind, wm_cmd |-> (wm_kind_q <= TMR_TGT), clk_i, rst_ni)
  `HRM_ASSERT(a_issue_one, !(grant_cmd && grant_wheel), clk_i, rst_ni)
  `HRM_ASSERT(a_ready_init, cmd_ready_o |-> init_done_q, clk_i, rst_ni)
  `HRM_ASSERT(a_move_no_issue, move_start |-> (iss_op == OP_NONE), clk_i, rst_ni)
  `HRM_ASSERT(a_held_move, r_held_q |-> (wm_cmd && wm_move2_q), clk_i, rst_ni)

  `HRM_COVER(c_move, move_start, clk_i, rst_ni)
  `HRM_COVER(c_move_held, move_start && r_valid_q, clk_i, rst_ni)
  `HRM_COVER(c_park, wm_exp && pop_valid && !push_en, clk_i, rst_ni)
  `HRM_COVER(c_cascade_l2, wm_cas && (wm_where_q.lvl == 2'd2), clk_i, rst_ni)
  `HRM_COVER(c_unlink_inner, unl_en && !unl_is_head, clk_i, rst_ni)
  `HRM_COVER(c_pop_bubble, wm_pop && !pop_valid, clk_i, rst_ni)
  `HRM_COVER(c_chain, ram_re && r_pop && (iss_obj == r_chain.obj), clk_i, rst_ni)
  `HRM_COVER(c_read_cycle_write,
             r_valid_q && !r_held_q && lw_data_we_q && (lw_data_addr_q == r_obj_q), clk_i, rst_ni)

endmodule
