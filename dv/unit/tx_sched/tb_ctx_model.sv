// =============================================================================
// tb_ctx_model.sv : behavioural tx_ctx store for one client
// =============================================================================

module tb_ctx_model
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN    = 64,
    parameter int unsigned INIT_CYCLES = 40
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  ctx_op_e req_op_i,
    input  conn_t   req_conn_i,
    input  tx_ctx_t req_wdata_i,
    output logic    rsp_valid_o,
    output tx_ctx_t rsp_data_o,
    input  logic    wr_valid_i,
    input  conn_t   wr_conn_i,
    input  tx_ctx_t wr_data_i
);

  // Contents and ownership
  tx_ctx_t mem       [NUM_CONN];
  bit      locked_dut[NUM_CONN];
  bit      locked_tb [NUM_CONN];
  int      rmw_slot  [NUM_CONN];  // cycle of the expected RMW write, or -1

  typedef struct {
    ctx_op_e op;
    int      conn;
    tx_ctx_t wdata;
  } req_s;

  typedef struct {
    int      t;
    int      conn;
    ctx_op_e op;
    tx_ctx_t data;
  } rsp_s;

  req_s    pend           [$];
  rsp_s    rsps           [$];
  int      cyc;
  int      last_rsp_t;
  int      init_cnt;
  int      errors;
  int      ready_pct = 80;
  int      served_locks;
  int      lock_waits;

  // Hook for the testbench: the last LOCK served
  int      last_lock_conn;
  tx_ctx_t last_lock_data;
  bit      lock_served;

  function automatic void fail(string msg);
    errors++;
    $error("ctx model: %s", msg);
  endfunction

  // Backdoor for the testbench's own clients, used at the falling edge
  function automatic bit try_lock(int c);
    if (locked_dut[c] || locked_tb[c] || (rmw_slot[c] >= 0) || !init_done_o) return 1'b0;
    locked_tb[c] = 1'b1;
    return 1'b1;
  endfunction

  function automatic void unlock(int c);
    if (!locked_tb[c]) fail($sformatf("testbench unlock of %0d not held", c));
    locked_tb[c] = 1'b0;
  endfunction

  function automatic void clear_all();
    for (int c = 0; c < NUM_CONN; c++) begin
      mem[c]        = '0;
      locked_dut[c] = 1'b0;
      locked_tb[c]  = 1'b0;
      rmw_slot[c]   = -1;
    end
    pend.delete();
    rsps.delete();
  endfunction

  initial begin
    clear_all();
    errors = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_all();
      cyc         = 0;
      last_rsp_t  = 0;
      init_cnt    = 0;
      lock_served = 1'b0;
      init_done_o <= 1'b0;
      req_ready_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      rsp_data_o  <= '0;
    end else begin
      cyc++;
      lock_served = 1'b0;

      // Write-back from the client
      if (wr_valid_i) begin
        int c;
        c = int'(wr_conn_i);
        if (c >= NUM_CONN) begin
          fail($sformatf("write to connection %0d out of range", c));
        end else if (locked_dut[c]) begin
          mem[c]        = wr_data_i;
          locked_dut[c] = 1'b0;
        end else if (rmw_slot[c] == cyc) begin
          mem[c]      = wr_data_i;
          rmw_slot[c] = -1;
        end else begin
          fail($sformatf("write to connection %0d without LOCK or RMW slot", c));
        end
      end
      for (int c = 0; c < NUM_CONN; c++) begin
        if ((rmw_slot[c] >= 0) && (rmw_slot[c] < cyc)) rmw_slot[c] = -1;
      end

      // Accept
      if (req_valid_i && req_ready_o) begin
        req_s r;
        r.op    = req_op_i;
        r.conn  = int'(req_conn_i);
        r.wdata = req_wdata_i;
        if (r.conn >= NUM_CONN) begin
          fail($sformatf("request for connection %0d out of range", r.conn));
          r.conn = 0;
        end
        if (locked_dut[r.conn]) begin
          fail($sformatf("client requests connection %0d it holds locked", r.conn));
        end
        foreach (pend[i]) begin
          if ((pend[i].conn == r.conn) && (pend[i].op == CTX_LOCK) && (r.op == CTX_LOCK)) begin
            fail($sformatf("client queues a second LOCK of connection %0d", r.conn));
          end
        end
        pend.push_back(r);
      end

      // Serve the oldest request once its connection is free
      if (pend.size() > 0) begin
        int c;
        c = pend[0].conn;
        if (locked_dut[c] || locked_tb[c] || (rmw_slot[c] >= 0)) begin
          lock_waits++;
        end else begin
          req_s r;
          r = pend.pop_front();
          if (r.op == CTX_WRITE) begin
            mem[c] = r.wdata;
          end else begin
            rsp_s s;
            int   lat;
            lat = 2 + ($urandom % 2);
            s.t = (cyc + lat - 1 > last_rsp_t) ? cyc + lat - 1 : last_rsp_t + 1;
            s.conn = c;
            s.op = r.op;
            s.data = mem[c];
            last_rsp_t = s.t;
            rsps.push_back(s);
            if (r.op == CTX_LOCK) begin
              locked_dut[c] = 1'b1;
              served_locks++;
              lock_served    = 1'b1;
              last_lock_conn = c;
              last_lock_data = mem[c];
            end else if (r.op == CTX_RMW) begin
              rmw_slot[c] = s.t + 1 + CTX_RMW_GAP;
            end
          end
        end
      end

      // Respond
      if ((rsps.size() > 0) && (rsps[0].t == cyc)) begin
        rsp_s s;
        s = rsps.pop_front();
        rsp_valid_o <= 1'b1;
        rsp_data_o  <= s.data;
      end else begin
        rsp_valid_o <= 1'b0;
        rsp_data_o  <= 'x;
      end

      // Init sweep, then random backpressure
      if (init_cnt < INIT_CYCLES) begin
        init_cnt++;
        init_done_o <= 1'b0;
        req_ready_o <= 1'b0;
      end else begin
        init_done_o <= 1'b1;
        req_ready_o <= (($urandom % 100) < ready_pct) && (pend.size() < 4);
      end
    end
  end

endmodule
