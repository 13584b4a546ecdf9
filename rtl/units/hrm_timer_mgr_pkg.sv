// =============================================================================
// hrm_timer_mgr_pkg.sv : timer wheel internal types
// =============================================================================

package hrm_timer_mgr_pkg;

  import hrm_pkg::*;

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

endpackage
