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

  // Transmit backlog bound of interface section 10 for packets of SIZE bytes
  // on the wire and host reads of LAT cycles, with EXTRA packets on top of N
  function automatic longint unsigned backlog_cycles(longint unsigned size, longint unsigned lat,
                                                     longint unsigned extra);
    longint unsigned jobs  = READ_BURSTS + READ_BURSTS / 2;
    longint unsigned count = jobs + 1;
    if (size > 0 && (READ_CREDIT_B + size - 1) / size < count) count = (READ_CREDIT_B + size - 1) / size;
    count += 13 + extra;
    return 100 + 2 * lat + (count * size * 1000 + LINE_MB_PER_CYCLE - 1) / LINE_MB_PER_CYCLE;
  endfunction

  // Init sweep bound from the rise of rst_ni
  localparam int unsigned INIT_BOUND  = 3 * NUM_CONN + POOL + 64;

  // ===========================================================================
  // White-box probe: writes of the scheduler's parameter RAM, for timing only
  // ===========================================================================

  // Wait cycles of the transmit path, counted by hrm_tb_tx_probe
  typedef enum int unsigned {
    TXW_PK_FREE,
    TXW_PK_LOCK_SLOT,
    TXW_PK_LOCK_CONFLICT,
    TXW_PK_LOCK_STORE,
    TXW_PK_LOCK_TAKEN,
    TXW_PK_LOCK_OTHER,
    TXW_PK_RSP,
    TXW_PK_DEC,
    TXW_PK_PKT_SLOT,
    TXW_PK_PKT_JOB,
    TXW_PK_PKT_CMD,
    TXW_PK_PKT,
    TXW_PK_PWAIT_JOB,
    TXW_PK_PWAIT_LINK,
    TXW_PK_FIN,
    TXW_PK_WB_ARM,
    TXW_PK_WB_WR,
    TXW_PK_WB_RQ,
    TXW_PK_WB,
    TXW_PK_SENT,
    TXW_PK_START,
    TXW_RING_NO_PICK,
    TXW_RING_NO_SLOT,
    TXW_RING_OTHER,
    TXW_RING_EMPTY,
    TXW_SLOTS_FULL,
    TXW_SLOTS_QUEUED,
    TXW_SLOTS_RESERVED,
    TXW_FMT_WAIT,
    TXW_SCH_TMR,
    TXW_SCH_REF,
    TXW_SCH_STORE_FULL,
    TXW_ST_GRANT_ACK,
    TXW_ST_GRANT_SCHED,
    TXW_ST_GRANT_TGT,
    TXW_ST_GRANT_INI,
    TXW_ST_GRANT_REGS,
    TXW_ST_HELD_ACK,
    TXW_ST_HELD_SCHED,
    TXW_ST_HELD_TGT,
    TXW_ST_HELD_INI,
    TXW_ST_HELD_REGS,
    TXW_ST_FULL_ACK,
    TXW_ST_FULL_SCHED,
    TXW_ST_FULL_TGT,
    TXW_ST_FULL_INI,
    TXW_ST_FULL_REGS,
    TXW_ST_PEND_ACK,
    TXW_ST_PEND_SCHED,
    TXW_ST_PEND_TGT,
    TXW_ST_PEND_INI,
    TXW_ST_PEND_REGS,
    TXW_ST_AGED_ACK,
    TXW_ST_AGED_SCHED,
    TXW_ST_AGED_TGT,
    TXW_ST_AGED_INI,
    TXW_ST_AGED_REGS,
    TXW_ST_ARB_ACK,
    TXW_ST_ARB_SCHED,
    TXW_ST_ARB_TGT,
    TXW_ST_ARB_INI,
    TXW_ST_ARB_REGS,
    TXW_ST_OTHER_ACK,
    TXW_ST_OTHER_SCHED,
    TXW_ST_OTHER_TGT,
    TXW_ST_OTHER_INI,
    TXW_ST_OTHER_REGS,
    TXW_LOCKS_B0,
    TXW_LOCKS_B1,
    TXW_PEND_B0,
    TXW_PEND_B1,
    TXW_IN_ACC_DESC,
    TXW_IN_ACC_FULL,
    TXW_IN_ACC_OTHER,
    TXW_IN_CONFLICT,
    TXW_IN_NO_DESC,
    TXW_IN_WAIT_FULL,
    TXW_IN_STORE_FULL,
    TXW_IN_OTHER,
    TXW_IN_RSP_WAIT,
    TXW_IN_WAITING,
    TXW_IN_E2_STATIC,
    TXW_IN_E2_LINK,
    TXW_IN_E2_OTHER,
    TXW_IN_LOCKS,
    TXW_IN_COMMITS,
    TXW_FL_EMPTY,
    TXW_FL_TAKEN,
    TXW_FL_NO_OFFER,
    TXW_DS_LK_RD_SCHED_WAIT,
    TXW_DS_LK_RD_ACK_WAIT,
    TXW_DS_ST_WR_INI_WAIT,
    TXW_DS_ST_WR_TGT_WAIT,
    TXW_DS_LK_WR_INI_WAIT,
    TXW_DS_LK_WR_TGT_WAIT,
    TXW_DS_LK_WR_SCHED_WAIT,
    TXW_DS_LK_WR_ACK_WAIT,
    TXW_DS_ST_RD_FMT_WAIT,
    TXW_DS_ST_RD_INI_WAIT,
    TXW_DS_ST_RD_TGT_WAIT,
    TXW_DS_ST_RD_ACK_WAIT,
    TXW_DS_LK_RD_SCHED,
    TXW_DS_LK_RD_ACK,
    TXW_ACK_RX,
    TXW_ACK_LOCK,
    TXW_SCH_LOCK_PICK,
    TXW_SCH_LOCK_RUE,
    TXW_RUE_RES_WAIT,
    TXW_RUE_EVT_WAIT,
    TXW_TMR_CMD,
    TXW_TMR_MOVE,
    TXW_TMR_ISSUE,
    TXW_TMR_WHEEL,
    TXW_TMR_CMD_WAIT,
    TXW_TMR_NEXT_WR,
    TXW_TMR_PREV_WR,
    TXW_LINK_WR,
    TXW_LINK_RD_RELEASE,
    TXW_REF_MSG,
    TXW_STATIC_RD,
    TXW_NUM
  } txw_e;

  localparam txw_e TXW_ST_GRANT = TXW_ST_GRANT_ACK;
  localparam txw_e TXW_ST_HELD  = TXW_ST_HELD_ACK;
  localparam txw_e TXW_ST_FULL  = TXW_ST_FULL_ACK;
  localparam txw_e TXW_ST_PEND  = TXW_ST_PEND_ACK;
  localparam txw_e TXW_ST_AGED  = TXW_ST_AGED_ACK;
  localparam txw_e TXW_ST_ARB   = TXW_ST_ARB_ACK;
  localparam txw_e TXW_ST_OTHER = TXW_ST_OTHER_ACK;
  localparam txw_e TXW_DS_LK_RD = TXW_DS_LK_RD_SCHED_WAIT;
  localparam txw_e TXW_DS_ST_WR = TXW_DS_ST_WR_INI_WAIT;
  localparam txw_e TXW_DS_LK_WR = TXW_DS_LK_WR_INI_WAIT;
  localparam txw_e TXW_DS_ST_RD = TXW_DS_ST_RD_FMT_WAIT;

  class hrm_tb_probe;
    static longint unsigned prm_cycle[2][$];
    static int unsigned     prm_conn[2][$];

    static function void prm_write(int unsigned e, longint unsigned cycle, int unsigned conn);
      prm_cycle[e].push_back(cycle);
      prm_conn[e].push_back(conn);
    endfunction

    // Expected RSN stepped over a recorded run of fills
    static int unsigned fill_steps[2];

    // NACK_UNSYNC resends that met a walk past the base of its window
    static int unsigned unsync_walks[2];

    // Transmit path wait counts, and whether a probe is placed
    static longint unsigned tx_wait[2][TXW_NUM];
    static bit              tx_placed[2];

    static function void count(int unsigned e, txw_e k);
      tx_wait[e][k]++;
    endfunction

    static function void add(int unsigned e, txw_e k, longint unsigned n);
      tx_wait[e][k] += n;
    endfunction

    // Counts since a snapshot, per packet and per cycle, one line each
    static function void tx_report(int unsigned e, longint unsigned from[TXW_NUM], longint unsigned pkts,
                                   longint unsigned cycles);
      if (!tx_placed[e]) begin
        $display("PROBE no transmit probe in this run");
        return;
      end
      for (int unsigned k = 0; k < TXW_NUM; k++) begin
        longint unsigned n = tx_wait[e][k] - from[k];
        txw_e kind = txw_e'(k);
        if (n == 0) continue;
        $display("PROBE %-22s %10d  %8.3f per packet  %6.3f per cycle", kind.name(), n,
                 (pkts > 0) ? real'(n) / real'(pkts) : 0.0, (cycles > 0) ? real'(n) / real'(cycles) : 0.0);
      end
    endfunction
  endclass

  // ===========================================================================
  // Time of each end ahead of the clock, for cases that move ts_i faster
  // ===========================================================================

  // tb adds step[e] ns to ahead[e] every cycle, on top of the clock's own
  // time, so ts_i never decreases
  class hrm_tb_ts;
    static longint unsigned ahead[2];
    static longint unsigned step[2];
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
          out = {out, digit ? "#" : token, (k < msg.len()) ? string'(" ") : ""};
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
