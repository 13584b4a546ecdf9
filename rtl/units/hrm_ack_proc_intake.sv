// =============================================================================
// hrm_ack_proc_intake.sv : ACK class decode and serial job choice
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_intake
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter int unsigned POOL = 1024,
    parameter int unsigned JOBS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // ACK and NACK class from the parser
    input  logic     rx_valid_i,
    output logic     rx_ready_o,
    input  rx_ctrl_t rx_i,

    // Formatter reports
    input  logic     done_valid_i,
    output logic     done_ready_o,
    input  tx_done_t done_i,

    // Teardown commands and timer expiries
    input  logic     td_valid_i,
    output logic     td_ready_o,
    input  conn_t    td_conn_i,
    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    // Release path
    output logic                ack_valid_o,
    input  logic                ack_ready_i,
    output ack_job_t            ack_o,
    output logic                want_valid_o,
    output logic     [JOBS-1:0] want_hit_o,
    input  logic     [JOBS-1:0] rel_held_i,
    input  logic     [JOBS-1:0] rel_used_i,
    input  conn_t    [JOBS-1:0] rel_held_conn_i,
    input  logic                rel_evt_idle_i,
    input  logic                loss_idle_i,

    // Serial engine
    input  logic      sweep_i,
    output logic      job_valid_o,
    input  logic      job_ready_i,
    output slow_job_t job_o
);

  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned SHORT_W = HDR_SHORT_B * 8;

  // ===========================================================================
  // Input queues
  // ===========================================================================

  // The ACK class, the teardowns and the timer expiries enter through
  // queues of two, so that their readies come from registers and not from
  // the job choice and the compares with the release entries. None is
  // taken while the slots are cleared after reset.
  logic       rx_valid, rx_ready, td_valid, td_ready, exp_valid, exp_ready;
  logic       rx_room, td_room, exp_room;
  rx_ctrl_t   rx;
  conn_t      td_conn;
  tmr_exp_t   exp;
  logic [1:0] rx_count, td_count, exp_count;

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(rx_ctrl_t))
  ) u_rx_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rx_valid_i && !sweep_i),
      .in_ready_o (rx_room),
      .in_data_i  (rx_i),
      .out_valid_o(rx_valid),
      .out_ready_i(rx_ready),
      .out_data_o (rx),
      .count_o    (rx_count)
  );

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(conn_t))
  ) u_td_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (td_valid_i && !sweep_i),
      .in_ready_o (td_room),
      .in_data_i  (td_conn_i),
      .out_valid_o(td_valid),
      .out_ready_i(td_ready),
      .out_data_o (td_conn),
      .count_o    (td_count)
  );

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(tmr_exp_t))
  ) u_exp_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (exp_valid_i && !sweep_i),
      .in_ready_o (exp_room),
      .in_data_i  (exp_i),
      .out_valid_o(exp_valid),
      .out_ready_i(exp_ready),
      .out_data_o (exp),
      .count_o    (exp_count)
  );

  assign rx_ready_o  = rx_room && !sweep_i;
  assign td_ready_o  = td_room && !sweep_i;
  assign exp_ready_o = exp_room && !sweep_i;

  logic unused_count;
  assign unused_count = ^{rx_count, td_count, exp_count};

  // ===========================================================================
  // Formatter reports with a read error
  // ===========================================================================

  logic                                done_in_ready;
  logic                                done_q_valid;
  logic                                done_q_pop;
  tx_done_t                            done_head;
  logic     [$clog2(DONE_DEPTH+1)-1:0] done_count;

  assign done_ready_o = !done_i.read_err || done_in_ready;

  hrm_fifo #(
      .DEPTH(DONE_DEPTH),
      .WIDTH($bits(tx_done_t))
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_valid_i && done_i.read_err),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_i),
      .out_valid_o(done_q_valid),
      .out_ready_i(done_q_pop),
      .out_data_o (done_head),
      .count_o    (done_count)
  );

  // ===========================================================================
  // ACK class: ACKs to the release path, NACKs to the serial engine
  // ===========================================================================

  // A 32-byte image sits in the low bits of the header field and an EACK
  // fills it; both are kept with byte 0 at the top from here on
  logic                  rx_eack;
  logic      [HDR_W-1:0] rx_hdr;
  hdr_ack_t              rx_ack;
  hdr_nack_t             rx_nack;
  logic                  rx_is_ack;
  logic                  rx_is_nack;
  logic                  nk_valid_q;
  slow_job_t             nk_job_q;

  assign rx_eack    = (rx.hdr[HDR_W-33-:8] == PKT_EACK);
  assign rx_hdr     = rx_eack ? rx.hdr : {rx.hdr[SHORT_W-1:0], {(HDR_W - SHORT_W) {1'b0}}};
  assign rx_ack     = hdr_ack_t'(rx_hdr[HDR_W-1-:SHORT_W]);
  assign rx_nack    = hdr_nack_t'(rx_hdr[HDR_W-1-:SHORT_W]);

  // The class is decoded from both header positions at once rather than
  // behind the select, because the take of the ACK class waits for it
  logic [7:0] rx_short_type;

  assign rx_short_type = rx.hdr[SHORT_W-33-:8];
  assign rx_is_ack     = rx_eack || (rx_short_type == PKT_BACK) || (rx_short_type == PKT_EACK);
  assign rx_is_nack    = !rx_eack && (rx_short_type == PKT_NACK);

  hdr_eack_t rx_eack_hdr;
  assign rx_eack_hdr = hdr_eack_t'(rx_hdr);

  always_comb begin
    ack_o = '0;
    ack_o.conn = rx.conn;
    ack_o.gen = rx_ack.dst_cid.gen;
    ack_o.arrival = rx.arrival;
    ack_o.cum[WIN_DATA] = rx_ack.data_cum;
    ack_o.cum[WIN_REQ] = rx_ack.req_cum;
    ack_o.cum[WIN_PDATA] = rx_ack.pdata_cum;
    ack_o.echo_win       = (rx_ack.flags.window == WIN_REQ) ? WIN_REQ :
                           (rx_ack.flags.window == WIN_PDATA) ? WIN_PDATA : WIN_DATA;
    ack_o.echo_t1 = rx_ack.echo_t1[TIME_W-1:0];
    ack_o.echo_psn = rx_ack.echo_psn;
    ack_o.hold_ns = rx_ack.hold_ns;
    ack_o.base_rx = rx_ack.flags.base_rx;
    if (rx_eack) begin
      ack_o.bm.data_ack  = rx_eack_hdr.data_ack;
      ack_o.bm.data_rx   = rx_eack_hdr.data_rx;
      ack_o.bm.req_rx    = rx_eack_hdr.req_rx;
      ack_o.bm.pdata_ack = rx_eack_hdr.pdata_ack;
    end
  end

  assign ack_valid_o = !sweep_i && rx_valid && rx_is_ack && !nk_valid_q;

  // NACK register. A NACK leaves the ACK class for this register, and the
  // class waits behind it until its job is taken, so the ACKs of its
  // connection keep their order and the job choice does not depend on the
  // receive port.
  logic      nk_load;
  slow_job_t nk_job;

  assign nk_load = !sweep_i && rx_valid && rx_is_nack && !nk_valid_q;

  always_comb begin
    nk_job         = '0;
    nk_job.kind    = J_NACK;
    nk_job.conn    = rx.conn;
    nk_job.gen     = rx_nack.dst_cid.gen;
    nk_job.arrival = rx.arrival;
    nk_job.hdr     = rx_hdr;
    nk_job.desc    = desc_t'(rx_nack.handle);
    nk_job.desc_ok = (rx_nack.handle < POOL);
  end

  always_ff @(posedge clk_i) begin
    if (nk_load) nk_job_q <= nk_job;
  end

  // ===========================================================================
  // Serial jobs: teardown, timer expiries, read errors, then NACKs
  // ===========================================================================

  logic      job_valid;
  slow_job_t job;
  logic      job_held;
  logic      job_take;
  logic      exp_useful;

  assign exp_useful = (exp.kind == TMR_RETX) || (exp.kind == TMR_RNR);

  // A NACK at the head of the ACK class holds every ACK behind it, and
  // without ACKs more retransmission timers expire. It therefore goes
  // ahead of the expiries after one expiry job has been taken while it
  // waits. It also goes ahead of read-error reports, taking turns with
  // them. A report that sends a fill waits while an earlier retransmission
  // still waits for the scheduler, and a NACK_OOS taken behind several
  // would find the walk that was under way at its arrival already ended.
  logic nack_wait, nack_held, nack_first, nack_turn_q, done_turn_q, done_first;

  assign nack_wait = nk_valid_q;

  always_comb begin
    nack_held = 1'b0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (rel_used_i[e] && (rel_held_conn_i[e] == nk_job_q.conn)) nack_held = 1'b1;
    end
  end

  assign nack_first = nack_wait && nack_turn_q && !nack_held;
  // A report waits in the cycle a NACK loads, so it never passes a NACK
  // that reached the input queue before it was chosen
  assign done_first = done_q_valid && !nk_load && (done_turn_q || !nack_wait || nack_held);

  always_comb begin
    job       = '0;
    job_valid = 1'b1;
    if (td_valid) begin
      job.kind = J_TD;
      job.conn = td_conn;
    end else if (nack_first) begin
      job = nk_job_q;
    end else if (exp_valid && exp_useful) begin
      job.kind = (exp.kind == TMR_RETX) ? J_RTO : J_RNR;
      job.conn = conn_t'(exp.index);
      job.gen  = exp.gen;
    end else if (!exp_valid && done_first) begin
      job.kind    = J_DONE;
      job.conn    = done_head.conn;
      job.desc    = done_head.desc;
      job.desc_ok = 1'b1;
    end else if (!exp_valid && nk_valid_q) begin
      job = nk_job_q;
    end else begin
      job_valid = 1'b0;
    end
  end

  // A job waits while the release path holds its connection. A NACK also
  // waits for ACKs of its connection that came before it and still wait
  // for their lock, and those do not yield to it. Each source is compared
  // apart, ahead of the choice of the job, to keep the NACK's connection
  // off a long path to the ready outputs.
  logic            td_held;
  logic            exp_held;
  logic            done_held;
  logic [JOBS-1:0] td_hit;
  logic [JOBS-1:0] exp_hit;
  logic [JOBS-1:0] done_hit;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      td_hit[e]   = (rel_held_conn_i[e] == td_conn);
      exp_hit[e]  = (rel_held_conn_i[e] == conn_t'(exp.index));
      done_hit[e] = (rel_held_conn_i[e] == done_head.conn);
    end
    td_held   = ((rel_held_i & td_hit) != '0);
    exp_held  = ((rel_held_i & exp_hit) != '0);
    done_held = ((rel_held_i & done_hit) != '0);
    case (job.kind)
      J_TD:         job_held = td_held;
      J_RTO, J_RNR: job_held = exp_held;
      J_DONE:       job_held = done_held;
      default:      job_held = nack_held;
    endcase
  end

  // Entries on the connection of the job that waits, chosen by source in
  // the order of the job choice, so the release path needs no compare of
  // the job's connection
  always_comb begin
    want_hit_o = '0;
    if (td_valid) want_hit_o = td_hit;
    else if (nack_first) want_hit_o = '0;
    else if (exp_valid && exp_useful) want_hit_o = exp_hit;
    else if (!exp_valid && done_first) want_hit_o = done_hit;
  end

  assign job_valid_o = job_valid && !job_held && rel_evt_idle_i && loss_idle_i;
  assign job_o = job;
  assign job_take = job_valid_o && job_ready_i;
  assign want_valid_o = job_valid && !sweep_i && (job.kind != J_NACK);

  // The takes of a teardown and an expiry are spelled out, so that each
  // ready waits only for the compare of its own connection
  assign td_ready  = td_valid && !td_held && rel_evt_idle_i && loss_idle_i && job_ready_i;
  assign exp_ready = !sweep_i && exp_valid && !td_valid &&
                       (!exp_useful || (!nack_first && !exp_held && rel_evt_idle_i && loss_idle_i &&
                                        job_ready_i));
  assign done_q_pop = job_take && (job.kind == J_DONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nk_valid_q <= 1'b0;
    end else if (nk_load) begin
      nk_valid_q <= 1'b1;
    end else if (job_take && (job.kind == J_NACK)) begin
      nk_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_turn_q <= 1'b0;
    end else if (done_q_pop) begin
      done_turn_q <= 1'b0;
    end else if (job_take && (job.kind == J_NACK) && done_q_valid) begin
      done_turn_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nack_turn_q <= 1'b0;
    end else if (job_take && (job.kind == J_NACK)) begin
      nack_turn_q <= 1'b0;
    end else if (job_take && nack_wait && ((job.kind == J_RTO) || (job.kind == J_RNR))) begin
      nack_turn_q <= 1'b1;
    end
  end

  assign rx_ready = !sweep_i && rx_valid && !nk_valid_q && (!rx_is_ack || ack_ready_i);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_done_queue, done_count <= ($clog2(DONE_DEPTH + 1))'(DONE_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_one_take, $onehot0({td_ready, done_q_pop, exp_ready && exp_useful,
                                    job_take && (job.kind == J_NACK)}), clk_i, rst_ni)
  `HRM_ASSERT(a_nack_held_class, nk_valid_q |-> !rx_ready && !ack_valid_o, clk_i, rst_ni)

endmodule
