// =============================================================================
// hrm_ctx_props.sv : exclusive updates in the context store
// =============================================================================

module hrm_ctx_props
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CLIENTS = 4
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic    [NUM_CLIENTS-1:0] req_valid_i,
    input logic    [NUM_CLIENTS-1:0] req_ready_o,
    input ctx_op_e [NUM_CLIENTS-1:0] req_op_i,
    input conn_t   [NUM_CLIENTS-1:0] req_conn_i,
    input logic    [NUM_CLIENTS-1:0] rsp_valid_o,
    input logic    [NUM_CLIENTS-1:0] wr_valid_i,
    input conn_t   [NUM_CLIENTS-1:0] wr_conn_i
);

  typedef struct packed {
    ctx_op_e op;
    conn_t   conn;
  } pend_t;

  // Requests owed a response, per client in order
  pend_t pend[NUM_CLIENTS][$];

  // Open updates: RMW write-back slots by cycles since the response, and
  // locks held until their write
  logic [NUM_CLIENTS-1:0] wb1_q, wb2_q;
  conn_t [NUM_CLIENTS-1:0] wb1_conn_q, wb2_conn_q;
  bit held[NUM_CLIENTS][conn_t];

  logic [NUM_CLIENTS-1:0] overlap;
  pend_t [NUM_CLIENTS-1:0] head;

  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      head[c]    = (pend[c].size() != 0) ? pend[c][0] : '0;
      overlap[c] = 1'b0;
      if (rsp_valid_o[c] && (head[c].op != CTX_READ)) begin
        for (int d = 0; d < NUM_CLIENTS; d++) begin
          if (d != c) begin
            if ((wb1_q[d] && (wb1_conn_q[d] == head[c].conn)) ||
                (wb2_q[d] && (wb2_conn_q[d] == head[c].conn)) ||
                held[d].exists(
                    head[c].conn
                )) begin
              overlap[c] = 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        pend[c].delete();
        held[c].delete();
      end
      wb1_q <= '0;
      wb2_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        // A write outside the RMW slot releases a lock
        if (wr_valid_i[c] && !(wb2_q[c] && (wb2_conn_q[c] == wr_conn_i[c]))) begin
          held[c].delete(wr_conn_i[c]);
        end
        if (rsp_valid_o[c] && (pend[c].size() != 0)) begin
          if (head[c].op == CTX_LOCK) held[c][head[c].conn] = 1'b1;
          void'(pend[c].pop_front());
        end
        if (req_valid_i[c] && req_ready_o[c] && (req_op_i[c] != CTX_WRITE)) begin
          pend[c].push_back('{op: req_op_i[c], conn: req_conn_i[c]});
        end
      end
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        wb1_q[c]      <= rsp_valid_o[c] && (head[c].op == CTX_RMW);
        wb1_conn_q[c] <= head[c].conn;
      end
      wb2_q      <= wb1_q;
      wb2_conn_q <= wb1_conn_q;
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    a_ctx_rsp_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o[c] |-> (pend[c].size() != 0));
    a_ctx_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !overlap[c])
    else
      $error("%m: connection %0d answered to client %0d while another holds it", head[c].conn, c);
  end

endmodule
