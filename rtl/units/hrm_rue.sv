// =============================================================================
// hrm_rue.sv : rate-update engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_rue
  import hrm_pkg::*;
  import hrm_rue_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Events from the acknowledgment processor
    input  logic     evt_valid_i,
    output logic     evt_ready_o,
    input  rue_evt_t evt_i,

    // Connection setup resets the engine's state
    input  logic        setup_valid_i,
    output logic        setup_ready_o,
    input  rue_result_t setup_i,

    // Results for the scheduler's parameter RAM
    output logic        res_valid_o,
    input  logic        res_ready_i,
    output rue_result_t res_o,

    output logic              init_done_o,
    output logic [ST_NUM-1:0] stat_inc_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int unsigned IDX_W = (NUM_CONN > 1) ? $clog2(NUM_CONN) : 1;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned PEND_W = $clog2(OUT_DEPTH + 1);

  // Stage numbers: three sample stages, the issue stage, then the loop
  localparam int S_ISSUE = 3;
  localparam int S_READ = 4;  // RAM data valid
  localparam int S_WRITE = 12;  // new state written
  localparam int S_FWD = 13;  // forwarded to S_READ
  localparam int S_LAST = 17;  // result into the output queue
  localparam int NSTAGE = S_LAST + 1;

  // Everything one event carries down the pipeline
  typedef struct packed {
    logic              setup;
    rue_evt_kind_e     kind;
    logic sample;
    logic [IDX_W-1:0]  conn;
    time_t             now;
    logic [11:0]       acked;
    logic [CWND_W-1:0] init_cwnd;
    flow_label_t       init_label;
    time_t             rtt_evt;
    logic [16:0]       rtt_low;
    logic [15:0]       rtt_high_a;
    logic [15:0]       rtt_high_b;
    logic [27:0]       ai_acked;
    logic [19:0]       ai_part_lo;
    logic [19:0]       ai_part_mid;
    logic [19:0]       ai_part_hi;
    logic [23:0]       ai_upper;
    win_work_t [1:0]   win;
    state_t            st;
    state_t            nst;
    time_t             rtt_use;
    time_t             since_dec;
    time_t             since_round;
    logic              can_dec;
    logic              round_end;
    logic              repath;
    logic              eff_fabric;
    logic [CWND_W-1:0] eff;
    logic [3:0]        eff_msb;
    logic              below_one;
    logic [7:0]        eff_idx;
    logic [15:0]       eff_recip;
    logic [31:0]       gap_hi;
    logic [31:0]       gap_lo;
    logic [47:0]       gap_prod;
  } work_t;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  cfg_t                     cfg_q;
  logic        [NSTAGE-1:0] valid_q;
  work_t                    work_q      [NSTAGE];
  work_t                    calc        [NSTAGE];
  logic        [ S_ISSUE:0] load;
  logic        [ S_ISSUE:0] move;
  logic                     issue;
  logic                     hazard;
  logic                     credit_ok;
  logic        [PEND_W-1:0] pending_q;

  logic                     init_done_q;
  logic        [ IDX_W-1:0] sweep_q;

  logic                     in_valid;
  logic                     in_setup;
  logic        [ IDX_W-1:0] in_conn;
  logic                     in_busy;
  logic                     accept;

  state_t                   ram_rdata;
  logic                     ram_we;
  logic        [ IDX_W-1:0] ram_waddr;
  state_t                   ram_wdata;

  logic                     out_push;
  logic                     out_ready;
  rue_result_t              out_data;
  logic                     out_pop;
  logic        [PEND_W-1:0] out_count;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // Registered here so that no stage starts its arithmetic late by the port
  // budget. A change reaches the engine one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  // An event is refused while its connection waits ahead of the issue
  // stage. That bounds the wait of an accepted event to one loop time.
  assign in_setup = setup_valid_i;
  assign in_valid = setup_valid_i || evt_valid_i;
  assign in_conn  = setup_valid_i ? IDX_W'(setup_i.conn) : IDX_W'(evt_i.conn);

  always_comb begin
    in_busy = 1'b0;
    for (int k = 0; k <= S_ISSUE; k++) begin
      if (valid_q[k] && (work_q[k].conn == in_conn)) in_busy = 1'b1;
    end
  end

  assign accept        = init_done_q && in_valid && load[0] && !in_busy;
  assign setup_ready_o = init_done_q && load[0] && !in_busy;
  assign evt_ready_o   = init_done_q && load[0] && !in_busy && !setup_valid_i;

  // Same connection between the read and the write stages
  always_comb begin
    hazard = 1'b0;
    for (int k = S_READ; k < S_WRITE; k++) begin
      if (valid_q[k] && (work_q[k].conn == work_q[S_ISSUE].conn)) hazard = 1'b1;
    end
  end

  assign credit_ok = (pending_q < PEND_W'(OUT_DEPTH));
  assign issue     = valid_q[S_ISSUE] && !hazard && credit_ok;

  always_comb begin
    move[S_ISSUE] = issue;
    load[S_ISSUE] = !valid_q[S_ISSUE] || issue;
    for (int k = S_ISSUE - 1; k >= 0; k--) begin
      move[k] = valid_q[k] && load[k+1];
      load[k] = !valid_q[k] || move[k];
    end
  end

  // ===========================================================================
  // Stage arithmetic
  // ===========================================================================

  hrm_rue_sample #(
      .work_t(work_t)
  ) u_sample (
      .cfg_i    (cfg_q),
      .sample1_i(work_q[0]),
      .sample1_o(calc[1]),
      .sample2_i(work_q[1]),
      .sample2_o(calc[2]),
      .sample3_i(work_q[2]),
      .sample3_o(calc[3]),
      .loop1_i  (work_q[3]),
      .loop1_o  (calc[4])
  );

  // L2: state arrives, forwarded from the write stage when it is younger
  always_comb begin
    work_t w;
    logic [31:0] ratio;
    w = work_q[4];
    if (valid_q[S_FWD] && (work_q[S_FWD].conn == w.conn)) w.st = work_q[S_FWD].nst;
    else w.st = ram_rdata;
    w.win[W_FAB].cwnd  = w.st.fabric;
    w.win[W_HOST].cwnd = w.st.host;
    for (int i = 0; i < 2; i++) begin
      ratio              = w.win[i].ratio_prod >> w.win[i].ratio_shift;
      w.win[i].ratio     = (ratio[31:16] != '0) ? 16'hFFFF : ratio[15:0];
      w.win[i].cwnd_norm = (w.win[i].cwnd < CWND_ONE) ? CWND_ONE : w.win[i].cwnd;
      w.win[i].cwnd_msb  = msb32(32'(w.win[i].cwnd_norm));
    end
    w.since_dec   = w.now - w.st.last_dec;
    w.since_round = w.now - w.st.round_start;
    w.rtt_use     = ((w.kind == RUE_ACK) && w.sample) ? w.rtt_evt : w.st.rtt;
    calc[5]       = w;
  end

  hrm_rue_window #(
      .work_t(work_t)
  ) u_window (
      .cfg_i  (cfg_q),
      .loop3_i(work_q[5]),
      .loop3_o(calc[6]),
      .loop4_i(work_q[6]),
      .loop4_o(calc[7]),
      .loop5_i(work_q[7]),
      .loop5_o(calc[8]),
      .loop6_i(work_q[8]),
      .loop6_o(calc[9]),
      .loop7_i(work_q[9]),
      .loop7_o(calc[10]),
      .loop8_i(work_q[10]),
      .loop8_o(calc[11]),
      .loop9_i(work_q[11]),
      .loop9_o(calc[12])
  );

  hrm_rue_pace #(
      .work_t(work_t)
  ) u_pace (
      .loop10_i(work_q[12]),
      .loop10_o(calc[13]),
      .loop11_i(work_q[13]),
      .loop11_o(calc[14]),
      .loop12_i(work_q[14]),
      .loop12_o(calc[15]),
      .loop13_i(work_q[15]),
      .loop13_o(calc[16]),
      .loop14_i(work_q[16]),
      .loop14_o(calc[17]),
      .last_i  (work_q[S_LAST]),
      .result_o(out_data)
  );

  // Input image of an accepted event
  always_comb begin
    calc[0]       = '0;
    calc[0].setup = in_setup;
    calc[0].conn  = in_conn;
    if (in_setup) begin
      calc[0].kind       = RUE_SETUP;
      calc[0].init_cwnd  = setup_i.cwnd;
      calc[0].init_label = setup_i.flow_label;
    end else begin
      calc[0].kind              = evt_i.kind;
      calc[0].sample            = evt_i.sample_valid;
      calc[0].now               = evt_i.now;
      calc[0].acked             = evt_i.acked;
      calc[0].win[W_FAB].delay  = evt_i.fabric_ns;
      calc[0].win[W_HOST].delay = evt_i.host_ns;
    end
  end

  // ===========================================================================
  // Pipeline state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (load[0]) valid_q[0] <= accept;
      for (int k = 1; k <= S_ISSUE; k++) begin
        if (load[k]) valid_q[k] <= move[k-1];
      end
      valid_q[S_ISSUE+1] <= issue;
      for (int k = S_ISSUE + 2; k < NSTAGE; k++) valid_q[k] <= valid_q[k-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[0] && accept) work_q[0] <= calc[0];
    for (int k = 1; k <= S_ISSUE; k++) begin
      if (load[k] && move[k-1]) work_q[k] <= calc[k];
    end
    for (int k = S_ISSUE + 1; k < NSTAGE; k++) work_q[k] <= calc[k];
  end

  // Results owed to the output queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PEND_W'(issue && !work_q[S_ISSUE].setup) - PEND_W'(out_pop);
    end
  end

  // ===========================================================================
  // State RAM and init sweep
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_q     <= '0;
    end else if (!init_done_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == IDX_W'(NUM_CONN - 1)) init_done_q <= 1'b1;
    end
  end

  assign ram_we    = !init_done_q || valid_q[S_WRITE];
  assign ram_waddr = init_done_q ? work_q[S_WRITE].conn : sweep_q;
  assign ram_wdata = init_done_q ? work_q[S_WRITE].nst : '0;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH($bits(state_t))
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (issue),
      .raddr_i(work_q[S_ISSUE].conn),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================

  assign out_push = valid_q[S_LAST] && !work_q[S_LAST].setup;

  hrm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(rue_result_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_o),
      .count_o    (out_count)
  );

  assign out_pop     = res_valid_o && res_ready_i;
  assign init_done_o = init_done_q;

  always_comb begin
    stat_inc_o             = '0;
    stat_inc_o[ST_RUE_EVT] = accept && !in_setup;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_out_room, out_push |-> out_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_pending_covers_queue, pending_q >= out_count, clk_i, rst_ni)
  `HRM_ASSERT(a_pending_bound, pending_q <= PEND_W'(OUT_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_no_accept_in_init, !init_done_q |-> !evt_ready_o && !setup_ready_o, clk_i, rst_ni)
  `HRM_ASSERT(a_evt_conn_range, evt_valid_i |-> (32'(evt_i.conn) < NUM_CONN), clk_i, rst_ni)
  `HRM_ASSERT(a_setup_conn_range, setup_valid_i |-> (32'(setup_i.conn) < NUM_CONN), clk_i, rst_ni)
  `HRM_ASSERT(a_issue_no_hazard, issue |-> !hazard, clk_i, rst_ni)
  `HRM_ASSERT(a_write_known, valid_q[S_WRITE] |-> !$isunknown(work_q[S_WRITE].nst), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_res, res_valid_o, res_ready_i, res_o, clk_i, rst_ni)

endmodule
