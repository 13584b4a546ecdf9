// =============================================================================
// tb_lock_model.sv : behavioural tx_ctx store with adjustable timing
// =============================================================================

module tb_lock_model
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN = 64,
    parameter int unsigned WIDTH    = 64
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                req_valid_i,
    output logic                req_ready_o,
    input  ctx_op_e             req_op_i,
    input  conn_t               req_conn_i,
    output logic                rsp_valid_o,
    output logic    [WIDTH-1:0] rsp_data_o,
    input  logic                wr_valid_i,
    input  conn_t               wr_conn_i,
    input  logic    [WIDTH-1:0] wr_data_i
);

  // Responses come in request order after lat_min to lat_max cycles, read
  // when they leave. A request for a locked connection is a protocol error,
  // because the client holds that lock itself.
  typedef struct {
    longint due;
    int     conn;
  } pending_t;

  logic     [WIDTH-1:0] mem       [NUM_CONN];
  bit                   locked    [NUM_CONN];
  pending_t             pendq     [       $];
  longint               cycle;
  longint               last_due;
  int                   errors;
  int                   ready_pct;
  int                   lat_min;
  int                   lat_max;
  int                   max_locks;

  initial begin
    errors    = 0;
    ready_pct = 70;
    lat_min   = 2;
    lat_max   = 4;
    max_locks = 0;
    for (int c = 0; c < NUM_CONN; c++) begin
      mem[c]    = '0;
      locked[c] = 0;
    end
  end

  function automatic int lock_count();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CONN; c++) n += int'(locked[c]);
    return n;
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
      for (int c = 0; c < NUM_CONN; c++) locked[c] = 0;
    end else begin
      cycle <= cycle + 1;

      if (wr_valid_i) begin
        if ((wc >= int'(NUM_CONN)) || !locked[wc]) begin
          $error("lock model: write to connection %0d without its lock", wr_conn_i);
          errors++;
        end else begin
          locked[wc] = 0;
          mem[wc]    = wr_data_i;
        end
      end

      if (req_valid_i && req_ready_o) begin
        if (rc >= int'(NUM_CONN)) begin
          $error("lock model: request for connection %0d out of range", req_conn_i);
          errors++;
        end else if (locked[rc]) begin
          $error("lock model: request for connection %0d while it is locked", req_conn_i);
          errors++;
        end else if (req_op_i != CTX_LOCK) begin
          $error("lock model: operation %0d is not a lock", req_op_i);
          errors++;
        end else begin
          p.conn = rc;
          p.due  = cycle + longint'($urandom_range(lat_min, lat_max));
          if (p.due <= last_due) p.due = last_due + 1;
          last_due   = p.due;
          locked[rc] = 1;
          pendq.push_back(p);
          if (lock_count() > max_locks) max_locks = lock_count();
        end
      end

      rsp_valid_o <= 1'b0;
      if ((pendq.size() != 0) && (pendq[0].due <= cycle + 1)) begin
        p = pendq.pop_front();
        rsp_valid_o <= 1'b1;
        rsp_data_o  <= mem[p.conn];
      end

      req_ready_o <= ($urandom_range(0, 99) < ready_pct);
    end
  end

endmodule
