// =============================================================================
// tb_ctx_model.sv : behavioural context store for one client
// =============================================================================

module tb_ctx_model
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN  = 64,
    parameter int unsigned WIDTH     = 64,
    parameter int unsigned READY_PCT = 70
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                init_done_i,
    input  logic                req_valid_i,
    output logic                req_ready_o,
    input  ctx_op_e             req_op_i,
    input  conn_t               req_conn_i,
    input  logic    [WIDTH-1:0] req_wdata_i,
    output logic                rsp_valid_o,
    output logic    [WIDTH-1:0] rsp_data_o,
    input  logic                wr_valid_i,
    input  conn_t               wr_conn_i,
    input  logic    [WIDTH-1:0] wr_data_i
);

  // Responses come in request order after two to four cycles. Data is
  // read when the response leaves, so it holds every earlier write.
  typedef struct {
    longint  due;
    int      conn;
    ctx_op_e op;
  } pending_t;

  logic     [WIDTH-1:0] mem        [NUM_CONN];
  bit                   locked     [NUM_CONN];
  longint               rmw_due    [NUM_CONN];
  pending_t             pendq      [       $];
  longint               cycle;
  longint               last_due;
  int                   errors;
  int                   accepted;
  bit                   hold_ready;

  initial begin
    errors     = 0;
    accepted   = 0;
    hold_ready = 0;
    for (int c = 0; c < NUM_CONN; c++) begin
      mem[c]     = '0;
      locked[c]  = 0;
      rmw_due[c] = -1;
    end
  end

  function automatic bit busy(int conn);
    return locked[conn] || (rmw_due[conn] >= cycle);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    pending_t p;
    int wc, rc;
    wc = int'(wr_conn_i);
    rc = int'(req_conn_i);
    if (!rst_ni) begin
      req_ready_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      pendq.delete();
      cycle <= 0;
      last_due = 0;
      for (int c = 0; c < NUM_CONN; c++) begin
        locked[c]  = 0;
        rmw_due[c] = -1;
      end
    end else begin
      cycle <= cycle + 1;

      // Write-backs
      if (wr_valid_i) begin
        if (wc >= int'(NUM_CONN)) begin
          $error("ctx model: write to connection %0d out of range", wr_conn_i);
          errors++;
        end else if (locked[wc]) begin
          locked[wc] = 0;
          mem[wc]    = wr_data_i;
        end else if (rmw_due[wc] == cycle) begin
          rmw_due[wc] = -1;
          mem[wc]     = wr_data_i;
        end else begin
          $error("ctx model: write-back to connection %0d without a lock or RMW slot", wr_conn_i);
          errors++;
        end
      end

      // Requests
      if (req_valid_i && req_ready_o) begin
        accepted++;
        if (rc >= int'(NUM_CONN)) begin
          $error("ctx model: request for connection %0d out of range", req_conn_i);
          errors++;
        end else if (busy(rc)) begin
          $error("ctx model: request for connection %0d while it is locked", req_conn_i);
          errors++;
        end else if (req_op_i == CTX_WRITE) begin
          mem[rc] = req_wdata_i;
        end else begin
          p.conn = rc;
          p.op   = req_op_i;
          p.due  = cycle + longint'($urandom_range(2, 4));
          if (p.due <= last_due) p.due = last_due + 1;
          last_due = p.due;
          if (req_op_i == CTX_LOCK) locked[rc] = 1;
          if (req_op_i == CTX_RMW) rmw_due[rc] = p.due + longint'(CTX_RMW_GAP);
          pendq.push_back(p);
        end
      end

      // Responses
      rsp_valid_o <= 1'b0;
      if ((pendq.size() != 0) && (pendq[0].due <= cycle + 1)) begin
        p = pendq.pop_front();
        rsp_valid_o <= 1'b1;
        rsp_data_o  <= mem[p.conn];
      end

      req_ready_o <= init_done_i && !hold_ready && ($urandom_range(0, 99) < READY_PCT);
    end
  end

endmodule
