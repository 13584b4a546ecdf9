// =============================================================================
// hrm_order_props.sv : RSN order of target deliveries
// =============================================================================

module hrm_order_props
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          req_valid_o,
    input logic          req_ready_i,
    input logic          req_last_o,
    input tgt_req_meta_t req_meta_o,
    input logic          rsp_valid_i,
    input logic          rsp_ready_o,
    input tgt_rsp_t      rsp_i
);

  // Delivery record per connection
  seq_t last_q[NUM_CONN];
  seq_t refused_q[NUM_CONN];
  logic [NUM_CONN-1:0] have_q, pending_q;
  logic in_pkt_q;

  // RSN and order flag of each handle out at the ULP
  seq_t handle_rsn[logic [31:0]];
  logic handle_ordered[logic [31:0]];
  logic ans_known, ans_ordered;
  seq_t ans_rsn;

  logic deliver, answer_rnr, in_order;
  conn_t conn;
  seq_t rsn, next;

  assign deliver    = req_valid_o && req_ready_i && !in_pkt_q;
  assign answer_rnr = rsp_valid_i && rsp_ready_o && (rsp_i.status == TRSP_RNR);
  assign conn       = req_meta_o.conn;
  assign rsn        = req_meta_o.rsn;
  assign next       = last_q[conn] + 1'b1;

  // Continue the sequence, skip ahead over filled RSNs, or restart at the
  // lowest RSN refused since
  assign in_order = !have_q[conn] || (rsn == next) || seq_lt(next, rsn) ||
                    (pending_q[conn] && (rsn == refused_q[conn]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pkt_q  <= 1'b0;
      have_q    <= '0;
      pending_q <= '0;
    end else begin
      if (req_valid_o && req_ready_i) in_pkt_q <= !req_last_o;
      if (deliver && req_meta_o.ordered) begin
        have_q[conn] <= 1'b1;
        last_q[conn] <= rsn;
        if (pending_q[conn] && (rsn == refused_q[conn])) pending_q[conn] <= 1'b0;
      end
      if (answer_rnr && ans_known && ans_ordered) begin
        if (!pending_q[rsp_i.conn] || seq_lt(ans_rsn, refused_q[rsp_i.conn])) begin
          refused_q[rsp_i.conn] <= ans_rsn;
        end
        pending_q[rsp_i.conn] <= 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (deliver) begin
      handle_rsn[32'(req_meta_o.handle)]     = rsn;
      handle_ordered[32'(req_meta_o.handle)] = req_meta_o.ordered;
    end
  end

  always_comb begin
    ans_known   = 1'b0;
    ans_ordered = 1'b0;
    ans_rsn     = '0;
    if (handle_rsn.exists(32'(rsp_i.handle))) begin
      ans_known   = 1'b1;
      ans_ordered = handle_ordered[32'(rsp_i.handle)];
      ans_rsn     = handle_rsn[32'(rsp_i.handle)];
    end
  end

  a_order_rsn: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (deliver && req_meta_o.ordered) |-> in_order);

endmodule
