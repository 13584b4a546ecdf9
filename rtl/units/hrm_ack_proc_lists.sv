// =============================================================================
// hrm_ack_proc_lists.sv : teardown and retry-limit list walk
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_lists
  import hrm_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk of every list of a locked connection
    input  logic                      start_i,
    input  cpl_status_e               status_i,
    input  conn_t                     conn_i,
    input  list_t       [        2:0] queues_i,     // push, pull, pull-response queues
    input  logic                      head_pull_i,
    input  list_t       [NUM_WIN-1:0] out_i,
    output logic                      done_o,
    output logic                      busy_o,

    // Descriptor store, used only while the serial engine waits
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    output logic         lk_rd_valid_o,
    input  logic         lk_rd_ready_i,
    output desc_t        lk_rd_desc_o,
    input  logic         lk_rsp_valid_i,
    input  desc_t        lk_rsp_next_i,
    input  desc_kind_e   lk_rsp_kind_i,

    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output cpl_evt_t cpl_o
);

  typedef enum logic [2:0] {
    W_IDLE = 3'd0,
    W_NEXT = 3'd1,
    W_HEAD = 3'd2,
    W_KIND = 3'd3,
    W_STEP = 3'd4,
    W_LINK = 3'd5
  } walk_state_e;

  // Lists in walk order: the three queues, then the request, push-data and
  // pull-data windows
  localparam int unsigned NUM_LISTS = 6;
  localparam int unsigned LIST_W = 3;

  walk_state_e              walk_q;
  logic        [LIST_W-1:0] list_q;
  desc_t                    cur_q;
  desc_t                    tail_q;
  desc_kind_e               kind_q;
  cpl_status_e              status_q;
  conn_t                    conn_q;
  logic                     st_pend_q;
  logic                     lk_pend_q;
  logic                     ref_valid_q;
  ref_msg_t                 ref_q;
  logic                     cpl_valid_q;
  cpl_evt_t                 cpl_q;
  logic                     done_q;

  // List selected by list_q, and the kind of its head where the list fixes it
  list_t                    list_sel;
  desc_kind_e               list_kind;
  logic                     list_read_kind;

  always_comb begin
    list_sel       = queues_i[0];
    list_kind      = head_pull_i ? DK_PULL_REQ : DK_PUSH;
    list_read_kind = 1'b0;
    case (list_q)
      3'd1: begin
        list_sel  = queues_i[1];
        list_kind = DK_PULL_REQ;
      end
      3'd2: begin
        list_sel  = queues_i[2];
        list_kind = DK_PULL_DATA;
      end
      3'd3: begin
        list_sel  = out_i[WIN_REQ];
        list_kind = DK_PULL_REQ;
      end
      3'd4: begin
        list_sel       = out_i[WIN_DATA];
        list_read_kind = 1'b1;
      end
      3'd5: begin
        list_sel       = out_i[WIN_PDATA];
        list_read_kind = 1'b1;
      end
      default: ;
    endcase
  end

  function automatic logic is_initiator(desc_kind_e kind);
    return (kind == DK_PUSH) || (kind == DK_PULL_REQ);
  endfunction

  // Each step drops the list reference, completes when the status and the
  // kind ask for it, and reads the link unless the step is the tail.
  // Teardown leaves the CPL_CLOSED records to the initiator layer, which
  // emits them in RSN order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q      <= W_IDLE;
      list_q      <= '0;
      st_pend_q   <= 1'b0;
      lk_pend_q   <= 1'b0;
      ref_valid_q <= 1'b0;
      cpl_valid_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (ref_valid_q && ref_ready_i) ref_valid_q <= 1'b0;
      if (cpl_valid_q && cpl_ready_i) cpl_valid_q <= 1'b0;
      if (st_pend_q && st_rd_ready_i) st_pend_q <= 1'b0;
      if (lk_pend_q && lk_rd_ready_i) lk_pend_q <= 1'b0;

      case (walk_q)
        W_IDLE: begin
          if (start_i) begin
            list_q <= '0;
            walk_q <= W_NEXT;
          end
        end

        W_NEXT: begin
          if (list_q == LIST_W'(NUM_LISTS)) begin
            done_q <= 1'b1;
            walk_q <= W_IDLE;
          end else begin
            list_q <= list_q + 1'b1;
            if (list_sel.valid) begin
              cur_q  <= list_sel.head;
              tail_q <= list_sel.tail;
              kind_q <= list_kind;
              walk_q <= list_read_kind ? W_HEAD : W_STEP;
            end
          end
        end

        W_HEAD: begin
          st_pend_q <= 1'b1;
          walk_q    <= W_KIND;
        end

        W_KIND: begin
          if (st_rsp_valid_i) begin
            kind_q <= st_rsp_data_i.kind;
            walk_q <= W_STEP;
          end
        end

        W_STEP: begin
          if (!ref_valid_q && !cpl_valid_q) begin
            ref_valid_q <= 1'b1;
            ref_q       <= '{desc: cur_q, kind: REF_LIST, take: 1'b0};
            if ((status_q != CPL_CLOSED) && is_initiator(kind_q)) begin
              cpl_valid_q <= 1'b1;
              cpl_q       <= '{desc: cur_q, conn: conn_q, status: status_q, code: 8'd0};
            end
            if (cur_q == tail_q) begin
              walk_q <= W_NEXT;
            end else begin
              lk_pend_q <= 1'b1;
              walk_q    <= W_LINK;
            end
          end
        end

        W_LINK: begin
          if (lk_rsp_valid_i) begin
            cur_q  <= lk_rsp_next_i;
            kind_q <= lk_rsp_kind_i;
            walk_q <= W_STEP;
          end
        end

        default: walk_q <= W_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && (walk_q == W_IDLE)) begin
      status_q <= status_i;
      conn_q   <= conn_i;
    end
  end

  assign done_o        = done_q;
  assign busy_o        = (walk_q != W_IDLE) || ref_valid_q || cpl_valid_q;
  assign st_rd_valid_o = st_pend_q;
  assign st_rd_desc_o  = cur_q;
  assign lk_rd_valid_o = lk_pend_q;
  assign lk_rd_desc_o  = cur_q;
  assign ref_valid_o   = ref_valid_q;
  assign ref_o         = ref_q;
  assign cpl_valid_o   = cpl_valid_q;
  assign cpl_o         = cpl_q;

  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_cpl, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_st_rd, st_rd_valid_o, st_rd_ready_i, st_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lk_rd, lk_rd_valid_o, lk_rd_ready_i, lk_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT(a_start_idle, start_i |-> (walk_q == W_IDLE), clk_i, rst_ni)
  `HRM_ASSERT(a_desc_range, st_rd_valid_o || lk_rd_valid_o |-> (32'(cur_q) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_ref_range, ref_valid_o |-> (32'(ref_o.desc) < POOL), clk_i, rst_ni)

endmodule
