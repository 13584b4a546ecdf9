// =============================================================================
// hrm_timer_mgr_heads.sv : timer wheel slot heads and tails in flops
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_heads #(
    parameter int unsigned OBJ_W = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // Three read ports by list: level in bits 9:8, slot in bits 7:0.
    // Level 3 holds the parked lists, one per owner.
    input  logic [2:0][      9:0] rd_list_i,
    output logic [2:0]            rd_valid_o,
    output logic [2:0][OBJ_W-1:0] rd_obj_o,
    output logic [2:0][OBJ_W-1:0] rd_tail_o,

    // Parked lists
    output logic [3:0]            park_valid_o,
    output logic [3:0][OBJ_W-1:0] park_obj_o,
    output logic [3:0][OBJ_W-1:0] park_tail_o,

    // Port A pops or unlinks a head, or unlinks the tail. Port B appends,
    // and sets the head too when the list is empty.
    input logic             wa_en_i,
    input logic [      9:0] wa_list_i,
    input logic             wa_valid_i,
    input logic [OBJ_W-1:0] wa_obj_i,
    input logic             wa_tail_en_i,
    input logic [OBJ_W-1:0] wa_tail_i,
    input logic             wb_en_i,
    input logic [      9:0] wb_list_i,
    input logic             wb_first_i,
    input logic [OBJ_W-1:0] wb_obj_i
);

  localparam int unsigned SLOTS = 256;

  logic [SLOTS-1:0] valid0_q;
  logic [SLOTS-1:0] valid1_q;
  logic [SLOTS-1:0] valid2_q;
  logic [      3:0] validp_q;
  logic [OBJ_W-1:0] head0_q  [SLOTS];
  logic [OBJ_W-1:0] head1_q  [SLOTS];
  logic [OBJ_W-1:0] head2_q  [SLOTS];
  logic [OBJ_W-1:0] headp_q  [    4];
  logic [OBJ_W-1:0] tail0_q  [SLOTS];
  logic [OBJ_W-1:0] tail1_q  [SLOTS];
  logic [OBJ_W-1:0] tail2_q  [SLOTS];
  logic [OBJ_W-1:0] tailp_q  [    4];

  // ===========================================================================
  // Reads
  // ===========================================================================

  always_comb begin
    for (int unsigned r = 0; r < 3; r++) begin
      logic [7:0] slot;
      slot = rd_list_i[r][7:0];
      // A port unused in a cycle may carry any list, so no unique check
      case (rd_list_i[r][9:8])
        2'd0: begin
          rd_valid_o[r] = valid0_q[slot];
          rd_obj_o[r]   = head0_q[slot];
          rd_tail_o[r]  = tail0_q[slot];
        end
        2'd1: begin
          rd_valid_o[r] = valid1_q[slot];
          rd_obj_o[r]   = head1_q[slot];
          rd_tail_o[r]  = tail1_q[slot];
        end
        2'd2: begin
          rd_valid_o[r] = valid2_q[slot];
          rd_obj_o[r]   = head2_q[slot];
          rd_tail_o[r]  = tail2_q[slot];
        end
        default: begin
          rd_valid_o[r] = validp_q[slot[1:0]];
          rd_obj_o[r]   = headp_q[slot[1:0]];
          rd_tail_o[r]  = tailp_q[slot[1:0]];
        end
      endcase
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < 4; o++) begin
      park_valid_o[o] = validp_q[o];
      park_obj_o[o]   = headp_q[o];
      park_tail_o[o]  = tailp_q[o];
    end
  end

  // ===========================================================================
  // Writes
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q <= '0;
      valid1_q <= '0;
      valid2_q <= '0;
      validp_q <= '0;
    end else begin
      if (wa_en_i) begin
        unique case (wa_list_i[9:8])
          2'd0: valid0_q[wa_list_i[7:0]] <= wa_valid_i;
          2'd1: valid1_q[wa_list_i[7:0]] <= wa_valid_i;
          2'd2: valid2_q[wa_list_i[7:0]] <= wa_valid_i;
          2'd3: validp_q[wa_list_i[1:0]] <= wa_valid_i;
        endcase
      end
      if (wb_en_i) begin
        unique case (wb_list_i[9:8])
          2'd0: valid0_q[wb_list_i[7:0]] <= 1'b1;
          2'd1: valid1_q[wb_list_i[7:0]] <= 1'b1;
          2'd2: valid2_q[wb_list_i[7:0]] <= 1'b1;
          2'd3: validp_q[wb_list_i[1:0]] <= 1'b1;
        endcase
      end
    end
  end

  // Pointers mean nothing while their valid bit is clear
  always_ff @(posedge clk_i) begin
    if (wa_en_i) begin
      unique case (wa_list_i[9:8])
        2'd0: head0_q[wa_list_i[7:0]] <= wa_obj_i;
        2'd1: head1_q[wa_list_i[7:0]] <= wa_obj_i;
        2'd2: head2_q[wa_list_i[7:0]] <= wa_obj_i;
        2'd3: headp_q[wa_list_i[1:0]] <= wa_obj_i;
      endcase
    end
    if (wb_en_i && wb_first_i) begin
      unique case (wb_list_i[9:8])
        2'd0: head0_q[wb_list_i[7:0]] <= wb_obj_i;
        2'd1: head1_q[wb_list_i[7:0]] <= wb_obj_i;
        2'd2: head2_q[wb_list_i[7:0]] <= wb_obj_i;
        2'd3: headp_q[wb_list_i[1:0]] <= wb_obj_i;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (wa_tail_en_i) begin
      unique case (wa_list_i[9:8])
        2'd0: tail0_q[wa_list_i[7:0]] <= wa_tail_i;
        2'd1: tail1_q[wa_list_i[7:0]] <= wa_tail_i;
        2'd2: tail2_q[wa_list_i[7:0]] <= wa_tail_i;
        2'd3: tailp_q[wa_list_i[1:0]] <= wa_tail_i;
      endcase
    end
    if (wb_en_i) begin
      unique case (wb_list_i[9:8])
        2'd0: tail0_q[wb_list_i[7:0]] <= wb_obj_i;
        2'd1: tail1_q[wb_list_i[7:0]] <= wb_obj_i;
        2'd2: tail2_q[wb_list_i[7:0]] <= wb_obj_i;
        2'd3: tailp_q[wb_list_i[1:0]] <= wb_obj_i;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_ports_apart, ((wa_en_i || wa_tail_en_i) && wb_en_i) |-> (wa_list_i != wb_list_i),
              clk_i, rst_ni)
  `HRM_ASSERT(a_tail_alone, wa_tail_en_i |-> !wa_en_i, clk_i, rst_ni)
  `HRM_ASSERT(a_park_slot, wb_en_i && (wb_list_i[9:8] == 2'd3) |-> (wb_list_i[7:2] == '0), clk_i,
              rst_ni)
  `HRM_ASSERT_KNOWN(a_valid_known, {valid0_q, valid1_q, valid2_q, validp_q}, clk_i, rst_ni)

endmodule
