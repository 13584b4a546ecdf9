// =============================================================================
// hrm_tgt_tl_plist.sv : parked pulls of ordered connections, in RSN order
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_plist
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned POOL     = 1024,
    localparam int unsigned CW       = $clog2(NUM_CONN),
    localparam int unsigned PW       = $clog2(POOL)
) (
    input logic clk_i,
    input logic rst_ni,

    // Append of a pull refused at its first delivery, held until done
    input  logic  app_valid_i,
    output logic  app_done_o,
    input  conn_t app_conn_i,
    input  gen_t  app_gen_i,
    input  logic  app_known_i,       // the generation check below has come
    input  logic  app_current_i,     // the connection still has its generation
    input  desc_t app_desc_i,

    // Head query or pop of the re-delivery engine, held until done
    input  logic  eng_valid_i,
    input  logic  eng_pop_i,
    output logic  eng_done_o,
    input  conn_t eng_conn_i,
    input  gen_t  eng_gen_i,
    input  desc_t eng_desc_i,
    output logic  eng_head_o,        // the pull heads its list
    output logic  eng_orphan_o,      // no list of its generation
    output logic  eng_next_valid_o,  // a pop left a new head
    output desc_t eng_next_o
);

  typedef struct packed {
    logic          valid;
    gen_t          gen;
    logic [PW-1:0] head;
    logic [PW-1:0] tail;
  } rec_t;

  typedef enum logic [2:0] {
    L_SWEEP,
    L_IDLE,
    L_READ,
    L_LINK,
    L_GAP
  } lstate_e;

  // ===========================================================================
  // List records per connection and links per descriptor
  // ===========================================================================

  lstate_e state_q;
  logic [CW-1:0] sweep_q;
  logic rec_re, rec_we, link_re, link_we;
  logic [CW-1:0] rec_raddr, rec_waddr;
  logic [PW-1:0] link_raddr, link_waddr, link_wdata, link_rdata;
  rec_t rec_rdata, rec_wdata;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH($bits(rec_t))
  ) u_recs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rec_re),
      .raddr_i(rec_raddr),
      .rdata_o(rec_rdata),
      .we_i   (rec_we),
      .waddr_i(rec_waddr),
      .wdata_i(rec_wdata)
  );

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(PW)
  ) u_links (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (link_re),
      .raddr_i(link_raddr),
      .rdata_o(link_rdata),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(link_wdata)
  );

  // ===========================================================================
  // One operation at a time, a read-modify-write of its record
  // ===========================================================================

  logic op_app_q, op_pop_q, op_known_q, op_cur_q, turn_q, pick_app;
  conn_t op_conn_q;
  gen_t op_gen_q;
  logic [PW-1:0] op_desc_q;
  rec_t rec, rec_q;
  logic same_gen, is_head, last, op_orphan_q, app_take, app_hold;

  // Appends and engine operations take turns
  assign pick_app  = app_valid_i && (!eng_valid_i || turn_q);
  assign rec_re    = (state_q == L_IDLE) && (app_valid_i || eng_valid_i);
  assign rec_raddr = pick_app ? CW'(app_conn_i) : CW'(eng_conn_i);

  assign rec       = rec_rdata;
  assign same_gen  = rec.valid && (rec.gen == op_gen_q);
  assign is_head   = same_gen && (rec.head == op_desc_q);
  assign last      = (rec.head == rec.tail);

  // A pull joins a list of its own generation at once. A list of another
  // generation is taken over only by a pull of the connection's present
  // generation, so such an append waits for its generation check and is
  // tried again. A pull of a gone generation may start a list while there
  // is none, which the next refusal of the new generation takes over.
  assign app_take  = op_known_q ? op_cur_q : !rec.valid;
  assign app_hold  = op_app_q && !same_gen && rec.valid && !op_known_q;

  always_comb begin
    rec_we     = 1'b0;
    rec_waddr  = CW'(op_conn_q);
    rec_wdata  = rec;
    link_we    = 1'b0;
    link_waddr = rec.tail;
    link_wdata = op_desc_q;
    link_re    = 1'b0;
    link_raddr = rec.head;
    if (state_q == L_SWEEP) begin
      rec_we    = 1'b1;
      rec_waddr = sweep_q;
      rec_wdata = '0;
    end else if ((state_q == L_READ) && op_app_q) begin
      // A new list head, or a pull left out of every list, gets a link that
      // names itself. The pop after a release of a pull that no list holds
      // then kicks no other pull and never reads a link that was not written.
      if (same_gen) begin
        rec_we         = 1'b1;
        link_we        = 1'b1;
        rec_wdata.tail = op_desc_q;
      end else if (!app_hold) begin
        link_we    = 1'b1;
        link_waddr = op_desc_q;
        if (app_take) begin
          rec_we    = 1'b1;
          rec_wdata = '{valid: 1'b1, gen: op_gen_q, head: op_desc_q, tail: op_desc_q};
        end
      end
    end else if ((state_q == L_READ) && op_pop_q && is_head) begin
      if (last) begin
        rec_we          = 1'b1;
        rec_wdata.valid = 1'b0;
      end else begin
        link_re = 1'b1;
      end
    end else if ((state_q == L_READ) && op_pop_q && !same_gen) begin
      // A list taken over by a new generation: the next pull of the old
      // chain is named by the link, and a stale link of the old tail names
      // a pull that the match then leaves alone
      link_re    = 1'b1;
      link_raddr = op_desc_q;
    end else if ((state_q == L_LINK) && !op_orphan_q) begin
      rec_we         = 1'b1;
      rec_wdata      = rec_q;
      rec_wdata.head = link_rdata;
    end
  end

  // The record read for a pop is kept while its head's link is read
  always_ff @(posedge clk_i) begin
    if (state_q == L_READ) begin
      rec_q       <= rec;
      op_orphan_q <= !same_gen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= L_SWEEP;
      sweep_q    <= '0;
      turn_q     <= 1'b0;
      op_app_q   <= 1'b0;
      op_pop_q   <= 1'b0;
      op_known_q <= 1'b0;
      op_cur_q   <= 1'b0;
      op_conn_q  <= '0;
      op_gen_q   <= '0;
      op_desc_q  <= '0;
    end else begin
      unique case (state_q)
        L_SWEEP: begin
          sweep_q <= sweep_q + 1'b1;
          if (32'(sweep_q) == NUM_CONN - 1) state_q <= L_IDLE;
        end
        L_IDLE: begin
          if (app_valid_i || eng_valid_i) begin
            op_app_q   <= pick_app;
            op_pop_q   <= !pick_app && eng_pop_i;
            op_known_q <= app_known_i;
            op_cur_q   <= app_current_i;
            op_conn_q  <= pick_app ? app_conn_i : eng_conn_i;
            op_gen_q   <= pick_app ? app_gen_i : eng_gen_i;
            op_desc_q  <= pick_app ? PW'(app_desc_i) : PW'(eng_desc_i);
            if (app_valid_i && eng_valid_i) turn_q <= !pick_app;
            state_q <= L_READ;
          end
        end
        L_READ:  state_q <= link_re ? L_LINK : (rec_we ? L_GAP : L_IDLE);
        L_LINK:  state_q <= L_GAP;
        // A write lands before the next read
        L_GAP:   state_q <= L_IDLE;
        default: state_q <= L_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  assign app_done_o       = (state_q == L_READ) && op_app_q && !app_hold;
  assign eng_done_o       = ((state_q == L_READ) && !op_app_q && !link_re) || (state_q == L_LINK);
  assign eng_head_o       = is_head;
  assign eng_orphan_o     = (state_q == L_LINK) ? op_orphan_q : !same_gen;
  assign eng_next_valid_o = (state_q == L_LINK);
  assign eng_next_o       = desc_t'(link_rdata);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_app_fresh, ((state_q == L_READ) && op_app_q && same_gen) |-> !is_head, clk_i,
              rst_ni)
  `HRM_ASSERT(a_app_held, (app_valid_i && !app_done_o) |=> app_valid_i, clk_i, rst_ni)
  `HRM_ASSERT(a_eng_held, (eng_valid_i && !eng_done_o) |=> eng_valid_i, clk_i, rst_ni)
  `HRM_ASSERT(a_conn_range, rec_re |-> (32'(rec_raddr) < NUM_CONN), clk_i, rst_ni)

endmodule
