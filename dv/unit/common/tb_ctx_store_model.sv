// =============================================================================
// tb_ctx_store_model.sv : behavioural context store for unit testbenches
// =============================================================================

// Model arithmetic mixes int with the narrower port fields
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_ctx_store_model
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN    = 64,
    parameter int unsigned WIDTH       = 64,
    parameter int unsigned CLIENTS     = 1,
    parameter int unsigned LAT_MIN     = 3,
    parameter int unsigned LAT_MAX     = 3,
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned READY_PCT   = 80,
    parameter int unsigned STALL_PCT   = 10,
    parameter int unsigned INIT_CYCLES = 0,
    parameter bit          LOG         = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    [CLIENTS-1:0]            req_valid_i,
    output logic    [CLIENTS-1:0]            req_ready_o,
    input  ctx_op_e [CLIENTS-1:0]            req_op_i,
    input  conn_t   [CLIENTS-1:0]            req_conn_i,
    input  logic    [CLIENTS-1:0][WIDTH-1:0] req_wdata_i,

    output logic [CLIENTS-1:0]            rsp_valid_o,
    output logic [CLIENTS-1:0][WIDTH-1:0] rsp_data_o,

    input logic  [CLIENTS-1:0]            wr_valid_i,
    input conn_t [CLIENTS-1:0]            wr_conn_i,
    input logic  [CLIENTS-1:0][WIDTH-1:0] wr_data_i,

    output logic init_done_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  // Every time below counts clock edges since reset. A response due at edge
  // t is driven after edge t-1 and sampled by the client at edge t. An RMW
  // write-back is due at edge t + CTX_RMW_GAP.
  typedef struct {
    ctx_op_e          op;
    int               conn;
    logic [WIDTH-1:0] wdata;
  } request_t;

  typedef struct {
    ctx_op_e op;
    int      conn;
    longint  due;
  } response_t;

  typedef struct {
    int     client;
    int     conn;
    longint slot;
  } rmw_slot_t;

  logic      [WIDTH-1:0] mem                   [NUM_CONN];
  request_t              queue                 [ CLIENTS] [$];
  response_t             pending               [ CLIENTS] [$];
  int                    lock_owner            [int];
  rmw_slot_t             rmw_slots             [       $];
  bit                    tb_held               [int];
  longint                last_due              [ CLIENTS];
  bit                    head_checked          [ CLIENTS];
  longint                edge_count;
  int                    init_count;
  int                    errors;
  longint                grants                [ CLIENTS];
  longint                waits;

  // Backpressure, which a testbench may change at run time
  int                    ready_pct = READY_PCT;
  int                    stall_pct = STALL_PCT;

  // The last LOCK granted, and whether it was granted at the last edge
  int                    last_lock_conn;
  logic      [WIDTH-1:0] last_lock_data;
  bit                    lock_granted;

  // Event log for testbench models, in commit order: kind 0 grant,
  // 1 response, 2 write, 3 skipped RMW write-back
  int                    ev_kind               [       $];
  int                    ev_client             [       $];
  int                    ev_conn               [       $];
  longint                ev_cyc                [       $];
  logic      [WIDTH-1:0] ev_data               [       $];

  initial begin
    errors = 0;
    waits  = 0;
    for (int c = 0; c < NUM_CONN; c++) mem[c] = '0;
  end

  function automatic void fail(string msg);
    errors++;
    $error("context store model: %s", msg);
  endfunction

  function automatic void log_event(int kind, int client, int conn, logic [WIDTH-1:0] data);
    if (LOG) begin
      ev_kind.push_back(kind);
      ev_client.push_back(client);
      ev_conn.push_back(conn);
      ev_cyc.push_back(edge_count);
      ev_data.push_back(data);
    end
  endfunction

  // ===========================================================================
  // Backdoor for the testbench
  // ===========================================================================

  function automatic logic [WIDTH-1:0] bd_read(int conn);
    return mem[conn];
  endfunction

  function automatic void bd_write(int conn, logic [WIDTH-1:0] data);
    mem[conn] = data;
  endfunction

  // A client may keep several RMWs of one connection in flight, so the
  // write-back slots form a list rather than one entry per connection
  function automatic bit rmw_busy(int conn, int other_than);
    foreach (rmw_slots[i]) begin
      if ((rmw_slots[i].conn == conn) && (rmw_slots[i].client != other_than)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit take_rmw_slot(int client, int conn);
    foreach (rmw_slots[i]) begin
      if ((rmw_slots[i].client == client) && (rmw_slots[i].conn == conn) &&
          (rmw_slots[i].slot == edge_count)) begin
        rmw_slots.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit is_locked(int conn);
    return lock_owner.exists(conn) || tb_held.exists(conn);
  endfunction

  // A lock taken by the testbench itself, which holds off every client
  function automatic bit tb_lock(int conn);
    if (!init_done_o || lock_owner.exists(conn) || rmw_busy(conn, -1) || tb_held.exists(conn)) begin
      return 1'b0;
    end
    tb_held[conn] = 1'b1;
    return 1'b1;
  endfunction

  function automatic void tb_unlock(int conn);
    if (!tb_held.exists(conn)) fail($sformatf("testbench unlock of connection %0d not held", conn));
    tb_held.delete(conn);
  endfunction

  // A client may read a connection it holds locked, and gets the value from
  // before its lock
  function automatic bit blocked(int client, ctx_op_e op, int conn);
    if (tb_held.exists(conn)) return 1'b1;
    if (lock_owner.exists(conn) && !((op == CTX_READ) && (lock_owner[conn] == client))) return 1'b1;
    return rmw_busy(conn, client);
  endfunction

  function automatic void clear_all();
    for (int c = 0; c < CLIENTS; c++) begin
      queue[c].delete();
      pending[c].delete();
      last_due[c] = 0;
      head_checked[c] = 1'b0;
      grants[c]   = 0;
    end
    lock_owner.delete();
    rmw_slots.delete();
    tb_held.delete();
    ev_kind.delete();
    ev_client.delete();
    ev_conn.delete();
    ev_cyc.delete();
    ev_data.delete();
  endfunction

  // ===========================================================================
  // Store
  // ===========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_all();
      for (int c = 0; c < NUM_CONN; c++) mem[c] = '0;
      edge_count = 0;
      init_count = 0;
      req_ready_o <= '0;
      rsp_valid_o <= '0;
      rsp_data_o  <= '0;
      init_done_o <= 1'b0;
    end else begin
      bit bank_used[2];
      edge_count++;
      lock_granted = 1'b0;
      bank_used[0] = 1'b0;
      bank_used[1] = 1'b0;

      // Own-lock check on each queue head, against the locks held in the
      // cycle that ends here. The real store checks the request its bank
      // sees, so a request queued behind its own LOCK is caught as well.
      for (int c = 0; c < CLIENTS; c++) begin
        if ((queue[c].size() != 0) && !head_checked[c]) begin
          request_t r;
          r = queue[c][0];
          head_checked[c] = 1'b1;
          if ((r.op != CTX_READ) && lock_owner.exists(r.conn) && (lock_owner[r.conn] == c)) begin
            fail($sformatf("client %0d requests connection %0d it holds locked", c, r.conn));
          end
        end
      end

      // Write-backs of the cycle that ends here
      for (int c = 0; c < CLIENTS; c++) begin
        if (wr_valid_i[c]) begin
          int conn;
          conn = int'(wr_conn_i[c]);
          if (conn >= NUM_CONN) begin
            fail($sformatf("client %0d writes connection %0d out of range", c, conn));
          end else if (take_rmw_slot(c, conn)) begin
            mem[conn] = wr_data_i[c];
            log_event(2, c, conn, wr_data_i[c]);
          end else if (lock_owner.exists(conn) && (lock_owner[conn] == c)) begin
            lock_owner.delete(conn);
            mem[conn] = wr_data_i[c];
            log_event(2, c, conn, wr_data_i[c]);
          end else begin
            fail($sformatf("client %0d writes connection %0d with no lock or RMW slot", c, conn));
          end
        end
      end

      // RMW slots that passed without a write
      for (int i = 0; i < rmw_slots.size();) begin
        if (rmw_slots[i].slot <= edge_count) begin
          log_event(3, rmw_slots[i].client, rmw_slots[i].conn, '0);
          rmw_slots.delete(i);
        end else begin
          i++;
        end
      end

      // Grants, the lower client first, one per bank
      for (int c = 0; c < CLIENTS; c++) begin
        if (queue[c].size() != 0) begin
          request_t r;
          int bank;
          r    = queue[c][0];
          bank = r.conn % 2;
          if (bank_used[bank] || blocked(c, r.op, r.conn) ||
              ($urandom_range(0, 99) < stall_pct)) begin
            waits++;
          end else begin
            bank_used[bank] = 1'b1;
            void'(queue[c].pop_front());
            head_checked[c] = 1'b0;
            grants[c]++;
            log_event(0, c, r.conn, '0);
            if (r.op == CTX_WRITE) begin
              mem[r.conn] = r.wdata;
              log_event(2, c, r.conn, r.wdata);
            end else begin
              response_t p;
              p.op   = r.op;
              p.conn = r.conn;
              p.due  = edge_count + longint'($urandom_range(LAT_MIN, LAT_MAX));
              if (p.due <= last_due[c]) p.due = last_due[c] + 1;
              last_due[c] = p.due;
              pending[c].push_back(p);
              if (r.op == CTX_LOCK) begin
                lock_owner[r.conn] = c;
                lock_granted       = 1'b1;
                last_lock_conn     = r.conn;
                last_lock_data     = mem[r.conn];
              end
              if (r.op == CTX_RMW) begin
                rmw_slot_t s;
                s.client = c;
                s.conn   = r.conn;
                s.slot   = p.due + longint'(CTX_RMW_GAP);
                rmw_slots.push_back(s);
              end
            end
          end
        end
      end

      // Requests taken at this edge
      for (int c = 0; c < CLIENTS; c++) begin
        if (req_valid_i[c] && req_ready_o[c]) begin
          request_t r;
          r.op    = req_op_i[c];
          r.conn  = int'(req_conn_i[c]);
          r.wdata = req_wdata_i[c];
          if (r.conn >= NUM_CONN) begin
            fail($sformatf("client %0d requests connection %0d out of range", c, r.conn));
          end else begin
            queue[c].push_back(r);
          end
        end
      end

      // Responses sampled at the next edge, holding every write up to now
      for (int c = 0; c < CLIENTS; c++) begin
        rsp_valid_o[c] <= 1'b0;
        if ((pending[c].size() != 0) && (pending[c][0].due == edge_count + 1)) begin
          response_t p;
          p = pending[c].pop_front();
          rsp_valid_o[c] <= 1'b1;
          rsp_data_o[c]  <= mem[p.conn];
          log_event(1, c, p.conn, mem[p.conn]);
        end
      end

      // Init, then registered ready with random backpressure
      if (init_count < int'(INIT_CYCLES)) begin
        init_count++;
        init_done_o <= 1'b0;
        req_ready_o <= '0;
      end else begin
        init_done_o <= 1'b1;
        for (int c = 0; c < CLIENTS; c++) begin
          req_ready_o[c] <= (queue[c].size() < int'(QUEUE_DEPTH)) &&
              ($urandom_range(0, 99) < ready_pct);
        end
      end
    end
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
