// =============================================================================
// tb.sv : transmit formatter unit testbench
// =============================================================================

module tb;

  localparam longint MAX_CYCLES = 2_000_000;

  logic   clk;
  longint cycles;
  logic   fin_256;
  logic   fin_512;
  logic   fin_1024;
  int     err_256;
  int     err_512;
  int     err_1024;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // One environment per datapath width, run side by side. The 1024-bit
  // one must keep 95% of the beats busy. The 256-bit one has the small
  // build's credit, which covers 1,000 cycles of latency at its 95 Gb/s
  // goodput target (70% of 136 Gb/s raw, 72% of beats with 4 KB payloads).
  tb_fmt_env #(
      .DATA_W       (256),
      .READ_CREDIT_B(32768),
      .UTIL_MIN     (0.72)
  ) u_env_256 (
      .clk     (clk),
      .finished(fin_256),
      .errors  (err_256)
  );

  tb_fmt_env #(
      .DATA_W       (512),
      .READ_CREDIT_B(65536)
  ) u_env_512 (
      .clk     (clk),
      .finished(fin_512),
      .errors  (err_512)
  );

  tb_fmt_env #(
      .DATA_W       (1024),
      .READ_CREDIT_B(131072),
      .UTIL_MIN     (0.95)
  ) u_env_1024 (
      .clk     (clk),
      .finished(fin_1024),
      .errors  (err_1024)
  );

  // Watchdog and verdict
  initial begin
    cycles = 0;
    while (!((fin_256 === 1'b1) && (fin_512 === 1'b1) && (fin_1024 === 1'b1))
           && (cycles < MAX_CYCLES)) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= MAX_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end else if ((err_256 + err_512 + err_1024) != 0) begin
      $display("TEST FAILED: %0d errors (256: %0d, 512: %0d, 1024: %0d)",
               err_256 + err_512 + err_1024, err_256, err_512, err_1024);
      $fatal(1, "errors");
    end else begin
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
