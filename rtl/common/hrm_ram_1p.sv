// =============================================================================
// hrm_ram_1p.sv : single-port RAM wrapper
// =============================================================================

`include "hrm_assert.svh"

module hrm_ram_1p #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Read data one cycle after a read; a write returns nothing
  // Arrays over 4,096 bits become macro tiles only where synthesis defines
  // HRM_RAM_MACROS; everywhere else the register model stands in
`ifdef HRM_RAM_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH > FLOP_MAX_BITS);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macro
`ifdef HRM_RAM_MACROS
    // ===========================================================================
    // Single-port macros of the PDK, for synthesis and layout
    // ===========================================================================

    localparam int unsigned TILE_DEPTH = (DEPTH >= 2048) ? 2048 :
                                         ((DEPTH > 128) ? 256 : ((DEPTH > 64) ? 128 : 64));
    localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 2048) ? 39 :
                                         ((TILE_DEPTH == 128) ? 64 :
                                          ((WIDTH >= 128) ? 256 : ((TILE_DEPTH == 256) ? 32 : 28)));
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;

    logic [    ROW_W-1:0]            row;
    logic [    ROW_W-1:0]            rrow_q;
    logic [  TILE_AW-1:0]            tile_addr;
    logic [    PAD_W-1:0]            wdata_pad;
    logic [ROW_SLOTS-1:0][PAD_W-1:0] row_rdata;

    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr_i[ADDR_W-1:TILE_AW]);
    end else begin : g_one_row
      assign row = '0;
    end

    assign tile_addr = TILE_AW'(addr_i);
    assign wdata_pad = PAD_W'(wdata_i);

    // The tiles hold their read data through writes and idle cycles, so
    // only the row of the last read is registered here
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rrow_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;

      assign ce = en_i && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE_DEPTH == 2048) begin : g_2048x39
          fakeram7_2048x39 u_tile (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if ((TILE_DEPTH == 256) && (TILE_WIDTH == 256)) begin : g_256x256
          fakeram7_256x256 u_tile (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 256) begin : g_256x32
          fakeram7_256x32 u_tile (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_tile (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_WIDTH == 256) begin : g_64x256
          fakeram7_64x256 u_tile (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_64x28
          fakeram7_64x28 u_tile (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // Rows past the depth read as zero, so the select never leaves the array
    for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_pad
      assign row_rdata[r] = '0;
    end

    assign rdata_o = row_rdata[rrow_q][WIDTH-1:0];
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

  `HRM_ASSERT(a_addr_range, en_i |-> (32'(addr_i) < DEPTH), clk_i, rst_ni)

endmodule
