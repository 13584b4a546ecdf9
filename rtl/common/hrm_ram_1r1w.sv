// =============================================================================
// hrm_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

`include "hrm_assert.svh"

module hrm_ram_1r1w #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,

    input logic              we_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [ WIDTH-1:0] wdata_i
);

  // Read data one cycle after re_i. A read and a write of one address in
  // the same cycle return the old data, as the register-file macros do.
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
    // Register-file macros of the PDK, for synthesis and layout
    // ===========================================================================

    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
    localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = 2 ** ROW_W;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;

    logic [    ROW_W-1:0]            rrow;
    logic [    ROW_W-1:0]            wrow;
    logic [    ROW_W-1:0]            rrow_q;
    logic [  TILE_AW-1:0]            tile_raddr;
    logic [  TILE_AW-1:0]            tile_waddr;
    logic [    PAD_W-1:0]            wdata_pad;
    logic [ROW_SLOTS-1:0][PAD_W-1:0] row_rdata;

    if (ROWS > 1) begin : g_rows
      assign rrow = ROW_W'(raddr_i[ADDR_W-1:TILE_AW]);
      assign wrow = ROW_W'(waddr_i[ADDR_W-1:TILE_AW]);
    end else begin : g_one_row
      assign rrow = '0;
      assign wrow = '0;
    end

    assign tile_raddr = TILE_AW'(raddr_i);
    assign tile_waddr = TILE_AW'(waddr_i);
    assign wdata_pad  = PAD_W'(wdata_i);

    // The tiles hold their read data until the next read, so only the row
    // of the last read is registered here
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ren;
      logic wen;

      assign ren = re_i && (rrow == ROW_W'(r));
      assign wen = we_i && (wrow == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (wen),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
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
    // A read past a depth that is no power of two returns zero, so the read
    // select never leaves the array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= (32'(raddr_i) < DEPTH) ? mem_q[raddr_i] : '0;
      end
    end

    assign rdata_o = rdata_q;
  end

  `HRM_ASSERT(a_raddr_range, re_i |-> (32'(raddr_i) < DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_waddr_range, we_i |-> (32'(waddr_i) < DEPTH), clk_i, rst_ni)

endmodule
