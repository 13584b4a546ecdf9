// =============================================================================
// hrm_timer_mgr_update.sv : timer wheel list updates of the W stage
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_update
  import hrm_pkg::*;
  import hrm_timer_mgr_pkg::*;
#(
    parameter  int unsigned NUM_CONN  = 1024,
    parameter  int unsigned OBJ_W     = 12,
    parameter  int unsigned EXP_DEPTH = 2,
    localparam int unsigned LINK_W    = OBJ_W + 1,
    localparam int unsigned EXP_CNT_W = $clog2(EXP_DEPTH + 1)
) (
    // Clock and reset of the checks
    input logic clk_i,
    input logic rst_ni,

    // Init sweep
    input logic             init_done_i,
    input logic [OBJ_W-1:0] sweep_obj_i,

    // Tick and masks of the wheel
    input time_t tick_i,
    input time_t mask8_i,
    input time_t mask16_i,
    input time_t mask24_i,

    // Operation in W, with its object as read
    input logic                                  wm_valid_i,
    input wheel_op_e                             wm_op_i,
    input logic                                  wm_move2_i,
    input logic      [ OBJ_W-1:0]                wm_obj_i,
    input where_t                                wm_where_i,
    input tmr_op_e                               wm_cmd_op_i,
    input tmr_kind_e                             wm_kind_i,
    input gen_t                                  wm_gen_i,
    input time_t                                 wm_expiry_i,
    input entry_t                                wm_data_i,
    input logic      [ OBJ_W-1:0]                wm_next_i,
    input logic      [ OBJ_W-1:0]                wm_prev_i,
    input logic                                  pop_valid_i,
    input where_t                                cmd_where_i,
    input logic                                  same_list_i,
    input logic                                  old_is_head_i,
    input logic                                  old_is_tail_i,
    input logic      [       3:0][EXP_CNT_W-1:0] exp_count_i,
    input logic      [       3:0]                park_valid_i,

    // Cascaded entry on its way back into the wheel
    input  logic               k1_valid_i,
    input  logic   [OBJ_W-1:0] k1_obj_i,
    input  entry_t             k1_entry_i,
    input  time_t              k1_delta_i,
    input  logic   [     23:0] k1_tick_i,
    output logic               k1_load_o,

    // Head and tail of the list an append enters
    output where_t             ins_place_o,
    input  logic               ins_head_valid_i,
    input  logic   [OBJ_W-1:0] ins_tail_i,

    // Expiry to its owner queue
    output logic           push_o,
    output logic     [1:0] push_owner_o,
    output tmr_exp_t       push_exp_o,

    // Head, link and entry writes
    output logic                hwa_en_o,
    output where_t              hwa_where_o,
    output logic   [LINK_W-1:0] hwa_link_o,
    output logic                hwa_tail_en_o,
    output logic   [ OBJ_W-1:0] hwa_tail_o,
    output logic                hwb_en_o,
    output where_t              hwb_where_o,
    output logic                hwb_first_o,
    output logic   [ OBJ_W-1:0] hwb_obj_o,
    output logic                data_we_o,
    output logic   [ OBJ_W-1:0] data_waddr_o,
    output entry_t              data_wdata_o,
    output logic                next_we_o,
    output logic   [ OBJ_W-1:0] next_waddr_o,
    output logic   [ OBJ_W-1:0] next_wdata_o,
    output logic                prev_we_o,
    output logic   [ OBJ_W-1:0] prev_waddr_o,
    output logic   [ OBJ_W-1:0] prev_wdata_o
);

  typedef struct packed {
    logic             valid;
    logic [OBJ_W-1:0] obj;
  } link_t;

  function automatic logic [OBJ_W-1:0] object_base(tmr_kind_e kind);
    case (kind)
      TMR_RETX: object_base = '0;
      TMR_RNR: object_base = OBJ_W'(NUM_CONN);
      TMR_ACK: object_base = OBJ_W'(2 * NUM_CONN);
      TMR_TXN, TMR_REDELIVER, TMR_TGT: object_base = OBJ_W'(3 * NUM_CONN);
      default: object_base = OBJ_W'(3 * NUM_CONN);
    endcase
  endfunction

  link_t                wm_next;
  logic                 ins_en;
  logic     [OBJ_W-1:0] ins_obj;
  entry_t               ins_entry;
  logic                 unl_en;
  logic                 unl_is_head;
  logic                 unl_is_tail;
  where_t               unl_where;
  logic                 pop_en;
  logic                 dwr_en;
  entry_t               dwr_entry;
  logic                 push_en;
  logic     [      1:0] push_owner;
  tmr_exp_t             push_exp;
  logic     [      1:0] exp_owner;
  logic     [OBJ_W-1:0] exp_index;
  logic                 k1_load;
  logic                 hwa_en;
  where_t               hwa_where;
  link_t                hwa_link;
  logic                 hwa_tail_en;
  logic     [OBJ_W-1:0] hwa_tail;
  logic                 hwb_en;
  where_t               hwb_where;
  logic                 hwb_first;
  logic     [OBJ_W-1:0] hwb_obj;
  logic                 data_we;
  logic     [OBJ_W-1:0] data_waddr;
  entry_t               data_wdata;
  logic                 next_we;
  logic     [OBJ_W-1:0] next_waddr;
  logic     [OBJ_W-1:0] next_wdata;
  logic                 prev_we;
  logic     [OBJ_W-1:0] prev_waddr;
  logic     [OBJ_W-1:0] prev_wdata;

  // The tail of a list has no successor, whatever its next link holds
  assign wm_next   = link_t'{valid: !old_is_tail_i, obj: wm_next_i};
  assign exp_owner = owner_of(wm_data_i.kind);
  assign exp_index = wm_obj_i - object_base(wm_data_i.kind);

  // ===========================================================================
  // List operations
  // ===========================================================================

  always_comb begin
    ins_en      = 1'b0;
    ins_obj     = wm_obj_i;
    ins_entry   = '0;
    unl_en      = 1'b0;
    unl_where   = wm_data_i.place;
    unl_is_head = old_is_head_i;
    unl_is_tail = old_is_tail_i;
    pop_en      = 1'b0;
    dwr_en      = 1'b0;
    dwr_entry   = wm_data_i;
    push_en     = 1'b0;
    push_owner  = exp_owner;
    k1_load     = 1'b0;

    // Re-insert of a cascaded entry
    if (k1_valid_i) begin
      ins_en = 1'b1;
      ins_obj = k1_obj_i;
      ins_entry = k1_entry_i;
      ins_entry.place =
          place_of(k1_delta_i, k1_tick_i, tick_i[7:0], tick_i[23:16], mask8_i, mask16_i, mask24_i);
    end

    if (wm_valid_i) begin
      case (wm_op_i)
        OP_CAS: begin
          pop_en  = pop_valid_i;
          k1_load = pop_valid_i;
        end
        OP_EXP: begin
          pop_en = pop_valid_i;
          // An expiry parks behind those already parked for its owner, even
          // when the owner queue has room again, to keep their order
          if (pop_valid_i && (exp_count_i[exp_owner] < EXP_CNT_W'(EXP_DEPTH)) &&
              !park_valid_i[exp_owner]) begin
            push_en         = 1'b1;
            dwr_en          = 1'b1;
            dwr_entry.armed = 1'b0;
          end else if (pop_valid_i) begin
            ins_en          = 1'b1;
            ins_entry       = wm_data_i;
            ins_entry.place = '{lvl: LVL_PARK, slot: 8'(exp_owner)};
          end
        end
        OP_PARK: begin
          pop_en          = pop_valid_i;
          push_en         = pop_valid_i;
          push_owner      = wm_where_i.slot[1:0];
          dwr_en          = pop_valid_i;
          dwr_entry.armed = 1'b0;
        end
        OP_CMD: begin
          ins_entry = '{
              armed: 1'b1,
              kind: wm_kind_i,
              gen: wm_gen_i,
              expiry: wm_expiry_i,
              place: cmd_where_i
          };
          if (wm_move2_i) begin
            ins_en = 1'b1;
          end else if (wm_cmd_op_i == TMR_ARM) begin
            if (!wm_data_i.armed) begin
              ins_en = 1'b1;
            end else if (same_list_i) begin
              dwr_en    = 1'b1;
              dwr_entry = ins_entry;
            end else begin
              unl_en = 1'b1;
            end
          end else if (wm_data_i.armed) begin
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

  assign push_exp = '{kind: wm_data_i.kind, index: CONN_W'(exp_index), gen: wm_data_i.gen};

  // ===========================================================================
  // Writes
  // ===========================================================================

  // Every list is first in, first out: an append goes behind the tail, and
  // pops take the head
  always_comb begin
    hwa_en      = 1'b0;
    hwa_where   = wm_where_i;
    hwa_link    = wm_next;
    hwa_tail_en = 1'b0;
    hwa_tail    = wm_prev_i;
    if (pop_en) begin
      hwa_en = 1'b1;
    end else if (unl_en && unl_is_head) begin
      hwa_en    = 1'b1;
      hwa_where = unl_where;
    end else if (unl_en && unl_is_tail) begin
      hwa_tail_en = 1'b1;
      hwa_where   = unl_where;
    end
    hwb_en    = ins_en;
    hwb_where = ins_entry.place;
    hwb_first = !ins_head_valid_i;
    hwb_obj   = ins_obj;
  end

  // Links. The addresses follow the operation alone, not the head and tail
  // compares, because they reach the forwarding compare of the R stage.
  always_comb begin
    if (ins_en) begin
      next_we    = ins_head_valid_i;
      next_waddr = ins_tail_i;
      next_wdata = ins_obj;
      prev_waddr = ins_obj;
      prev_wdata = ins_tail_i;
    end else begin
      next_we    = unl_en && !unl_is_head && !unl_is_tail;
      next_waddr = wm_prev_i;
      next_wdata = wm_next_i;
      prev_waddr = wm_next_i;
      prev_wdata = wm_prev_i;
    end
    prev_we = next_we;
  end

  // Entries
  always_comb begin
    data_we    = 1'b0;
    data_waddr = ins_obj;
    data_wdata = ins_entry;
    if (!init_done_i) begin
      data_we    = 1'b1;
      data_waddr = sweep_obj_i;
      data_wdata = '0;
    end else if (ins_en) begin
      data_we = 1'b1;
    end else if (dwr_en) begin
      data_we    = 1'b1;
      data_waddr = wm_obj_i;
      data_wdata = dwr_entry;
    end
  end

  assign k1_load_o     = k1_load;
  assign ins_place_o   = ins_entry.place;
  assign push_o        = push_en;
  assign push_owner_o  = push_owner;
  assign push_exp_o    = push_exp;
  assign hwa_en_o      = hwa_en;
  assign hwa_where_o   = hwa_where;
  assign hwa_link_o    = hwa_link;
  assign hwa_tail_en_o = hwa_tail_en;
  assign hwa_tail_o    = hwa_tail;
  assign hwb_en_o      = hwb_en;
  assign hwb_where_o   = hwb_where;
  assign hwb_first_o   = hwb_first;
  assign hwb_obj_o     = hwb_obj;
  assign data_we_o     = data_we;
  assign data_waddr_o  = data_waddr;
  assign data_wdata_o  = data_wdata;
  assign next_we_o     = next_we;
  assign next_waddr_o  = next_waddr;
  assign next_wdata_o  = next_wdata;
  assign prev_we_o     = prev_we;
  assign prev_waddr_o  = prev_waddr;
  assign prev_wdata_o  = prev_wdata;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_write_exclusive, !(ins_en && (unl_en || dwr_en)), clk_i, rst_ni)
  `HRM_ASSERT(a_one_head_write_each, !(pop_en && unl_en), clk_i, rst_ni)
  `HRM_COVER(c_park, (wm_op_i == OP_EXP) && wm_valid_i && pop_valid_i && !push_en, clk_i, rst_ni)
  `HRM_COVER(c_park_behind,
             (wm_op_i == OP_EXP) && wm_valid_i && pop_valid_i && !push_en &&
             (exp_count_i[exp_owner] < EXP_CNT_W'(EXP_DEPTH)), clk_i, rst_ni)
  `HRM_COVER(c_unlink_inner, unl_en && !unl_is_head && !unl_is_tail, clk_i, rst_ni)
  `HRM_COVER(c_unlink_tail, unl_en && !unl_is_head && unl_is_tail, clk_i, rst_ni)
  `HRM_COVER(c_append, ins_en && ins_head_valid_i, clk_i, rst_ni)

endmodule
