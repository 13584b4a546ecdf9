// =============================================================================
// hrm_init_tl_backlog.sv : backlog of released completion records
// =============================================================================

`include "hrm_assert.svh"

module hrm_init_tl_backlog #(
    parameter  int unsigned POOL      = 1024,
    parameter  int unsigned OUT_DEPTH = 4,
    localparam int unsigned DIW       = $clog2(POOL),
    localparam int unsigned CNT_W     = $clog2(OUT_DEPTH + 1),
    localparam int unsigned HELD_W    = $clog2(POOL + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Order pipeline: link read in stage 1, record at stage 2
    input logic           s1_valid_i,
    input logic [DIW-1:0] s1_desc_i,
    input logic [DIW-1:0] s2_desc_i,

    // Release at stage 2, straight to the output queue or held
    input  logic             emit_i,
    input  logic [CNT_W-1:0] cplq_count_i,
    output logic             direct_o,

    // Held record sent down the pipeline, back at stage 2 as a pop
    input  logic           issue_en_i,
    output logic           issue_o,
    output logic [DIW-1:0] issue_desc_o,
    input  logic           pop_i,

    output logic [HELD_W-1:0] held_o
);

  // ===========================================================================
  // Issue into the pipeline
  // ===========================================================================

  // A record enters every second cycle at most, each with its place in the
  // output queue. The record behind the one leaving stage 2 is named by the
  // link read there, or is the one being linked when the list empties.
  logic valid_q, link_q, empties, more;
  logic [DIW-1:0] head_q, tail_q, next, link_desc_q;
  logic [CNT_W-1:0] owed;

  assign empties = pop_i && (head_q == tail_q);
  assign more    = pop_i ? (!empties || link_q) : (valid_q || link_q);
  assign owed    = cplq_count_i + CNT_W'(pop_i);
  assign issue_o = more && issue_en_i && (int'(owed) < int'(OUT_DEPTH));

  always_comb begin
    if (pop_i) issue_desc_o = empties ? link_desc_q : next;
    else issue_desc_o = valid_q ? head_q : link_desc_q;
  end

  // ===========================================================================
  // Linked list in release order
  // ===========================================================================

  // Records released while the output queue is full, or behind others that
  // wait, are linked here and enter the queue later through the pipeline,
  // which reads their records again. A record stays unchanged from its
  // release until the ULP takes it, because its descriptor is held by the
  // REF_TXN reference until then. A record is linked in the cycle after its
  // release, from registers, to keep the list off the stage-2 paths.
  logic held, link_we, fw_q, held_out_q;
  logic [DIW-1:0] link_raw, fw_addr_q, fw_data_q;
  logic [HELD_W-1:0] count_q, count;

  assign direct_o = emit_i && !valid_q && !link_q && (int'(cplq_count_i) < int'(OUT_DEPTH));
  assign held     = emit_i && !direct_o;
  assign link_we  = link_q && valid_q && !empties;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= 1'b0;
    end else begin
      link_q <= held;
    end
  end

  always_ff @(posedge clk_i) begin
    link_desc_q <= s2_desc_i;
  end

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(DIW)
  ) u_blink (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (s1_valid_i),
      .raddr_i(s1_desc_i),
      .rdata_o(link_raw),
      .we_i   (link_we),
      .waddr_i(tail_q),
      .wdata_i(link_desc_q)
  );

  // Link written in the cycle of the stage-1 read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_q <= 1'b0;
    end else begin
      fw_q <= link_we;
    end
  end

  always_ff @(posedge clk_i) begin
    fw_addr_q <= tail_q;
    fw_data_q <= link_desc_q;
  end

  assign next = (fw_q && (fw_addr_q == s2_desc_i)) ? fw_data_q : link_raw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      if (link_q) begin
        valid_q <= 1'b1;
        tail_q  <= link_desc_q;
        if (!valid_q || empties) head_q <= link_desc_q;
        else if (pop_i) head_q <= next;
      end else if (pop_i) begin
        if (empties) valid_q <= 1'b0;
        else head_q <= next;
      end
    end
  end

  // ===========================================================================
  // Held count
  // ===========================================================================

  // Records held, the one being linked among them, counted a cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_out_q <= 1'b0;
      count_q    <= '0;
    end else begin
      held_out_q <= pop_i;
      count_q    <= count;
    end
  end

  assign count  = count_q + HELD_W'(link_q) - HELD_W'(held_out_q);
  assign held_o = count;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_pop_head, pop_i |-> valid_q && (head_q == s2_desc_i), clk_i, rst_ni)
  `HRM_ASSERT(a_pop_issued, pop_i |-> $past(issue_o, 2), clk_i, rst_ni)
  `HRM_ASSERT(a_issue_gap, issue_o |=> !issue_o, clk_i, rst_ni)
  `HRM_ASSERT(a_link_fresh, (link_q && valid_q) |-> (link_desc_q != tail_q), clk_i, rst_ni)
  `HRM_ASSERT(a_count, (valid_q || link_q) == (count != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_count_bound, 32'(count) <= POOL, clk_i, rst_ni)

endmodule
