// =============================================================================
// hrm_order_props.sv : RSN order of target deliveries
// =============================================================================

module hrm_order_props
  import hrm_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          rx_valid_i,
    input logic          rx_ready_o,
    input logic          rx_last_i,
    input rx_pkt_meta_t  rx_meta_i,
    input logic          req_valid_o,
    input logic          req_ready_i,
    input logic          req_last_o,
    input tgt_req_meta_t req_meta_o,
    input logic          rsp_valid_i,
    input logic          rsp_ready_o,
    input tgt_rsp_t      rsp_i,

    // Pull answered by its target timer
    input logic        tmo_valid_i,
    input tgt_handle_t tmo_handle_i
);

  // Delivery record per connection, indexed by the full connection field
  seq_t last_q[CONN_MAX];
  seq_t refused_q[CONN_MAX];
  logic [CONN_MAX-1:0] have_q, pending_q, broken_q;
  logic in_pkt_q;

  // A new generation restarts the record at its first RSN. Deliveries of
  // the old generation still in flight are not checked until then.
  gen_t gen_q[CONN_MAX];
  seq_t first_q[CONN_MAX];
  logic [CONN_MAX-1:0] seen_q, fresh_q;
  logic in_rx_q, intake, new_gen;
  conn_t rx_conn;

  assign rx_conn = rx_meta_i.conn;
  assign intake  = rx_valid_i && rx_ready_o && !in_rx_q;
  assign new_gen = intake && (!seen_q[rx_conn] || (gen_q[rx_conn] != rx_meta_i.gen));

  // RSN, connection and order flag of each handle out at the ULP, and
  // whether it is still unanswered. An answer to a handle answered before,
  // by the ULP or by its target timer, is stale and changes nothing, and so
  // is an answer to a request of an earlier generation (interface sections
  // 5.1 and 9.12).
  seq_t  handle_rsn[logic [31:0]];
  conn_t handle_conn[logic [31:0]];
  logic  handle_ordered[logic [31:0]];
  logic  handle_open[logic [31:0]];
  logic ans_known, ans_ordered;
  seq_t ans_rsn;

  logic deliver, answer_rnr, answer_other, in_order;
  conn_t conn;
  seq_t rsn, next;

  assign deliver = req_valid_o && req_ready_i && !in_pkt_q;
  assign answer_rnr = rsp_valid_i && rsp_ready_o && (rsp_i.status == TRSP_RNR);
  assign answer_other = rsp_valid_i && rsp_ready_o && (rsp_i.status != TRSP_RNR);
  assign conn = req_meta_o.conn;
  assign rsn = req_meta_o.rsn;
  assign next = last_q[conn] + 1'b1;

  // Continue the sequence, skip ahead over filled RSNs, or restart at the
  // lowest RSN refused since. A ULP that accepts a later request while an
  // earlier one stands refused breaks the ordered-RNR rule, and the
  // connection is not checked again until its next generation.
  assign in_order = !have_q[conn] || fresh_q[conn] || broken_q[conn] || (rsn == next) ||
                    seq_lt(next, rsn) || (pending_q[conn] && (rsn == refused_q[conn]));

  // The refused RSN delivered again, which ends its refusal. An RNR taken
  // in the same cycle starts a new refusal rather than adding to the old one.
  logic settle, settle_rsp;

  assign settle = deliver && req_meta_o.ordered && !(fresh_q[conn] && (rsn != first_q[conn])) &&
                  pending_q[conn] && (rsn == refused_q[conn]);
  assign settle_rsp = settle && (conn == rsp_i.conn);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pkt_q  <= 1'b0;
      in_rx_q   <= 1'b0;
      have_q    <= '0;
      pending_q <= '0;
      broken_q  <= '0;
      seen_q    <= '0;
      fresh_q   <= '0;
    end else begin
      if (req_valid_o && req_ready_i) in_pkt_q <= !req_last_o;
      if (rx_valid_i && rx_ready_o) in_rx_q <= !rx_last_i;
      if (deliver && req_meta_o.ordered && !(fresh_q[conn] && (rsn != first_q[conn]))) begin
        have_q[conn]  <= 1'b1;
        fresh_q[conn] <= 1'b0;
        last_q[conn]  <= rsn;
        if (settle) pending_q[conn] <= 1'b0;
      end
      if (new_gen) begin
        seen_q[rx_conn]    <= 1'b1;
        gen_q[rx_conn]     <= rx_meta_i.gen;
        first_q[rx_conn]   <= rx_meta_i.rsn;
        fresh_q[rx_conn]   <= 1'b1;
        pending_q[rx_conn] <= 1'b0;
        broken_q[rx_conn]  <= 1'b0;
      end
      if (answer_rnr && ans_known && ans_ordered) begin
        if (!pending_q[rsp_i.conn] || settle_rsp || seq_lt(ans_rsn, refused_q[rsp_i.conn])) begin
          refused_q[rsp_i.conn] <= ans_rsn;
        end
        pending_q[rsp_i.conn] <= 1'b1;
      end
      if (answer_other && ans_known && ans_ordered && pending_q[rsp_i.conn] &&
          seq_lt(refused_q[rsp_i.conn], ans_rsn)) begin
        broken_q[rsp_i.conn] <= 1'b1;
      end
    end
  end

  // The timer takes a pull in the match stage, after any answer taken in
  // an earlier cycle, so in a shared cycle the timer answers first. The
  // first packet of a new generation closes every handle of its
  // connection, and an ordered delivery of the old generation still in
  // flight after it opens none.
  always @(posedge clk_i) begin
    if (new_gen) begin
      foreach (handle_open[h]) if (handle_conn[h] == rx_conn) handle_open[h] = 1'b0;
    end
    if (rsp_valid_i && rsp_ready_o) handle_open[32'(rsp_i.handle)] = 1'b0;
    if (tmo_valid_i) handle_open[32'(tmo_handle_i)] = 1'b0;
    if (deliver) begin
      handle_rsn[32'(req_meta_o.handle)]     = rsn;
      handle_conn[32'(req_meta_o.handle)]    = conn;
      handle_ordered[32'(req_meta_o.handle)] = req_meta_o.ordered;
      handle_open[32'(req_meta_o.handle)]    = !(req_meta_o.ordered && fresh_q[conn] && (rsn != first_q[conn]));
    end
  end

  always_comb begin
    ans_known   = 1'b0;
    ans_ordered = 1'b0;
    ans_rsn     = '0;
    if (handle_open.exists(32'(rsp_i.handle)) && handle_open[32'(rsp_i.handle)] &&
        !(tmo_valid_i && (tmo_handle_i == rsp_i.handle))) begin
      ans_known   = 1'b1;
      ans_ordered = handle_ordered[32'(rsp_i.handle)];
      ans_rsn     = handle_rsn[32'(rsp_i.handle)];
    end
  end

  a_order_rsn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (deliver && req_meta_o.ordered) |-> in_order)
  else
    $error(
        "%m: connection %0d RSN %0d after %0d, lowest refused %0d (%0b)",
        conn,
        rsn,
        last_q[conn],
        refused_q[conn],
        pending_q[conn]
    );

endmodule
