// =============================================================================
// hrm_ack_proc_unsync.sv : RSN scan and full RESYNC of a NACK_UNSYNC
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_unsync
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Scan of the held context
    input  logic    start_i,
    output logic    done_o,
    output logic    active_o,
    input  tx_ctx_t ctx_i,
    input  conn_t   conn_i,

    // Descriptor reads
    output desc_t        desc_o,
    output logic         static_rd_o,
    output logic         link_rd_o,
    output logic         st_take_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_i,
    input  logic         lk_rsp_valid_i,
    input  desc_t        lk_rsp_next_i,

    // Full RESYNC, valid from done on
    output ctrl_pkt_t ctrl_o
);

  // ===========================================================================
  // Scan
  // ===========================================================================

  // The request window's head first, then the push-data window up to its
  // first packet that is not a pull response. Pull responses and their
  // fills take part in no RSN choice. The heads of the two pending queues
  // are read only when no request is outstanding, because an ordered
  // connection sends its requests in RSN order.
  typedef enum logic [2:0] {
    U_IDLE,
    U_NEXT,
    U_WAIT,
    U_CHK,
    U_LINK
  } scan_state_e;

  // Lists in scan order
  typedef enum logic [1:0] {
    P_REQ,
    P_DATA,
    P_PUSH,
    P_PULL
  } scan_part_e;

  scan_state_e state_q;
  scan_part_e  part_q;
  desc_t       cur_q;
  desc_t       tail_q;
  desc_t       desc_q;
  logic        rsn_valid_q;
  seq_t        rsn_q;
  logic        done_q;
  logic        busy;
  logic        pull;
  logic        walk_on;
  logic        found;
  logic        queued;
  logic        last_part;
  scan_part_e  next_part;
  desc_t       next_head;
  desc_t       next_tail;

  always_comb begin
    unique case (part_q)
      P_REQ:   busy = (ctx_i.win[WIN_REQ].una != ctx_i.win[WIN_REQ].next);
      P_DATA:  busy = (ctx_i.win[WIN_DATA].una != ctx_i.win[WIN_DATA].next);
      P_PUSH:  busy = ctx_i.push_q.valid;
      default: busy = ctx_i.pull_q.valid;
    endcase
  end

  // The list after the current one
  always_comb begin
    unique case (part_q)
      P_REQ: begin
        next_part = P_DATA;
        next_head = ctx_i.win[WIN_DATA].out.head;
        next_tail = ctx_i.win[WIN_DATA].out.tail;
      end
      P_DATA: begin
        next_part = ctx_i.push_q.valid ? P_PUSH : P_PULL;
        next_head = ctx_i.push_q.valid ? ctx_i.push_q.head : ctx_i.pull_q.head;
        next_tail = ctx_i.push_q.valid ? ctx_i.push_q.tail : ctx_i.pull_q.tail;
      end
      default: begin
        next_part = P_PULL;
        next_head = ctx_i.pull_q.head;
        next_tail = ctx_i.pull_q.tail;
      end
    endcase
  end

  assign pull    = (st_i.kind == DK_PULL_DATA);
  assign walk_on = (part_q == P_DATA) && pull && (cur_q != tail_q);

  // Empty queues are passed over, so a scan without them takes the same
  // cycles as one of the windows alone
  assign found     = rsn_valid_q || ((state_q == U_CHK) && !pull);
  assign queued    = ctx_i.push_q.valid || ctx_i.pull_q.valid;
  assign last_part = (part_q == P_PULL) || ((part_q == P_PUSH) && !ctx_i.pull_q.valid) ||
                     ((part_q == P_DATA) && (found || !queued));

  assign static_rd_o = ((state_q == U_NEXT) && busy) || ((state_q == U_LINK) && lk_rsp_valid_i);
  assign link_rd_o   = (state_q == U_CHK) && walk_on;
  assign st_take_o   = (state_q == U_WAIT);
  assign desc_o      = desc_q;
  assign done_o      = done_q;
  assign active_o    = (state_q != U_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= U_IDLE;
      part_q      <= P_REQ;
      rsn_valid_q <= 1'b0;
      rsn_q       <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        U_IDLE: begin
          if (start_i) begin
            part_q      <= P_REQ;
            rsn_valid_q <= 1'b0;
            state_q     <= U_NEXT;
          end
        end

        U_NEXT: begin
          if (busy) begin
            state_q <= U_WAIT;
          end else if (!last_part) begin
            part_q <= next_part;
          end else begin
            done_q  <= 1'b1;
            state_q <= U_IDLE;
          end
        end

        U_WAIT: begin
          if (st_rsp_valid_i) state_q <= U_CHK;
        end

        U_CHK: begin
          if (!pull) begin
            if (!rsn_valid_q || seq_lt(st_i.rsn, rsn_q)) rsn_q <= st_i.rsn;
            rsn_valid_q <= 1'b1;
          end
          if (walk_on) begin
            state_q <= U_LINK;
          end else if (!last_part) begin
            part_q  <= next_part;
            state_q <= U_NEXT;
          end else begin
            done_q  <= 1'b1;
            state_q <= U_IDLE;
          end
        end

        U_LINK: begin
          if (lk_rsp_valid_i) state_q <= U_WAIT;
        end

        default: state_q <= U_IDLE;
      endcase
    end
  end

  // Position of the scan, no reset
  always_ff @(posedge clk_i) begin
    if ((state_q == U_IDLE) && start_i) begin
      cur_q  <= ctx_i.win[WIN_REQ].out.head;
      tail_q <= ctx_i.win[WIN_REQ].out.tail;
    end else if (((state_q == U_NEXT) && !busy) || ((state_q == U_CHK) && !walk_on)) begin
      cur_q  <= next_head;
      tail_q <= next_tail;
    end else if ((state_q == U_LINK) && lk_rsp_valid_i) begin
      cur_q <= lk_rsp_next_i;
    end

    if ((state_q == U_NEXT) && busy) desc_q <= cur_q;
    if ((state_q == U_LINK) && lk_rsp_valid_i) desc_q <= lk_rsp_next_i;
  end

  // ===========================================================================
  // Full RESYNC
  // ===========================================================================

  // Oldest unacknowledged PSN of each window and the oldest request RSN, sent
  // or else queued, or the next values
  hdr_resync_t hdr;

  always_comb begin
    hdr                   = '0;
    hdr.dst_cid           = ctx_i.remote_cid;
    hdr.pkt_type          = PKT_RESYNC;
    hdr.flags.full_resync = 1'b1;
    hdr.pdata_psn         = ctx_i.win[WIN_PDATA].una;
    hdr.psn               = ctx_i.win[WIN_DATA].una;
    hdr.rsn               = rsn_valid_q ? rsn_q : ctx_i.next_rsn;
    hdr.req_psn           = ctx_i.win[WIN_REQ].una;
    ctrl_o                = '0;
    ctrl_o.conn           = conn_i;
    ctrl_o.flow_label     = ctx_i.flow_label;
    ctrl_o.pkt_type       = PKT_RESYNC;
    ctrl_o.hdr            = HDR_W'(hdr);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_start_idle, start_i |-> (state_q == U_IDLE), clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, st_rsp_valid_i && (state_q != U_IDLE) |-> (state_q == U_WAIT), clk_i,
              rst_ni)

  // The intake numbers requests as they are queued, so the next RSN is named
  // only when no request is outstanding or queued
  `HRM_ASSERT(a_queued_rsn, done_o && queued |-> rsn_valid_q, clk_i, rst_ni)

endmodule
