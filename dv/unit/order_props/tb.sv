// =============================================================================
// tb.sv : order checker on planted delivery sequences
// =============================================================================

module tb;
  import hrm_pkg::*;

  localparam int unsigned CASES = 4;

  logic          clk;
  logic          rst_n;
  logic          rx_valid;
  rx_pkt_meta_t  rx_meta;
  logic          req_valid;
  tgt_req_meta_t req_meta;
  logic          rsp_valid;
  tgt_rsp_t      rsp;

  int fired[CASES];
  int want[CASES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrm_order_props u_props (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rx_valid_i  (rx_valid),
      .rx_ready_o  (1'b1),
      .rx_last_i   (1'b1),
      .rx_meta_i   (rx_meta),
      .req_valid_o (req_valid),
      .req_ready_i (1'b1),
      .req_last_o  (1'b1),
      .req_meta_o  (req_meta),
      .rsp_valid_i (rsp_valid),
      .rsp_ready_o (1'b1),
      .rsp_i       (rsp),
      .tmo_valid_i (1'b0),
      .tmo_handle_i('0)
  );

  // The assertion's own condition, counted per case. Case k runs on
  // connection k + 1.
  always @(posedge clk) begin
    if (rst_n && u_props.deliver && req_meta.ordered && !u_props.in_order &&
        req_meta.conn >= 1 && req_meta.conn <= CASES) begin
      fired[req_meta.conn - 1]++;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic intake(int conn, int gen, int rsn);
    @(negedge clk);
    rx_meta      = '0;
    rx_meta.conn = conn_t'(conn);
    rx_meta.gen  = gen_t'(gen);
    rx_meta.rsn  = seq_t'(rsn);
    rx_valid     = 1'b1;
    @(negedge clk);
    rx_valid = 1'b0;
  endtask

  task automatic deliver(int conn, int rsn, int handle);
    @(negedge clk);
    req_meta         = '0;
    req_meta.conn    = conn_t'(conn);
    req_meta.kind    = TREQ_PULL;
    req_meta.ordered = 1'b1;
    req_meta.rsn     = seq_t'(rsn);
    req_meta.handle  = tgt_handle_t'(handle);
    req_valid        = 1'b1;
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic answer(int conn, int handle, bit rnr);
    @(negedge clk);
    rsp        = '0;
    rsp.conn   = conn_t'(conn);
    rsp.handle = tgt_handle_t'(handle);
    rsp.status = rnr ? TRSP_RNR : TRSP_ACCEPT;
    rsp_valid  = 1'b1;
    @(negedge clk);
    rsp_valid = 1'b0;
  endtask

  // RSNs 10 to 12 of generation 1 delivered, 10 refused and the others by
  // the ordered-RNR rule
  task automatic old_refused(int conn);
    int h = 16 * conn;
    intake(conn, 1, 10);
    intake(conn, 1, 11);
    intake(conn, 1, 12);
    deliver(conn, 10, h);
    deliver(conn, 11, h + 1);
    deliver(conn, 12, h + 2);
    answer(conn, h, 1'b1);
  endtask

  initial begin
    rst_n     = 1'b0;
    rx_valid  = 1'b0;
    req_valid = 1'b0;
    rsp_valid = 1'b0;
    rx_meta   = '0;
    req_meta  = '0;
    rsp       = '0;
    foreach (fired[k]) fired[k] = 0;
    $assertoff(0, u_props);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // a delivery that skips the refused RSN
    old_refused(1);
    answer(1, 17, 1'b1);
    answer(1, 18, 1'b1);
    deliver(1, 11, 17);
    want[0] = 1;

    // generation 2 from RSN 500, a stale TRSP_RNR of generation 1 below
    // its refused RSN, then the refused RSN again
    old_refused(2);
    intake(2, 2, 500);
    intake(2, 2, 501);
    deliver(2, 500, 40);
    deliver(2, 501, 41);
    answer(2, 40, 1'b1);
    answer(2, 33, 1'b1);
    answer(2, 41, 1'b1);
    deliver(2, 500, 40);
    deliver(2, 501, 41);
    want[1] = 0;

    // the same, then a delivery that skips the refused RSN of generation 2
    old_refused(3);
    intake(3, 2, 500);
    intake(3, 2, 501);
    deliver(3, 500, 56);
    deliver(3, 501, 57);
    answer(3, 56, 1'b1);
    answer(3, 49, 1'b1);
    answer(3, 57, 1'b1);
    deliver(3, 501, 57);
    want[2] = 1;

    // an old delivery still in flight after the first packet of generation
    // 2, refused by the ULP, then generation 2 refused and delivered again
    intake(4, 1, 10);
    intake(4, 2, 500);
    deliver(4, 10, 64);
    deliver(4, 500, 65);
    answer(4, 64, 1'b1);
    answer(4, 65, 1'b1);
    deliver(4, 500, 65);
    want[3] = 0;

    repeat (4) @(negedge clk);
    begin
      int errors = 0;
      foreach (fired[k]) begin
        $display("case %0d: %0d order breaches flagged, %0d planted", k + 1, fired[k], want[k]);
        if (fired[k] != want[k]) errors++;
      end
      if (errors != 0) $display("TEST FAILED: %0d cases flagged otherwise than planted", errors);
      else $display("TEST PASSED");
    end
    $finish;
  end

endmodule
