// =============================================================================
// hrm_tgt_tl_redlv.sv : target re-delivery of parked pulls
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_redlv
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter  int unsigned POOL = 1024,
    localparam int unsigned PW   = $clog2(POOL)
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // A parked pull whose delay has passed, held until done
    input  logic  job_valid_i,
    output logic  job_done_o,
    input  xjob_t job_i,

    output logic         st_rd_valid_o,
    input  logic         st_rd_grant_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,

    // Receive context check of the expected RSN
    output logic     op_valid_o,
    input  logic     op_grant_i,
    output tctx_op_t op_o,
    input  logic     res_valid_i,
    input  logic     res_gen_ok_i,
    input  logic     res_stale_i,
    input  logic     res_go_i,

    output logic            sr_we_o,
    input  logic            sr_grant_i,
    output logic   [PW-1:0] sr_waddr_o,
    output dword_t          sr_wdata_o,

    output logic     tmr_valid_o,
    input  logic     tmr_grant_i,
    output tmr_cmd_t tmr_cmd_o,

    output logic     ref_valid_o,
    input  logic     ref_grant_i,
    output ref_msg_t ref_o,

    // List of parked pulls: head query, or pop of the head that has left
    output logic  pl_valid_o,
    output logic  pl_pop_o,
    input  logic  pl_done_i,
    output conn_t pl_conn_o,
    output gen_t  pl_gen_o,
    output desc_t pl_desc_o,
    input  logic  pl_head_i,
    input  logic  pl_orphan_i,
    input  logic  pl_next_valid_i,
    input  desc_t pl_next_i,

    // New list head, checked by the match
    output logic  kick_valid_o,
    input  logic  kick_ready_i,
    output desc_t kick_desc_o,

    // A pull goes out again only after every request admitted before its
    // re-delivery was granted
    input logic [7:0] admits_i,
    input logic [7:0] taken_i,

    // Class packets admitted after the check wait for the pull
    output logic hold_o,

    output logic          rdlv_valid_o,
    input  logic          rdlv_ready_i,
    output tgt_req_meta_t rdlv_o,

    // Pull of an old generation released at its check
    output logic stale_o
);

  localparam int unsigned RDLV_DEPTH = 4;

  typedef enum logic [3:0] {
    X_IDLE,
    X_QUERY,
    X_RD,
    X_RD_WAIT,
    X_CTX,
    X_RES,
    X_STATE,
    X_TMR,
    X_OUT,
    X_REF_LIST,
    X_REF_TXN,
    X_POP,
    X_KICK
  } xstate_e;

  xstate_e x_q;
  desc_static_t x_st_q;
  logic x_go_q, x_gone_q, x_due_q, x_pass_q, x_behind_q, x_res;
  desc_t x_next_q;
  logic [7:0] admits_q;

  assign x_res = res_valid_i;
  assign stale_o = (x_q == X_RES) && x_res && !res_gen_ok_i && res_stale_i && !x_behind_q;

  assign st_rd_valid_o = (x_q == X_RD);
  assign st_rd_desc_o = job_i.desc;

  // Not yet expected: wait the minimum. A pull that goes out again takes
  // its timeout entry with the match-word write, and the entry is timed
  // from the first cycle the pull is presented.
  assign tmr_valid_o = (x_q == X_TMR);
  // The expiry is a delay, timed from when the command leaves the layer
  assign tmr_cmd_o = '{
          op: TMR_ARM,
          kind: TMR_REDELIVER,
          index: CONN_W'(job_i.desc),
          gen: job_i.word.gen,
          expiry: cfg_i.rnr_min_ns
      };

  assign op_valid_o = (x_q == X_CTX);

  always_comb begin
    op_o      = '0;
    op_o.op   = job_i.word.answered ? TOP_PULL_PASS : TOP_REDLV;
    op_o.conn = job_i.word.conn;
    op_o.gen  = job_i.word.gen;
    op_o.rsn  = job_i.word.rsn;
  end

  assign sr_we_o    = (x_q == X_STATE);
  assign sr_waddr_o = PW'(job_i.desc);

  always_comb begin
    sr_wdata_o     = job_i.word;
    sr_wdata_o.due = x_due_q;
    if (x_gone_q || x_pass_q) begin
      sr_wdata_o.st       = DS_NONE;
      sr_wdata_o.listed   = 1'b0;
      sr_wdata_o.answered = 1'b0;
    end else begin
      sr_wdata_o.st = x_go_q ? DS_AT_ULP : DS_PARKED;
    end
  end

  // A parked pull that is not at the head of its list waits there with its
  // delay passed, and the pop that makes it the head checks it again
  assign pl_valid_o = (x_q == X_QUERY) || (x_q == X_POP);
  assign pl_pop_o = (x_q == X_POP);
  assign pl_conn_o = job_i.word.conn;
  assign pl_gen_o = job_i.word.gen;
  assign pl_desc_o = job_i.desc;
  assign kick_valid_o = (x_q == X_KICK);
  assign kick_desc_o = x_next_q;

  assign ref_valid_o = (x_q == X_REF_LIST) || (x_q == X_REF_TXN);
  assign ref_o = '{desc: job_i.desc, kind: (x_q == X_REF_LIST) ? REF_LIST : REF_TXN, take: 1'b0};

  // Re-deliveries wait in admission order, each behind the requests
  // admitted before it was granted
  typedef struct packed {
    logic [7:0]    admits;
    tgt_req_meta_t meta;
  } rdlv_t;

  logic [7:0] behind;
  logic rq_in_ready, rq_valid;
  rdlv_t rq_in, rq_head;
  logic [$clog2(RDLV_DEPTH+1)-1:0] unused_rq_level;

  always_comb begin
    rq_in                   = '0;
    rq_in.admits            = admits_q;
    rq_in.meta.conn         = x_st_q.conn;
    rq_in.meta.kind         = TREQ_PULL;
    rq_in.meta.ordered      = x_st_q.ordered;
    rq_in.meta.rsn          = x_st_q.rsn;
    rq_in.meta.ulp_hdr      = x_st_q.ulp_hdr;
    rq_in.meta.len          = x_st_q.pull_len;
    rq_in.meta.handle.kind  = TREQ_PULL;
    rq_in.meta.handle.index = pull_index(job_i.desc, x_st_q.rsn[HTAG_W-1:0]);
  end

  hrm_fifo #(
      .DEPTH(RDLV_DEPTH),
      .WIDTH($bits(rdlv_t))
  ) u_rdlv_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i ((x_q == X_OUT) && rq_in_ready),
      .in_ready_o (rq_in_ready),
      .in_data_i  (rq_in),
      .out_valid_o(rq_valid),
      .out_ready_i(rdlv_ready_i),
      .out_data_o (rq_head),
      .count_o    (unused_rq_level)
  );

  assign behind       = rq_head.admits - taken_i;
  assign rdlv_valid_o = rq_valid && ((behind == '0) || behind[7]);
  assign rdlv_o       = rq_head.meta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q      <= X_IDLE;
      x_go_q   <= 1'b0;
      x_gone_q <= 1'b0;
      x_due_q  <= 1'b0;
      x_pass_q <= 1'b0;
      x_behind_q <= 1'b0;
      x_next_q <= '0;
      admits_q <= '0;
    end else begin
      unique case (x_q)
        X_IDLE: begin
          x_go_q   <= 1'b0;
          x_gone_q <= 1'b0;
          x_due_q  <= 1'b0;
          x_pass_q <= 1'b0;
          x_behind_q <= 1'b0;
          if (job_valid_i) begin
            if (job_i.pop) x_q <= X_POP;
            else if (job_i.word.listed) x_q <= X_QUERY;
            else x_q <= X_RD;
          end
        end
        X_QUERY: begin
          if (pl_done_i) begin
            // A timed-out pull delivers nothing, so it is checked behind
            // the head as well and only leaves from the head
            if (pl_head_i || pl_orphan_i) begin
              x_q <= X_RD;
            end else if (job_i.word.answered) begin
              x_behind_q <= 1'b1;
              x_q        <= X_RD;
            end else begin
              x_due_q <= 1'b1;
              x_q     <= X_STATE;
            end
          end
        end
        X_RD:       if (st_rd_grant_i) x_q <= X_RD_WAIT;
        X_RD_WAIT:  if (st_rsp_valid_i) x_q <= X_CTX;
        X_CTX:      if (op_grant_i) x_q <= X_RES;
        X_RES: begin
          if (x_res) begin
            x_gone_q <= !res_gen_ok_i && !x_behind_q;
            x_due_q  <= !res_gen_ok_i && x_behind_q;
            x_go_q   <= res_gen_ok_i && res_go_i && !job_i.word.answered;
            x_pass_q <= res_gen_ok_i && res_go_i && job_i.word.answered && !x_behind_q;
            admits_q <= admits_i;
            x_q      <= X_STATE;
          end
        end
        X_STATE: begin
          if (sr_grant_i) begin
            // A timed-out pull drops only its transaction reference here,
            // because its list reference is held by its error response
            if (x_due_q) x_q <= X_IDLE;
            else if (x_pass_q) x_q <= X_REF_TXN;
            else if (x_gone_q) x_q <= job_i.word.answered ? X_REF_TXN : X_REF_LIST;
            else x_q <= x_go_q ? X_OUT : X_TMR;
          end
        end
        X_TMR:      if (tmr_grant_i) x_q <= X_IDLE;
        // The queue can be full while its head waits for a long class
        // packet admitted ahead of it to reach a slow ULP
        X_OUT:      if (rq_in_ready) x_q <= X_IDLE;
        X_REF_LIST: if (ref_grant_i) x_q <= X_REF_TXN;
        // A listed pull of an old generation leaves its list as it is
        // released
        X_REF_TXN:  if (ref_grant_i) x_q <= job_i.word.listed ? X_POP : X_IDLE;
        X_POP: begin
          if (pl_done_i) begin
            x_next_q <= pl_next_i;
            x_q      <= pl_next_valid_i ? X_KICK : X_IDLE;
          end
        end
        X_KICK:     if (kick_ready_i) x_q <= X_IDLE;
        default:    x_q <= X_IDLE;
      endcase
    end
  end

  // The check has already advanced the expected RSN, so a pull that may go
  // out again is ahead of every class packet admitted after the check, even
  // while it still waits for the timer and the queue
  logic [7:0] x_behind;

  assign x_behind = admits_q - taken_i;
  assign hold_o   = x_go_q && ((x_q == X_STATE) || (x_q == X_OUT)) &&
                    ((x_behind == '0) || x_behind[7]);

  // The job stays at the head of its queue until the engine is done
  assign job_done_o = ((x_q == X_STATE) && x_due_q && sr_grant_i) ||
                      ((x_q == X_TMR) && tmr_grant_i) ||
                      ((x_q == X_OUT) && rq_in_ready) ||
                      ((x_q == X_REF_TXN) && ref_grant_i && !job_i.word.listed) ||
                      ((x_q == X_POP) && pl_done_i && !pl_next_valid_i) ||
                      ((x_q == X_KICK) && kick_ready_i);

  always_ff @(posedge clk_i) begin
    if ((x_q == X_RD_WAIT) && st_rsp_valid_i) x_st_q <= st_rsp_data_i;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_one_job, (x_q != X_IDLE) |-> job_valid_i, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rdlv, rdlv_valid_o, rdlv_ready_i, rdlv_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_grant_i, tmr_cmd_o.index, clk_i, rst_ni)

endmodule
