// =============================================================================
// hrm_tx_fmt_read.sv : AXI4 read engine for payload fetch
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_fmt_read
  import hrm_pkg::*;
#(
    parameter  int unsigned DATA_W        = 256,
    parameter  int unsigned MTU           = 9216,
    parameter  int unsigned READ_CREDIT_B = 32768,
    parameter  int unsigned READ_BURSTS   = 64,
    localparam int unsigned BYTES         = DATA_W / 8,
    localparam int unsigned LB            = $clog2(BYTES),
    localparam int unsigned BEAT_W        = $clog2(((MTU > 4096) ? MTU : 4096) / BYTES + 3)
) (
    input logic clk_i,
    input logic rst_ni,

    // One payload read per packet
    input  logic              job_valid_i,
    output logic              job_ready_o,
    input  logic [ADDR_W-1:0] job_addr_i,
    input  logic [BEAT_W-1:0] job_beats_i,

    // AXI4 read address
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i,
    output logic              m_axi_arid_o,
    output logic [ADDR_W-1:0] m_axi_araddr_o,
    output logic [       7:0] m_axi_arlen_o,
    output logic [       2:0] m_axi_arsize_o,
    output logic [       1:0] m_axi_arburst_o,

    // Read data accepted, for the credits
    input logic r_beat_i,
    input logic r_last_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned PAGE_B = 4096;
  localparam int unsigned PAGE_W = $clog2(PAGE_B);
  localparam int unsigned PAGE_BEATS = PAGE_B / BYTES;
  localparam int unsigned OFF_W = $clog2(PAGE_BEATS);
  localparam int unsigned CREDIT_BEATS = READ_CREDIT_B / BYTES;
  localparam int unsigned CRD_W = $clog2(CREDIT_BEATS + 1);
  localparam int unsigned BST_W = $clog2(READ_BURSTS + 1);
  localparam int unsigned CHK_W = 24;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // ===========================================================================
  // Burst split
  // ===========================================================================

  logic                     cur_valid_q;
  logic [ADDR_W-PAGE_W-1:0] page_q;
  logic [        OFF_W-1:0] off_q;
  logic [       BEAT_W-1:0] rem_q;
  logic [       BEAT_W-1:0] to_page;
  logic [       BEAT_W-1:0] burst;
  logic                     last_burst;
  logic                     page_end;

  logic                     ar_valid_q;
  logic [       ADDR_W-1:0] ar_addr_q;
  logic [              7:0] ar_len_q;
  logic [        CRD_W-1:0] beats_out_q;
  logic [        BST_W-1:0] bursts_out_q;
  logic                     credit_ok;
  logic                     issue;
  logic                     load;

  // A burst ends at the job end or the next 4 KB boundary. A 4 KB page
  // holds at most 128 beats, so the 256-beat limit of AXI4 never binds.
  assign to_page = BEAT_W'(PAGE_BEATS) - BEAT_W'(off_q);
  assign burst = (rem_q < to_page) ? rem_q : to_page;
  assign last_burst = (burst == rem_q);
  assign page_end = (burst == to_page);

  assign credit_ok  = ((CRD_W + 1)'(beats_out_q) + (CRD_W + 1)'(burst) <= (CRD_W + 1)'(CREDIT_BEATS))
                   && (bursts_out_q < BST_W'(READ_BURSTS));
  assign issue = cur_valid_q && credit_ok && (!ar_valid_q || m_axi_arready_i);
  assign job_ready_o = !cur_valid_q || (issue && last_burst);
  assign load = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      page_q      <= '0;
      off_q       <= '0;
      rem_q       <= '0;
    end else if (load) begin
      cur_valid_q <= 1'b1;
      page_q      <= job_addr_i[ADDR_W-1:PAGE_W];
      off_q       <= job_addr_i[PAGE_W-1:LB];
      rem_q       <= job_beats_i;
    end else if (issue) begin
      cur_valid_q <= !last_burst;
      off_q       <= off_q + OFF_W'(burst);
      rem_q       <= rem_q - burst;
      if (page_end) begin
        page_q <= page_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Address channel
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= '0;
      ar_len_q   <= '0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= {page_q, off_q, LB'(0)};
      ar_len_q   <= 8'(burst - 1'b1);
    end else if (m_axi_arready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arid_o    = 1'b0;
  assign m_axi_araddr_o  = ar_addr_q;
  assign m_axi_arlen_o   = ar_len_q;
  assign m_axi_arsize_o  = 3'(LB);
  assign m_axi_arburst_o = BURST_INCR;

  // ===========================================================================
  // Credits
  // ===========================================================================

  // Taken when the burst is issued, returned as its data is accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_out_q  <= '0;
      bursts_out_q <= '0;
    end else begin
      beats_out_q  <= beats_out_q + (issue ? CRD_W'(burst) : '0) - CRD_W'(r_beat_i);
      bursts_out_q <= bursts_out_q + BST_W'(issue) - BST_W'(r_last_i);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_ar, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o,
                                                                 m_axi_arlen_o, m_axi_arsize_o,
                                                                 m_axi_arburst_o}, clk_i, rst_ni)
  `HRM_ASSERT(
      a_ar_in_page,
      m_axi_arvalid_o |-> (CHK_W'(m_axi_araddr_o[PAGE_W-1:0]) + (CHK_W'(m_axi_arlen_o) + 1'b1) * CHK_W'(BYTES)) <= CHK_W'(PAGE_B),
      clk_i, rst_ni)
  `HRM_ASSERT(a_ar_aligned, m_axi_arvalid_o |-> (m_axi_araddr_o[LB-1:0] == '0), clk_i, rst_ni)
  `HRM_ASSERT(a_beats_limit, beats_out_q <= CRD_W'(CREDIT_BEATS), clk_i, rst_ni)
  `HRM_ASSERT(a_bursts_limit, bursts_out_q <= BST_W'(READ_BURSTS), clk_i, rst_ni)
  `HRM_ASSERT(a_beat_known, r_beat_i |-> (beats_out_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_burst_known, r_last_i |-> (bursts_out_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_job_beats, job_valid_i |-> (job_beats_i != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_issue_nonzero, issue |-> (burst != '0), clk_i, rst_ni)

endmodule
