// =============================================================================
// tb_fifo_ram_env.sv : FIFO stimulus and queue model for one depth
// =============================================================================

module tb_fifo_ram_env #(
    parameter int unsigned DEPTH    = 8,
    parameter int unsigned WIDTH    = 67,
    parameter bit          REG_HEAD = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic finished,
    output int   errors,
    output int   checks
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned ROUNDS = 8;
  // Cycles an entry may be held with out_valid low: push to RAM, read, then
  // output register, and none behind a registered head
  localparam int unsigned STARVE_MAX = REG_HEAD ? 0 : 2;
  localparam int unsigned TPUT_SKIP = 8;  // cycles of a full-rate phase before the count

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  if (REG_HEAD) begin : g_head
    hrm_fifo_head #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end else begin : g_ram
    hrm_fifo_ram #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Percent chances of in_valid and out_ready in each phase. The fourth
  // phase runs both at full rate and counts the pops.
  int unsigned in_pct[7] = '{90, 10, 50, 100, 100, 0, 70};
  int unsigned out_pct[7] = '{10, 90, 50, 100, 0, 100, 30};

  int unsigned phase = 0;
  int unsigned phase_cycle = 0;
  int unsigned round = 0;
  bit running = 1'b0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // ===========================================================================
  // Queue model and checks
  // ===========================================================================

  logic [WIDTH-1:0] model[$];
  int unsigned starve = 0;
  int unsigned tput_pops = 0;
  int unsigned tput_cycles = 0;

  localparam string NAME = REG_HEAD ? "head" : "ram";

  task automatic fail(string why);
    errors++;
    if (errors <= 5) $error("%s depth %0d: %s", NAME, DEPTH, why);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    finished = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && start && !finished) begin
      running <= 1'b1;

      // Level and ready against the model
      if (int'(count) != model.size()) begin
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (in_ready != (model.size() < DEPTH)) begin
        fail($sformatf("in_ready %0b with %0d of %0d held", in_ready, model.size(), DEPTH));
      end
      checks++;

      // The head shows the oldest entry whenever it is valid
      if (out_valid && (model.size() != 0) && (out_data !== model[0])) begin
        fail($sformatf("head %h, expected %h", out_data, model[0]));
      end

      // Pop first, so an entry pushed in this cycle is not yet at the head
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          fail("pop from an empty model");
        end else begin
          if (out_data !== model[0]) begin
            fail($sformatf("popped %h, expected %h", out_data, model[0]));
          end
          void'(model.pop_front());
          checks++;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end

      // An entry held in the model appears within the read latency
      if (!out_valid && (int'(count) != 0)) begin
        starve <= starve + 1;
        if (starve >= STARVE_MAX) begin
          fail($sformatf("%0d entries held, out_valid low for %0d cycles", count, starve + 1));
        end
      end else begin
        starve <= 0;
      end

      // Full rate: after a warm-up every cycle pops
      if ((phase == 3) && (phase_cycle >= TPUT_SKIP)) begin
        tput_cycles++;
        if (out_valid && out_ready) tput_pops++;
      end

      // Next stimulus: valid and data hold until taken
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(1, 100) <= in_pct[phase]);
        in_data  <= random_word();
      end
      out_ready <= ($urandom_range(1, 100) <= out_pct[phase]);

      if (phase_cycle == PHASE_CYCLES - 1) begin
        phase_cycle <= 0;
        if (phase == 6) begin
          phase <= 0;
          round <= round + 1;
          if (round == ROUNDS - 1) finished <= 1'b1;
        end else begin
          phase <= phase + 1;
        end
      end else begin
        phase_cycle <= phase_cycle + 1;
      end
    end
  end

  // Full-rate figure, checked once at the end
  always @(posedge finished) begin
    if (tput_pops != tput_cycles) begin
      fail($sformatf("full rate popped %0d in %0d cycles", tput_pops, tput_cycles));
    end
    $display("%s depth %0d: %0d checks, %0d of %0d full-rate cycles popped", NAME, DEPTH, checks,
             tput_pops, tput_cycles);
  end

endmodule
