// =============================================================================
// hrm_lock_props.sv : lock ownership of the scheduler's tx_ctx client
// =============================================================================

module hrm_lock_props
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned NUM_REQ  = 9,
    // Ready cycles a request on a free connection waits at most
    parameter  int unsigned BOUND    = NUM_REQ,
    localparam int unsigned CIW      = $clog2(NUM_CONN)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic  [NUM_REQ-1:0]          req_i,
    input logic  [NUM_REQ-1:0][CIW-1:0] conn_i,
    input logic  [NUM_REQ-1:0]          take_o,
    input logic  [NUM_REQ-1:0]          rsp_o,
    input logic  [NUM_REQ-1:0]          wr_grant_o,
    input logic                         ctx_req_ready_i,
    input logic                         ctx_rsp_valid_i,
    input logic                         ctx_wr_valid_o,
    input conn_t                        ctx_wr_conn_o
);

  // ===========================================================================
  // Holders
  // ===========================================================================

  logic [NUM_REQ-1:0] own_q, clash;
  logic [NUM_REQ-1:0][CIW-1:0] own_conn_q;
  logic shared;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q      <= '0;
      own_conn_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        if (take_o[r]) begin
          own_q[r]      <= 1'b1;
          own_conn_q[r] <= conn_i[r];
        end else if (wr_grant_o[r]) begin
          own_q[r] <= 1'b0;
        end
      end
    end
  end

  // A LOCK taken on a held connection, and two holders of one connection
  always_comb begin
    shared = 1'b0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      clash[r] = 1'b0;
      for (int unsigned o = 0; o < NUM_REQ; o++) begin
        if ((o != r) && own_q[o] && (own_conn_q[o] == conn_i[r])) clash[r] = 1'b1;
        if ((o != r) && own_q[o] && own_q[r] && (own_conn_q[o] == own_conn_q[r])) shared = 1'b1;
      end
    end
  end

  // Ready cycles each request has waited with its connection free
  int unsigned wait_q[NUM_REQ];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < NUM_REQ; r++) wait_q[r] <= 0;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        if (req_i[r] && !take_o[r] && !clash[r] && ctx_req_ready_i) wait_q[r] <= wait_q[r] + 1;
        else wait_q[r] <= 0;
      end
    end
  end

  // ===========================================================================
  // Requesters in take order
  // ===========================================================================

  int unsigned order_q[$];
  logic front_valid;
  int unsigned front_id;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q.delete();
    end else begin
      if (ctx_rsp_valid_i && (order_q.size() != 0)) void'(order_q.pop_front());
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        if (take_o[r]) order_q.push_back(r);
      end
    end
    front_valid = (order_q.size() != 0);
    front_id    = front_valid ? order_q[0] : 0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_lock_one_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !shared);
  a_lock_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_o & clash) == '0);
  a_lock_rsp_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctx_rsp_valid_i |-> (front_valid && (rsp_o == (NUM_REQ'(1) << front_id))));
  a_lock_wr_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_wr_valid_o == (wr_grant_o != '0));

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_req
    // A holder keeps its connection and requests again at its write at most
    a_lock_holder_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      own_q[r] |-> ((conn_i[r] == own_conn_q[r]) && (!req_i[r] || wr_grant_o[r])));
    a_lock_wr_holder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_grant_o[r] |-> (own_q[r] && (ctx_wr_conn_o == conn_t'(own_conn_q[r]))));
    a_lock_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[r] <= BOUND);
  end

endmodule
