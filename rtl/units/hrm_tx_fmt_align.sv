// =============================================================================
// hrm_tx_fmt_align.sv : payload realignment of host read data
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_fmt_align
  import hrm_pkg::*;
#(
    parameter int unsigned DATA_W = 256,
    parameter int unsigned MTU    = 9216,
    localparam int unsigned BYTES = DATA_W / 8,
    localparam int unsigned LB    = $clog2(BYTES),
    localparam int unsigned BEAT_W = $clog2(((MTU > 4096) ? MTU : 4096) / BYTES + 3)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // AXI4 read data
    input  logic              m_axi_rvalid_i,
    output logic              m_axi_rready_o,
    input  logic [DATA_W-1:0] m_axi_rdata_i,
    input  logic [       1:0] m_axi_rresp_i,

    // Oldest job not yet through the read data
    input  logic              job_valid_i,
    output logic              job_ready_o,
    input  logic              job_pay_i,
    input  logic [BEAT_W-1:0] job_beats_i,
    input  logic [    LB-1:0] job_rot_i,
    input  logic [    LB-1:0] job_thr_i,
    input  logic              job_skip_i,
    input  logic              job_flush_i,

    // Last host read of a job
    output logic done_valid_o,
    input  logic done_ready_i,
    output logic done_err_o,

    // First read beat of a job taken
    output logic start_o,

    // Realigned payload beats
    output logic              pay_valid_o,
    input  logic              pay_ready_i,
    output logic [DATA_W-1:0] pay_data_o,
    output logic              pay_first_o,
    output logic              pay_last_o,
    output logic              pay_err_o
);

  // Two mux levels of the rotator per register stage
  localparam int unsigned LEVELS = 2;
  localparam int unsigned STAGES = (LB + LEVELS - 1) / LEVELS;

  typedef struct packed {
    logic [LB-1:0]    rot;
    logic [BYTES-1:0] mask;   // bytes taken from the previous beat
    logic             first;
    logic             last;
    logic             skip;   // first beat makes no output
    logic             flush;  // one output after the last beat
    logic             err;
  } tag_t;

  function automatic logic [BYTES-1:0] thermo(logic [LB-1:0] count);
    logic [BYTES-1:0] mask;
    for (int unsigned t = 0; t < BYTES; t++) begin
      mask[t] = (LB'(t) < count);
    end
    return mask;
  endfunction

  // Rotate right by 2^b bytes for each set bit b of the stage's levels
  function automatic logic [DATA_W-1:0] rotate(logic [DATA_W-1:0] data, logic [LB-1:0] rot,
                                               int unsigned low);
    logic [DATA_W-1:0] out;
    out = data;
    for (int unsigned b = 0; b < LB; b++) begin
      if ((b >= low) && (b < low + LEVELS) && rot[b]) begin
        out = (out >> (8 << b)) | (out << (DATA_W - (8 << b)));
      end
    end
    return out;
  endfunction

  function automatic logic [DATA_W-1:0] merge(logic [DATA_W-1:0] prev, logic [DATA_W-1:0] cur,
                                              logic [BYTES-1:0] mask);
    logic [DATA_W-1:0] data;
    for (int unsigned t = 0; t < BYTES; t++) begin
      data[8*t+:8] = mask[t] ? prev[8*t+:8] : cur[8*t+:8];
    end
    return data;
  endfunction

  // ===========================================================================
  // Read data skid
  // ===========================================================================

  logic            rq_in_ready;
  logic            rq_valid;
  logic [DATA_W:0] rq_data;
  logic [     1:0] unused_rq_count;
  logic            take;

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH(DATA_W + 1)
  ) u_rq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i && active_i),
      .in_ready_o (rq_in_ready),
      .in_data_i  ({m_axi_rresp_i != 2'b00, m_axi_rdata_i}),
      .out_valid_o(rq_valid),
      .out_ready_i(take),
      .out_data_o (rq_data),
      .count_o    (unused_rq_count)
  );

  assign m_axi_rready_o = rq_in_ready && active_i;

  // ===========================================================================
  // Job intake
  // ===========================================================================

  logic [BEAT_W-1:0] beat_q;
  logic              err_q;
  logic              beat_last;
  logic              beat_err;
  logic              no_pay;
  logic              beat_ok;
  logic [  STAGES:0] adv;
  logic [DATA_W-1:0] in_data;
  tag_t              in_tag;

  assign beat_last    = (beat_q + 1'b1) == job_beats_i;
  assign beat_err     = err_q || rq_data[DATA_W];
  assign no_pay       = job_valid_i && !job_pay_i;
  assign beat_ok      = job_valid_i && job_pay_i && rq_valid && adv[0];
  assign take         = beat_ok && (!beat_last || done_ready_i);
  assign done_valid_o = no_pay || (beat_ok && beat_last);
  assign done_err_o   = job_pay_i && beat_err;
  assign job_ready_o  = (no_pay && done_ready_i) || (take && beat_last);
  assign start_o      = take && (beat_q == '0);

  // Data from the failing beat on is replaced by zeros
  assign in_data      = beat_err ? '0 : rq_data[DATA_W-1:0];

  always_comb begin
    in_tag.rot   = job_rot_i;
    in_tag.mask  = thermo(job_thr_i);
    in_tag.first = (beat_q == '0);
    in_tag.last  = beat_last;
    in_tag.skip  = job_skip_i;
    in_tag.flush = job_flush_i;
    in_tag.err   = beat_err;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      err_q  <= 1'b0;
    end else if (take) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
      err_q  <= beat_last ? 1'b0 : beat_err;
    end
  end

  // ===========================================================================
  // Byte rotator
  // ===========================================================================

  logic [STAGES-1:0]             st_valid_q;
  logic [STAGES-1:0][DATA_W-1:0] st_data_q;
  tag_t [STAGES-1:0]             st_tag_q;
  logic                          m_ready;

  // A stage moves when it is empty or the next one moves
  always_comb begin
    adv[STAGES] = m_ready;
    for (int s = STAGES - 1; s >= 0; s--) begin
      adv[s] = !st_valid_q[s] || adv[s+1];
    end
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    logic [DATA_W-1:0] data;
    tag_t              tag;
    logic              valid;

    if (s == 0) begin : g_first
      assign data  = in_data;
      assign tag   = in_tag;
      assign valid = take;
    end else begin : g_next
      assign data  = st_data_q[s-1];
      assign tag   = st_tag_q[s-1];
      assign valid = st_valid_q[s-1];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        st_valid_q[s] <= 1'b0;
      end else if (adv[s]) begin
        st_valid_q[s] <= valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (adv[s] && valid) begin
        st_data_q[s] <= rotate(data, tag.rot, s * LEVELS);
        st_tag_q[s]  <= tag;
      end
    end
  end

  // ===========================================================================
  // Merge of adjacent beats
  // ===========================================================================

  logic              m_valid;
  logic [DATA_W-1:0] m_data;
  tag_t              m_tag;
  logic              out_free;
  logic              accept;
  logic              emit_in;
  logic              emit_flush;

  logic [DATA_W-1:0] prev_q;
  logic              flush_q;
  logic              first_q;  // next output opens the packet
  logic [ BYTES-1:0] flush_mask_q;
  logic              flush_err_q;

  logic              pay_valid_q;
  logic [DATA_W-1:0] pay_data_q;
  logic              pay_first_q;
  logic              pay_last_q;
  logic              pay_err_q;

  assign m_valid    = st_valid_q[STAGES-1];
  assign m_data     = st_data_q[STAGES-1];
  assign m_tag      = st_tag_q[STAGES-1];
  assign out_free   = !pay_valid_q || pay_ready_i;
  assign m_ready    = !flush_q && out_free;
  assign accept     = m_valid && m_ready;
  assign emit_in    = accept && !(m_tag.first && m_tag.skip);
  assign emit_flush = flush_q && out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q     <= 1'b0;
      first_q     <= 1'b0;
      pay_valid_q <= 1'b0;
    end else begin
      if (emit_flush) begin
        flush_q <= 1'b0;
        first_q <= 1'b0;
      end else if (accept) begin
        flush_q <= m_tag.last && m_tag.flush;
        first_q <= m_tag.first && m_tag.skip;
      end
      if (emit_flush || emit_in) begin
        pay_valid_q <= 1'b1;
      end else if (pay_ready_i) begin
        pay_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      prev_q       <= m_data;
      flush_mask_q <= m_tag.mask;
      flush_err_q  <= m_tag.err;
    end
    if (emit_flush) begin
      pay_data_q  <= merge(prev_q, '0, flush_mask_q);
      pay_first_q <= first_q;
      pay_last_q  <= 1'b1;
      pay_err_q   <= flush_err_q;
    end else if (emit_in) begin
      pay_data_q  <= merge(prev_q, m_data, m_tag.mask);
      pay_first_q <= m_tag.first || first_q;
      pay_last_q  <= m_tag.last && !m_tag.flush;
      pay_err_q   <= m_tag.err;
    end
  end

  assign pay_valid_o = pay_valid_q;
  assign pay_data_o  = pay_data_q;
  assign pay_first_o = pay_first_q;
  assign pay_last_o  = pay_last_q;
  assign pay_err_o   = pay_err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_pay, pay_valid_o, pay_ready_i, {pay_data_o, pay_first_o, pay_last_o,
                                                          pay_err_o}, clk_i, rst_ni)
  `HRM_ASSERT(a_job_beats, job_valid_i && job_pay_i |-> (job_beats_i != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_beat_range, job_valid_i && job_pay_i |-> (beat_q < job_beats_i), clk_i, rst_ni)
  `HRM_ASSERT(a_first_pending, accept && m_tag.first |-> !first_q, clk_i, rst_ni)

`ifdef HRM_ASSERTIONS
  // Outputs alternate between a packet's first and last beat
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (pay_valid_o && pay_ready_i) begin
      open_q <= !pay_last_o;
    end
  end

  `HRM_ASSERT(a_pay_first, pay_valid_o |-> (pay_first_o == !open_q), clk_i, rst_ni)
`endif

endmodule
