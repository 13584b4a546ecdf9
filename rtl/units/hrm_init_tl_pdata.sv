// =============================================================================
// hrm_init_tl_pdata.sv : pull data matching and delivery to the ULP
// =============================================================================

`include "hrm_assert.svh"

module hrm_init_tl_pdata
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned POOL     = 1024,
    parameter  int unsigned DATA_W   = 256,
    localparam int unsigned CIW      = $clog2(NUM_CONN),
    localparam int unsigned DIW      = $clog2(POOL)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_ok_i,

    // Pull data class
    input  logic                        rx_valid_i,
    output logic                        rx_ready_o,
    input  logic         [  DATA_W-1:0] rx_data_i,
    input  logic         [DATA_W/8-1:0] rx_keep_i,
    input  logic                        rx_last_i,
    input  rx_pkt_meta_t                rx_meta_i,

    // ULP payload
    output logic                           pdata_valid_o,
    input  logic                           pdata_ready_i,
    output logic            [  DATA_W-1:0] pdata_data_o,
    output logic            [DATA_W/8-1:0] pdata_keep_o,
    output logic                           pdata_last_o,
    output ini_pdata_meta_t                pdata_meta_o,

    // Static read of the echoed handle
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,

    // Claim and finish in the completion records
    output logic                  pd_valid_o,
    input  logic                  pd_ready_i,
    output logic                  pd_finish_o,
    output logic        [DIW-1:0] pd_desc_o,
    output logic        [CIW-1:0] pd_conn_o,
    output cpl_status_e           pd_status_o,
    output logic        [    7:0] pd_code_o,
    output len_t                  pd_len_o,
    input  logic                  claim_done_i,
    input  logic                  claim_won_i,

    output logic stale_o
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned BEAT_DEPTH = 8;
  localparam int unsigned HDR_DEPTH = 2;
  localparam int unsigned PIPE_DEPTH = 4;
  localparam int unsigned BEAT_W = DATA_W + BYTES + 1;

  // Packet as it moves through the match
  typedef struct packed {
    rx_pkt_meta_t meta;
    logic         read;     // static read issued
    logic         claimed;  // claim sent to the completion records
    tag_t         tag;
  } pkt_t;

  localparam int unsigned PKT_W = $bits(pkt_t);

  // ===========================================================================
  // Intake: beats into a buffer, each header into the match
  // ===========================================================================

  // Beats are taken ahead of the ULP, so the next packet's header is seen
  // and matched while the current payload streams out
  logic in_pkt_q, rx_first, rx_take;
  logic beat_in_ready, hdr_in_ready, hdr_valid, hdr_pop;
  logic beat_valid, beat_pop;
  logic [BEAT_W-1:0] beat_out;
  logic [$clog2(BEAT_DEPTH+1)-1:0] unused_beat_level;
  logic [$clog2(HDR_DEPTH+1)-1:0] unused_hdr_level;
  logic [PKT_W-1:0] hdr_raw;
  pkt_t hdr_in, hdr;

  assign rx_first   = !in_pkt_q;
  assign rx_ready_o = init_ok_i && beat_in_ready && (!rx_first || hdr_in_ready);
  assign rx_take    = rx_valid_i && rx_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pkt_q <= 1'b0;
    end else if (rx_take) begin
      in_pkt_q <= !rx_last_i;
    end
  end

  always_comb begin
    hdr_in      = '0;
    hdr_in.meta = rx_meta_i;
  end

  hrm_fifo_ram #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH(BEAT_W)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rx_take),
      .in_ready_o (beat_in_ready),
      .in_data_i  ({rx_data_i, rx_keep_i, rx_last_i}),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_out),
      .count_o    (unused_beat_level)
  );

  hrm_fifo #(
      .DEPTH(HDR_DEPTH),
      .WIDTH(PKT_W)
  ) u_hdr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rx_take && rx_first),
      .in_ready_o (hdr_in_ready),
      .in_data_i  (hdr_in),
      .out_valid_o(hdr_valid),
      .out_ready_i(hdr_pop),
      .out_data_o (hdr_raw),
      .count_o    (unused_hdr_level)
  );

  assign hdr = pkt_t'(hdr_raw);

  // ===========================================================================
  // Static read of the handle, in packet order
  // ===========================================================================

  logic handle_ok, rd_in_ready, rd_valid, rd_pop;
  logic [$clog2(PIPE_DEPTH+1)-1:0] unused_rd_level;
  logic [PKT_W-1:0] rd_raw;
  pkt_t rd_in, rd;

  assign handle_ok = (int'(hdr.meta.handle) < int'(POOL)) && (int'(hdr.meta.conn) < int'(NUM_CONN));

  assign st_rd_valid_o = hdr_valid && handle_ok && rd_in_ready;
  assign st_rd_desc_o = desc_t'(hdr.meta.handle[DIW-1:0]);
  assign hdr_pop = hdr_valid && rd_in_ready && (!handle_ok || st_rd_ready_i);

  always_comb begin
    rd_in      = hdr;
    rd_in.read = handle_ok;
  end

  hrm_fifo #(
      .DEPTH(PIPE_DEPTH),
      .WIDTH(PKT_W)
  ) u_rd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hdr_pop),
      .in_ready_o (rd_in_ready),
      .in_data_i  (rd_in),
      .out_valid_o(rd_valid),
      .out_ready_i(rd_pop),
      .out_data_o (rd_raw),
      .count_o    (unused_rd_level)
  );

  assign rd = pkt_t'(rd_raw);

  // Read results, one per packet read, compared as they arrive
  logic rsp_in_ready, rsp_valid, rsp_pop, rsp_match;
  logic [$clog2(PIPE_DEPTH+1)-1:0] unused_rsp_level;
  tag_t rsp_tag;
  conn_t rsp_conn;
  gen_t rsp_gen;
  seq_t rsp_rsn;
  logic cmp_match;

  assign cmp_match = (st_rsp_data_i.kind == DK_PULL_REQ);

  hrm_fifo #(
      .DEPTH(PIPE_DEPTH),
      .WIDTH(1 + $bits(tag_t) + $bits(conn_t) + $bits(gen_t) + $bits(seq_t))
  ) u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(st_rsp_valid_i),
      .in_ready_o(rsp_in_ready),
      .in_data_i({
        cmp_match, st_rsp_data_i.tag, st_rsp_data_i.conn, st_rsp_data_i.gen, st_rsp_data_i.rsn
      }),
      .out_valid_o(rsp_valid),
      .out_ready_i(rsp_pop),
      .out_data_o({rsp_match, rsp_tag, rsp_conn, rsp_gen, rsp_rsn}),
      .count_o(unused_rsp_level)
  );

  // ===========================================================================
  // Match and claim
  // ===========================================================================

  logic match_go, same_pull, cl_in_ready, claim_valid, claim_take;
  logic fin_valid, fin_pop, claim_hold_q;
  logic [PKT_W-1:0] cl_raw;
  pkt_t cl_in, cl;
  logic cl_valid, cl_pop;
  logic [$clog2(PIPE_DEPTH+1)-1:0] unused_cl_level;

  assign same_pull = rsp_match && (rsp_conn == rd.meta.conn) && (rsp_gen == rd.meta.gen) &&
                     (rsp_rsn == rd.meta.rsn);
  assign match_go = rd_valid && (!rd.read || rsp_valid) && cl_in_ready;

  // A claim needs the port; a finish, which is older, has it first unless a
  // claim is already presented
  assign claim_valid = match_go && rd.read && same_pull;
  assign claim_take = claim_valid && pd_ready_i && !(fin_valid && !claim_hold_q);
  assign rd_pop = match_go && (!(rd.read && same_pull) || claim_take);
  assign rsp_pop = rd_pop && rd.read;

  always_comb begin
    cl_in         = rd;
    cl_in.claimed = rd.read && same_pull;
    cl_in.tag     = rsp_tag;
  end

  hrm_fifo #(
      .DEPTH(PIPE_DEPTH),
      .WIDTH(PKT_W)
  ) u_cl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_pop),
      .in_ready_o (cl_in_ready),
      .in_data_i  (cl_in),
      .out_valid_o(cl_valid),
      .out_ready_i(cl_pop),
      .out_data_o (cl_raw),
      .count_o    (unused_cl_level)
  );

  assign cl = pkt_t'(cl_raw);

  // Claim results come back in claim order
  logic won_in_ready, won_valid, won, won_pop;
  logic [$clog2(PIPE_DEPTH+1)-1:0] unused_won_level;

  hrm_fifo #(
      .DEPTH(PIPE_DEPTH),
      .WIDTH(1)
  ) u_won (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (claim_done_i),
      .in_ready_o (won_in_ready),
      .in_data_i  (claim_won_i),
      .out_valid_o(won_valid),
      .out_ready_i(won_pop),
      .out_data_o (won),
      .count_o    (unused_won_level)
  );

  // ===========================================================================
  // Streaming, then the finish
  // ===========================================================================

  // Pull data was data-acknowledged at admission, so a stale packet is
  // simply dropped here
  logic cur_ok, cur_won, deliver, beat_last, fin_in_ready, end_ok;
  logic [DATA_W-1:0] beat_data;
  logic [ BYTES-1:0] beat_keep;

  assign {beat_data, beat_keep, beat_last} = beat_out;

  // An empty or error response passes no beat to the ULP
  assign cur_ok = cl_valid && (!cl.claimed || won_valid);
  assign cur_won = cl.claimed && won;
  assign deliver = cur_won && !cl.meta.error && (cl.meta.len != '0);
  assign end_ok = fin_in_ready;

  assign pdata_valid_o = cur_ok && deliver && beat_valid && (!beat_last || end_ok);
  assign pdata_data_o = beat_data;
  assign pdata_keep_o = beat_keep;
  assign pdata_last_o = beat_last;
  assign pdata_meta_o = '{conn: cl.meta.conn, tag: cl.tag};

  assign beat_pop = cur_ok && beat_valid && (!beat_last || end_ok) &&
                    (deliver ? pdata_ready_i : 1'b1);
  assign cl_pop = beat_pop && beat_last;
  assign won_pop = cl_pop && cl.claimed;

  // Finishes of the claims won
  typedef struct packed {
    logic [DIW-1:0] desc;
    logic [CIW-1:0] conn;
    cpl_status_e    status;
    logic [7:0]     code;
    len_t           len;
  } fin_t;

  fin_t fin_in, fin, claim_op;
  logic [$bits(fin_t)-1:0] fin_raw;
  logic [ $clog2(2+1)-1:0] unused_fin_level;

  function automatic fin_t op_of(logic [DIW-1:0] desc, logic [CIW-1:0] conn, logic error,
                                 logic [7:0] kind, logic [7:0] code, len_t len);
    fin_t f;
    f.desc   = desc;
    f.conn   = conn;
    f.status = !error ? CPL_OK : (kind == PD_KIND_CIE) ? CPL_CIE : CPL_REMOTE_ERR;
    f.code   = error ? code : '0;
    f.len    = error ? '0 : len;
    return f;
  endfunction

  assign fin_in = op_of(
      cl.meta.handle[DIW-1:0],
      cl.meta.conn[CIW-1:0],
      cl.meta.error,
      cl.meta.kind,
      cl.meta.code,
      cl.meta.len
  );
  assign claim_op = op_of(
      rd.meta.handle[DIW-1:0],
      rd.meta.conn[CIW-1:0],
      rd.meta.error,
      rd.meta.kind,
      rd.meta.code,
      rd.meta.len
  );

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(fin_t))
  ) u_fin (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cl_pop && cur_won),
      .in_ready_o (fin_in_ready),
      .in_data_i  (fin_in),
      .out_valid_o(fin_valid),
      .out_ready_i(fin_pop),
      .out_data_o (fin_raw),
      .count_o    (unused_fin_level)
  );

  assign fin = fin_t'(fin_raw);

  // Completion-record port: a presented claim stays until taken
  logic sel_fin;

  assign sel_fin     = fin_valid && !claim_hold_q;
  assign pd_valid_o  = sel_fin || claim_valid;
  assign pd_finish_o = sel_fin;
  assign pd_desc_o   = sel_fin ? fin.desc : claim_op.desc;
  assign pd_conn_o   = sel_fin ? fin.conn : claim_op.conn;
  assign pd_status_o = sel_fin ? fin.status : claim_op.status;
  assign pd_code_o   = sel_fin ? fin.code : claim_op.code;
  assign pd_len_o    = sel_fin ? fin.len : claim_op.len;
  assign fin_pop     = sel_fin && pd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_hold_q <= 1'b0;
      stale_o      <= 1'b0;
    end else begin
      claim_hold_q <= claim_valid && !sel_fin && !pd_ready_i;
      stale_o      <= cl_pop && !cur_won;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_pdata, pdata_valid_o, pdata_ready_i, {
                        pdata_data_o, pdata_keep_o, pdata_last_o, pdata_meta_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_pd, pd_valid_o, pd_ready_i, {pd_finish_o, pd_desc_o, pd_status_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_st_rd, st_rd_valid_o, st_rd_ready_i, st_rd_desc_o, clk_i, rst_ni)
  // Reads and claims in flight never exceed the packets that wait for them
  `HRM_ASSERT(a_rsp_room, st_rsp_valid_i |-> rsp_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_won_room, claim_done_i |-> won_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_beat_with_packet, beat_valid |-> (cl_valid || rd_valid || hdr_valid), clk_i, rst_ni)

endmodule
