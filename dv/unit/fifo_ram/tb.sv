// =============================================================================
// tb.sv : RAM FIFO and registered-head FIFO testbench
// =============================================================================

module tb;

  localparam int unsigned ENVS = 7;
  localparam longint MAX_CYCLES = 100000;

  logic clk;
  logic rst_n;
  logic start;
  logic [ENVS-1:0] finished;
  int errors[ENVS];
  int checks[ENVS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Depths: a power of two, one that is not, and the smallest
  tb_fifo_ram_env #(
      .DEPTH(8),
      .WIDTH(67)
  ) u_env8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .finished(finished[0]),
      .errors  (errors[0]),
      .checks  (checks[0])
  );

  tb_fifo_ram_env #(
      .DEPTH(13),
      .WIDTH(33)
  ) u_env13 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .finished(finished[1]),
      .errors  (errors[1]),
      .checks  (checks[1])
  );

  tb_fifo_ram_env #(
      .DEPTH(4),
      .WIDTH(8)
  ) u_env4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .finished(finished[2]),
      .errors  (errors[2]),
      .checks  (checks[2])
  );

  // Registered head: depths 8 and 2 as in the receive parser, and rings of
  // four and two entries
  tb_fifo_ram_env #(
      .DEPTH   (8),
      .WIDTH   (45),
      .REG_HEAD(1'b1)
  ) u_head8 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .finished(finished[3]),
      .errors  (errors[3]),
      .checks  (checks[3])
  );

  tb_fifo_ram_env #(
      .DEPTH   (5),
      .WIDTH   (16),
      .REG_HEAD(1'b1)
  ) u_head5 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .finished(finished[4]),
      .errors  (errors[4]),
      .checks  (checks[4])
  );

  tb_fifo_ram_env #(
      .DEPTH   (3),
      .WIDTH   (9),
      .REG_HEAD(1'b1)
  ) u_head3 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .finished(finished[5]),
      .errors  (errors[5]),
      .checks  (checks[5])
  );

  tb_fifo_ram_env #(
      .DEPTH   (2),
      .WIDTH   (70),
      .REG_HEAD(1'b1)
  ) u_head2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .finished(finished[6]),
      .errors  (errors[6]),
      .checks  (checks[6])
  );

  initial begin
    int total_errors;
    int total_checks;
    rst_n = 1'b0;
    start = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    start <= 1'b1;

    fork
      wait (&finished);
      begin
        repeat (MAX_CYCLES) @(posedge clk);
        $display("TEST FAILED: timeout with finished %b", finished);
        $error("timeout");
        $finish;
      end
    join_any
    repeat (2) @(posedge clk);

    total_errors = 0;
    total_checks = 0;
    for (int e = 0; e < ENVS; e++) begin
      total_errors += errors[e];
      total_checks += checks[e];
    end
    $display("%0d checks, %0d errors", total_checks, total_errors);
    if (total_checks == 0) begin
      $display("TEST FAILED: nothing checked");
    end else if (total_errors != 0) begin
      $display("TEST FAILED: %0d errors", total_errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
