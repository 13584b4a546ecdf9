// =============================================================================
// tb_ctx_store.sv : behavioural connection context store for unit tests
// =============================================================================

// Model arithmetic mixes int with narrower fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_ctx_store
  import hrm_pkg::*;
#(
    parameter int NUM_CONN = 64,
    parameter int WIDTH    = 64,
    parameter int NC       = 1,
    parameter int LAT_MIN  = 1,
    parameter int LAT_MAX  = 4,
    parameter int INIT_CYC = 24
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic    [NC-1:0]            req_valid,
    output logic    [NC-1:0]            req_ready,
    input  ctx_op_e [NC-1:0]            req_op,
    input  conn_t   [NC-1:0]            req_conn,
    input  logic    [NC-1:0][WIDTH-1:0] req_wdata,
    output logic    [NC-1:0]            rsp_valid,
    output logic    [NC-1:0][WIDTH-1:0] rsp_data,
    input  logic    [NC-1:0]            wr_valid,
    input  conn_t   [NC-1:0]            wr_conn,
    input  logic    [NC-1:0][WIDTH-1:0] wr_data,
    output logic                        init_done
);

  // Event log read by the testbench models, in commit order:
  // kind 0 grant, 1 response, 2 write, 3 skipped write
  int                 ev_kind  [$];
  int                 ev_client[$];
  int                 ev_conn  [$];
  longint             ev_cyc   [$];
  logic   [WIDTH-1:0] ev_data  [$];

  function automatic void log_ev(int k, int c, int conn, longint t, logic [WIDTH-1:0] d);
    ev_kind.push_back(k);
    ev_client.push_back(c);
    ev_conn.push_back(conn);
    ev_cyc.push_back(t);
    ev_data.push_back(d);
  endfunction

  typedef struct {
    ctx_op_e op;
    int      conn;
    longint  rsp_cyc;
  } rq_t;

  typedef struct {
    int     conn;
    longint due;
  } wq_t;

  logic   [WIDTH-1:0] mem            [NUM_CONN];
  rq_t                rq             [      NC]                                                [$];
  wq_t                wq             [      NC]                                                [$];
  int                 busy_owner     [int];  // connection -> client with RMW or LOCK in flight
  int                 busy_count     [int];
  int                 lock_owner     [int];
  longint             last_rsp       [      NC];
  longint             cyc;
  int                 init_cnt;
  bit     [      1:0] bank_stall;
  int                 stall_pct = 20;
  int                 lat_lo = LAT_MIN;
  int                 lat_hi = LAT_MAX;
  int                 errors;
  longint             grants         [      NC];

  function automatic bit blocked(int c, int conn);
    if (lock_owner.exists(conn)) return 1;
    if (busy_owner.exists(conn) && busy_owner[conn] != c) return 1;
    return 0;
  endfunction

  function automatic void bd_write(int conn, logic [WIDTH-1:0] d);
    mem[conn] = d;
  endfunction

  // Ready is computed half a cycle ahead of the edge that samples it
  always @(negedge clk) begin
    logic [NC-1:0] rdy;
    bit taken[2];
    rdy = '0;
    taken[0] = 0;
    taken[1] = 0;
    bank_stall[0] = ($urandom_range(0, 99) < stall_pct);
    bank_stall[1] = ($urandom_range(0, 99) < stall_pct);
    if (rst_n && init_done) begin
      for (int c = 0; c < NC; c++) begin
        int b;
        b = int'(req_conn[c][0]);
        if (req_valid[c] && !taken[b] && !bank_stall[b] && !blocked(c, int'(req_conn[c]))) begin
          rdy[c]   = 1'b1;
          taken[b] = 1;
        end
      end
    end
    req_ready <= rdy;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NC; c++) begin
        rq[c].delete();
        wq[c].delete();
        last_rsp[c] = 0;
      end
      busy_owner.delete();
      busy_count.delete();
      lock_owner.delete();
      rsp_valid <= '0;
      init_done <= 1'b0;
      init_cnt = 0;
      ev_kind.delete();
      ev_client.delete();
      ev_conn.delete();
      ev_cyc.delete();
      ev_data.delete();
    end else begin
      // Grants of the cycle that ends here, data taken before its writes
      for (int c = 0; c < NC; c++) begin
        if (req_valid[c] && req_ready[c]) begin
          rq_t r;
          int  lat;
          r.op   = req_op[c];
          r.conn = int'(req_conn[c]);
          if (r.conn >= NUM_CONN) begin
            $error("tb_ctx_store: connection %0d out of range", r.conn);
            errors++;
          end
          lat = $urandom_range(lat_lo, lat_hi);
          r.rsp_cyc = (cyc + lat > last_rsp[c] + 1) ? cyc + lat : last_rsp[c] + 1;
          grants[c]++;
          log_ev(0, c, r.conn, cyc, '0);
          if (r.op == CTX_WRITE) begin
            mem[r.conn] = req_wdata[c];
            log_ev(2, c, r.conn, cyc, req_wdata[c]);
          end else begin
            last_rsp[c] = r.rsp_cyc;
            rq[c].push_back(r);
            if (r.op != CTX_READ) begin
              busy_owner[r.conn] = c;
              busy_count[r.conn] = busy_count.exists(r.conn) ? busy_count[r.conn] + 1 : 1;
            end
            if (r.op == CTX_LOCK) lock_owner[r.conn] = c;
          end
        end
      end

      // Write-backs of this cycle
      for (int c = 0; c < NC; c++) begin
        bit rmw_due;
        rmw_due = (wq[c].size() > 0) && (wq[c][0].due == cyc);
        if (wr_valid[c]) begin
          int conn;
          conn = int'(wr_conn[c]);
          if (rmw_due) begin
            if (wq[c][0].conn != conn) begin
              $error("tb_ctx_store: client %0d wrote %0d, RMW was for %0d", c, conn, wq[c][0].conn);
              errors++;
            end
            void'(wq[c].pop_front());
          end else if (lock_owner.exists(conn) && lock_owner[conn] == c) begin
            lock_owner.delete(conn);
          end else begin
            $error("tb_ctx_store: client %0d write to %0d at cycle %0d not expected", c, conn, cyc);
            errors++;
          end
          if (busy_count.exists(conn)) begin
            busy_count[conn]--;
            if (busy_count[conn] == 0) begin
              busy_count.delete(conn);
              busy_owner.delete(conn);
            end
          end
          mem[conn] = wr_data[c];
          log_ev(2, c, conn, cyc, wr_data[c]);
        end else if (rmw_due) begin
          int conn;
          conn = wq[c][0].conn;
          void'(wq[c].pop_front());
          if (busy_count.exists(conn)) begin
            busy_count[conn]--;
            if (busy_count[conn] == 0) begin
              busy_count.delete(conn);
              busy_owner.delete(conn);
            end
          end
          log_ev(3, c, conn, cyc, '0);
        end
      end

      // Responses for the next cycle, holding every write made up to this one
      for (int c = 0; c < NC; c++) begin
        rsp_valid[c] <= 1'b0;
        if (rq[c].size() > 0 && rq[c][0].rsp_cyc == cyc + 1) begin
          rq_t r;
          r = rq[c].pop_front();
          rsp_valid[c] <= 1'b1;
          rsp_data[c]  <= mem[r.conn];
          log_ev(1, c, r.conn, cyc + 1, '0);
          if (r.op == CTX_RMW) wq[c].push_back('{r.conn, cyc + 3});
        end
      end

      if (!init_done) begin
        init_cnt++;
        if (init_cnt == 1) begin
          for (int i = 0; i < NUM_CONN; i++) mem[i] = '0;
        end
        if (init_cnt >= INIT_CYC) init_done <= 1'b1;
      end
    end
  end

  initial cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

endmodule

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
