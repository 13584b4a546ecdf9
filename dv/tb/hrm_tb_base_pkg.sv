// =============================================================================
// hrm_tb_base_pkg.sv : build parameters and error log
// =============================================================================

`ifndef HRM_NUM_CONN
`define HRM_NUM_CONN 64
`endif
`ifndef HRM_POOL
`define HRM_POOL 64
`endif
`ifndef HRM_DATA_WIN
`define HRM_DATA_WIN 64
`endif
`ifndef HRM_REQ_WIN
`define HRM_REQ_WIN 32
`endif
`ifndef HRM_DATA_W
`define HRM_DATA_W 256
`endif
`ifndef HRM_MTU
`define HRM_MTU 2048
`endif
`ifndef HRM_READ_CREDIT_B
`define HRM_READ_CREDIT_B 32768
`endif
`ifndef HRM_READ_BURSTS
`define HRM_READ_BURSTS 64
`endif
`ifndef HRM_TGT_SLOTS
`define HRM_TGT_SLOTS 64
`endif

package hrm_tb_base_pkg;

  // ===========================================================================
  // Build under test
  // ===========================================================================

`ifdef HRM_BUILD_LARGE
  localparam string       BUILD_NAME    = "large";
  localparam int unsigned NUM_CONN      = 16384;
  localparam int unsigned POOL          = 4096;
  localparam int unsigned DATA_WIN      = 256;
  localparam int unsigned REQ_WIN       = 64;
  localparam int unsigned DATA_W        = 1024;
  localparam int unsigned MTU           = 9216;
  localparam int unsigned READ_CREDIT_B = 98304;
  localparam int unsigned READ_BURSTS   = 320;
  localparam int unsigned TGT_SLOTS     = 64;
`elsif HRM_BUILD_SMALL
  localparam string       BUILD_NAME    = "small";
  localparam int unsigned NUM_CONN      = 1024;
  localparam int unsigned POOL          = 1024;
  localparam int unsigned DATA_WIN      = 128;
  localparam int unsigned REQ_WIN       = 32;
  localparam int unsigned DATA_W        = 256;
  localparam int unsigned MTU           = 9216;
  localparam int unsigned READ_CREDIT_B = 24576;
  localparam int unsigned READ_BURSTS   = 128;
  localparam int unsigned TGT_SLOTS     = 64;
`else
  localparam string       BUILD_NAME    = "sweep";
  localparam int unsigned NUM_CONN      = `HRM_NUM_CONN;
  localparam int unsigned POOL          = `HRM_POOL;
  localparam int unsigned DATA_WIN      = `HRM_DATA_WIN;
  localparam int unsigned REQ_WIN       = `HRM_REQ_WIN;
  localparam int unsigned DATA_W        = `HRM_DATA_W;
  localparam int unsigned MTU           = `HRM_MTU;
  localparam int unsigned READ_CREDIT_B = `HRM_READ_CREDIT_B;
  localparam int unsigned READ_BURSTS   = `HRM_READ_BURSTS;
  localparam int unsigned TGT_SLOTS     = `HRM_TGT_SLOTS;
`endif

  // ===========================================================================
  // Derived figures
  // ===========================================================================

  localparam int unsigned BEAT_B      = DATA_W / 8;
  localparam int unsigned MAX_PAYLOAD = MTU - 64;
  localparam int unsigned LINE_GBPS   = (DATA_W == 1024) ? 400 : (DATA_W == 512) ? 200 : 100;

  // Clock period in picoseconds
  localparam int unsigned CLK_PS      = 1876;

  // Line rate as thousandths of a byte per cycle (93,800 at 400 Gb/s)
  localparam int unsigned LINE_MB_PER_CYCLE = LINE_GBPS * CLK_PS / 8;

  // Init sweep bound from the rise of rst_ni
  localparam int unsigned INIT_BOUND  = 3 * NUM_CONN + POOL + 64;

  // ===========================================================================
  // White-box probe: writes of the scheduler's parameter RAM, for timing only
  // ===========================================================================

  class hrm_tb_probe;
    static longint unsigned prm_cycle[2][$];
    static int unsigned     prm_conn[2][$];

    static function void prm_write(int unsigned e, longint unsigned cycle, int unsigned conn);
      prm_cycle[e].push_back(cycle);
      prm_conn[e].push_back(conn);
    endfunction

    // Expected RSN stepped over a recorded run of fills
    static int unsigned fill_steps[2];
  endclass

  // ===========================================================================
  // Error log
  // ===========================================================================

  class hrm_tb_log;
    static int unsigned     errors;
    static string           first_error = "";
    static longint unsigned now;
    static int unsigned     seen[string];

    // Tokens holding a digit are folded, so each kind of message prints three
    // times and is then only counted
    static function string shape(string msg);
      string out = "";
      string token = "";
      bit digit = 1'b0;
      for (int k = 0; k <= msg.len(); k++) begin
        byte c = (k < msg.len()) ? msg[k] : " ";
        if (c == " ") begin
          out = {out, digit ? "#" : token, (k < msg.len()) ? " " : ""};
          token = "";
          digit = 1'b0;
        end else begin
          token = {token, string'(c)};
          if (c >= "0" && c <= "9") digit = 1'b1;
        end
      end
      return out;
    endfunction

    static function void error(string msg);
      string key = shape(msg);
      errors++;
      if (errors == 1) first_error = msg;
      seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
      if (seen[key] <= 3) $display("[%0d] ERROR: %s", now, msg);
    endfunction

    static function void summary();
      foreach (seen[key]) begin
        if (seen[key] > 3) $display("error seen %0d times: %s", seen[key], key);
      end
    endfunction

    static function void info(string msg);
      $display("[%0d] %s", now, msg);
    endfunction
  endclass

endpackage
