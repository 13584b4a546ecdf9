// =============================================================================
// tb.sv : descriptor store unit testbench
// =============================================================================

module tb;
  import hrm_pkg::*;

  localparam int unsigned POOL = 64;
  localparam longint MAX_CYCLES = 200000;
  localparam int unsigned DW = 512;

  // Arrays, reader ports and writer ports of the model
  localparam int A_ST = 0, A_PSN = 1, A_TIME = 2, A_LK = 3, NUM_A = 4;
  localparam int NUM_RP = 9;
  localparam int NUM_WP = 7;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic               clk;
  logic               rst_n;

  logic         [1:0] st_wr_valid;
  logic         [1:0] st_wr_ready;
  desc_t        [1:0] st_wr_desc;
  desc_static_t [1:0] st_wr_data;
  logic         [3:0] st_rd_valid;
  logic         [3:0] st_rd_ready;
  desc_t        [3:0] st_rd_desc;
  logic         [3:0] st_rsp_valid;
  desc_static_t [3:0] st_rsp_data;
  logic               psn_wr_valid;
  desc_t              psn_wr_desc;
  desc_psn_t          psn_wr_data;
  logic         [1:0] psn_rd_valid;
  logic         [1:0] psn_rd_ready;
  desc_t        [1:0] psn_rd_desc;
  logic         [1:0] psn_rsp_valid;
  desc_psn_t    [1:0] psn_rsp_data;
  logic               time_wr_valid;
  desc_t              time_wr_desc;
  desc_time_t         time_wr_data;
  logic               time_rd_valid;
  logic               time_rd_ready;
  desc_t              time_rd_desc;
  logic               time_rsp_valid;
  desc_time_t         time_rsp_data;
  logic         [2:0] lk_wr_valid;
  logic         [2:0] lk_wr_ready;
  desc_t        [2:0] lk_wr_desc;
  desc_t        [2:0] lk_wr_next;
  logic         [1:0] lk_rd_valid;
  logic         [1:0] lk_rd_ready;
  desc_t        [1:0] lk_rd_desc;
  logic         [1:0] lk_rsp_valid;
  desc_t        [1:0] lk_rsp_next;
  desc_kind_e   [1:0] lk_rsp_kind;
  seq_t               lk_rsp_rsn;
  logic               rl_rd_valid;
  desc_t              rl_rd_desc;
  logic               rl_rd_self;
  logic               rl_rsp_valid;
  desc_t              rl_rsp_next;
  desc_kind_e         rl_rsp_kind;
  desc_conv_t         st_rsp_conv;
  logic         [1:0] cv_set_valid;
  desc_t        [1:0] cv_set_desc;
  desc_conv_t   [1:0] cv_set_data;

  hrm_desc_store #(
      .POOL(POOL)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .st_wr_valid_i   (st_wr_valid),
      .st_wr_ready_o   (st_wr_ready),
      .st_wr_desc_i    (st_wr_desc),
      .st_wr_data_i    (st_wr_data),
      .st_rd_valid_i   (st_rd_valid),
      .st_rd_ready_o   (st_rd_ready),
      .st_rd_desc_i    (st_rd_desc),
      .st_rsp_valid_o  (st_rsp_valid),
      .st_rsp_data_o   (st_rsp_data),
      .st_rsp_conv_o   (st_rsp_conv),
      .filled_o        (),
      .cv_set_valid_i  (cv_set_valid),
      .cv_set_desc_i   (cv_set_desc),
      .cv_set_data_i   (cv_set_data),
      .psn_wr_valid_i  (psn_wr_valid),
      .psn_wr_desc_i   (psn_wr_desc),
      .psn_wr_data_i   (psn_wr_data),
      .psn_rd_valid_i  (psn_rd_valid),
      .psn_rd_ready_o  (psn_rd_ready),
      .psn_rd_desc_i   (psn_rd_desc),
      .psn_rsp_valid_o (psn_rsp_valid),
      .psn_rsp_data_o  (psn_rsp_data),
      .time_wr_valid_i (time_wr_valid),
      .time_wr_desc_i  (time_wr_desc),
      .time_wr_data_i  (time_wr_data),
      .time_rd_valid_i (time_rd_valid),
      .time_rd_ready_o (time_rd_ready),
      .time_rd_desc_i  (time_rd_desc),
      .time_rsp_valid_o(time_rsp_valid),
      .time_rsp_data_o (time_rsp_data),
      .lk_wr_valid_i   (lk_wr_valid),
      .lk_wr_ready_o   (lk_wr_ready),
      .lk_wr_desc_i    (lk_wr_desc),
      .lk_wr_next_i    (lk_wr_next),
      .lk_rd_valid_i   (lk_rd_valid),
      .lk_rd_ready_o   (lk_rd_ready),
      .lk_rd_desc_i    (lk_rd_desc),
      .lk_rd_self_i    (1'b0),
      .lk_rsp_valid_o  (lk_rsp_valid),
      .lk_rsp_next_o   (lk_rsp_next),
      .lk_rsp_kind_o   (lk_rsp_kind),
      .lk_rsp_rsn_o    (lk_rsp_rsn),
      .rl_rd_valid_i   (rl_rd_valid),
      .rl_rd_desc_i    (rl_rd_desc),
      .rl_rd_self_i    (rl_rd_self),
      .rl_rsp_valid_o  (rl_rsp_valid),
      .rl_rsp_next_o   (rl_rsp_next),
      .rl_rsp_kind_o   (rl_rsp_kind)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Conversions: sets, clears at allocation, answers with the static reads
  // ===========================================================================

  // A read finds every set and clear taken up to and including its own
  // cycle. A set never names a descriptor allocated in the same cycle.
  desc_conv_t conv_sh    [POOL];
  desc_conv_t conv_exp   [4];
  bit         conv_due   [4];
  int         conv_sets;
  int         conv_hits;
  int         conv_same;

  always @(negedge clk) begin
    logic       [1:0] valid;
    desc_t      [1:0] desc;
    desc_conv_t [1:0] data;
    valid = '0;
    desc  = '0;
    data  = '0;
    for (int i = 0; i < 2; i++) begin
      if (rst_n && ($urandom_range(99) < 8)) begin
        int x;
        x = pick_desc();
        if (i == 1 && valid[0] && $urandom_range(3) == 0) x = int'(desc[0]);
        for (int w = 0; w < 2; w++) begin
          if (st_wr_valid[w] && (int'(st_wr_desc[w]) == x)) x = -1;
        end
        if (x >= 0) begin
          valid[i] = 1'b1;
          desc[i]  = desc_t'(x);
          data[i]  = desc_conv_t'(2'($urandom_range(1, 3)));
        end
      end
    end
    cv_set_valid <= valid;
    cv_set_desc  <= desc;
    cv_set_data  <= data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (conv_sh[x]) conv_sh[x] = '0;
      foreach (conv_due[p]) conv_due[p] = 1'b0;
    end else begin
      for (int p = 0; p < 4; p++) begin
        if (conv_due[p] && st_rsp_valid[p]) begin
          if (st_rsp_conv !== conv_exp[p]) begin
            fail($sformatf("reader %0d: conversion %b, expected %b", p, st_rsp_conv, conv_exp[p]));
          end
          if (conv_exp[p] != '0) conv_hits++;
        end else if (conv_due[p] != st_rsp_valid[p]) begin
          fail($sformatf("reader %0d: static answer %b, read taken %b", p, st_rsp_valid[p], conv_due[p]));
        end
        conv_due[p] = 1'b0;
      end
      for (int w = 0; w < 2; w++) begin
        if (st_wr_valid[w] && st_wr_ready[w]) conv_sh[st_wr_desc[w]] = '0;
      end
      if (cv_set_valid == 2'b11 && cv_set_desc[0] == cv_set_desc[1]) conv_same++;
      for (int i = 0; i < 2; i++) begin
        if (cv_set_valid[i]) begin
          conv_sh[cv_set_desc[i]] = conv_sh[cv_set_desc[i]] | cv_set_data[i];
          conv_sets++;
        end
      end
      for (int p = 0; p < 4; p++) begin
        if (st_rd_valid[p] && st_rd_ready[p]) begin
          conv_due[p] = 1'b1;
          conv_exp[p] = conv_sh[st_rd_desc[p]];
        end
      end
    end
  end

  // ===========================================================================
  // Release-walk link copy: its own shadow of links and kinds
  // ===========================================================================

  // A read sees the writes taken before its cycle; the kind comes from the
  // cycle after, addressed by the link read or by the descriptor itself
  typedef struct {
    int         desc;
    bit         self;
    desc_t      next;
    bit         next_known;
    desc_kind_e kind;
    bit         kind_known;
  } rl_read_t;

  desc_t      rl_link      [POOL];
  bit         rl_link_known[POOL];
  desc_kind_e rl_kind_sh   [POOL];
  bit         rl_kind_known[POOL];
  rl_read_t   rl_stage1    [   $];
  rl_read_t   rl_stage2    [   $];
  longint     rl_checked;

  always @(posedge clk) begin
    rl_read_t r;
    if (!rst_n) begin
      rl_rd_valid <= 1'b0;
      rl_stage1.delete();
      rl_stage2.delete();
      for (int x = 0; x < POOL; x++) begin
        rl_link_known[x] = 1'b0;
        rl_kind_known[x] = 1'b0;
      end
    end else begin
      // Answers of reads two cycles old
      if (rl_rsp_valid != (rl_stage2.size() != 0)) fail("release link answer out of step");
      if (rl_stage2.size() != 0) begin
        r = rl_stage2.pop_front();
        if (!r.self && r.next_known && (rl_rsp_next != r.next)) begin
          fail($sformatf("release link of %0d: next %0d, model %0d", r.desc, rl_rsp_next, r.next));
        end
        if (r.kind_known && (rl_rsp_kind != r.kind)) begin
          fail($sformatf("release link of %0d: kind %0d, model %0d", r.desc, rl_rsp_kind, r.kind));
        end
        rl_checked++;
      end

      // Kinds of reads one cycle old, before this cycle's writes
      if (rl_stage1.size() != 0) begin
        int at;
        r            = rl_stage1.pop_front();
        at           = r.self ? r.desc : int'(r.next);
        r.kind_known = (r.self || r.next_known) && rl_kind_known[at];
        r.kind       = rl_kind_sh[at];
        rl_stage2.push_back(r);
      end

      // This cycle's read
      if (rl_rd_valid) begin
        r.desc       = int'(rl_rd_desc);
        r.self       = rl_rd_self;
        r.next       = rl_link[rl_rd_desc];
        r.next_known = rl_link_known[rl_rd_desc];
        rl_stage1.push_back(r);
      end

      // Writes taken this cycle
      for (int i = 0; i < 3; i++) begin
        if (lk_wr_valid[i] && lk_wr_ready[i]) begin
          rl_link[lk_wr_desc[i]]       = lk_wr_next[i];
          rl_link_known[lk_wr_desc[i]] = 1'b1;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (st_wr_valid[i] && st_wr_ready[i]) begin
          rl_kind_sh[st_wr_desc[i]]    = st_wr_data[i].kind;
          rl_kind_known[st_wr_desc[i]] = 1'b1;
        end
      end

      // Next read, often on an index just written. A link never written
      // would address the kind RAM with an unknown value, so it reads the
      // kind of the descriptor itself.
      begin
        int d;
        d = ($urandom_range(0, 1) != 0) ? int'(lk_wr_desc[$urandom_range(0, 2)]) :
            $urandom_range(0, POOL - 1);
        rl_rd_valid <= ($urandom_range(0, 99) < 60);
        rl_rd_desc  <= desc_t'(d);
        rl_rd_self  <= ($urandom_range(0, 3) == 0) || !rl_link_known[d];
      end
    end
  end

  // ===========================================================================
  // Port tables
  // ===========================================================================

  // Reader ports: 0-3 static, 4-5 PSN, 6 time, 7-8 link
  function automatic int rd_array(int p);
    if (p < 4) return A_ST;
    if (p < 6) return A_PSN;
    if (p == 6) return A_TIME;
    return A_LK;
  endfunction

  // Writer ports: 0-1 static, 2 PSN, 3 time, 4-7 link
  function automatic int wr_array(int w);
    if (w < 2) return A_ST;
    if (w == 2) return A_PSN;
    if (w == 3) return A_TIME;
    return A_LK;
  endfunction

  function automatic int array_width(int a);
    case (a)
      A_ST:    return $bits(desc_static_t);
      A_PSN:   return $bits(desc_psn_t);
      A_TIME:  return $bits(desc_time_t);
      default: return $clog2(POOL);
    endcase
  endfunction

  function automatic logic [DW-1:0] rand_value(int a);
    logic [DW-1:0] value;
    for (int k = 0; k < DW / 32; k++) value[32*k+:32] = $urandom;
    return value & ((DW'(1) << array_width(a)) - 1);
  endfunction

  // Port signal access
  function automatic logic rd_valid_of(int p);
    if (p < 4) return st_rd_valid[p];
    if (p < 6) return psn_rd_valid[p-4];
    if (p == 6) return time_rd_valid;
    return lk_rd_valid[p-7];
  endfunction

  function automatic logic rd_ready_of(int p);
    if (p < 4) return st_rd_ready[p];
    if (p < 6) return psn_rd_ready[p-4];
    if (p == 6) return time_rd_ready;
    return lk_rd_ready[p-7];
  endfunction

  function automatic int rd_desc_of(int p);
    if (p < 4) return int'(st_rd_desc[p]);
    if (p < 6) return int'(psn_rd_desc[p-4]);
    if (p == 6) return int'(time_rd_desc);
    return int'(lk_rd_desc[p-7]);
  endfunction

  function automatic logic rsp_valid_of(int p);
    if (p < 4) return st_rsp_valid[p];
    if (p < 6) return psn_rsp_valid[p-4];
    if (p == 6) return time_rsp_valid;
    return lk_rsp_valid[p-7];
  endfunction

  function automatic logic [DW-1:0] rsp_data_of(int p);
    if (p < 4) return DW'(st_rsp_data[p]);
    if (p < 6) return DW'(psn_rsp_data[p-4]);
    if (p == 6) return DW'(time_rsp_data);
    return DW'(lk_rsp_next[p-7]);
  endfunction

  function automatic logic wr_valid_of(int w);
    if (w < 2) return st_wr_valid[w];
    if (w == 2) return psn_wr_valid;
    if (w == 3) return time_wr_valid;
    return lk_wr_valid[w-4];
  endfunction

  // Writers without ready always have their write taken
  function automatic logic wr_ready_of(int w);
    if (w < 2) return st_wr_ready[w];
    if ((w >= 2) && (w <= 3)) return 1'b1;
    return lk_wr_ready[w-4];
  endfunction

  function automatic int wr_desc_of(int w);
    if (w < 2) return int'(st_wr_desc[w]);
    if (w == 2) return int'(psn_wr_desc);
    if (w == 3) return int'(time_wr_desc);
    return int'(lk_wr_desc[w-4]);
  endfunction

  function automatic logic [DW-1:0] wr_data_of(int w);
    if (w < 2) return DW'(st_wr_data[w]);
    if (w == 2) return DW'(psn_wr_data);
    if (w == 3) return DW'(time_wr_data);
    return DW'(lk_wr_next[w-4]);
  endfunction

  function automatic bit wr_has_ready(int w);
    return (w < 2) || (w >= 4);
  endfunction

  function automatic int rd_latency(int p);
    return (rd_array(p) == A_LK) ? 2 : 1;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  logic [DW-1:0] mem         [NUM_A] [POOL];
  bit            known       [NUM_A] [POOL];
  bit            link_written[ POOL];

  // PSN written since the last allocation; a PSN read of any other
  // descriptor answers with the window code WIN_UNSENT
  localparam int unsigned PSN_WIN_LSB = $bits(desc_psn_t) - $bits(win_e);
  bit            picked      [ POOL];
  longint        unsent_hits;
  longint        picked_hits;

  typedef struct {
    logic [DW-1:0]     value;
    bit                value_known;
    logic [DW-1:0]     alt;
    bit                has_alt;
    longint            acc;
    logic [2*POOL-1:0] kinds;
    logic [POOL-1:0]   kinds_known;
    int                kind_alt_desc;
    logic [1:0]        kind_alt;
  } expect_t;

  expect_t expq         [NUM_RP] [$];

  // Driving state
  int      pct_valid;
  int      hot_size;
  int      pct_hot;
  longint  wait_start   [NUM_RP];
  int      max_wait     [NUM_RP];
  longint  wr_wait_start[NUM_WP];
  int      wr_max_wait  [NUM_WP];
  longint  raw_checks   [ NUM_A];
  longint  alt_seen;
  longint  rsp_total;
  longint  cyc;
  bit      failed;
  int      last_wr_desc [ NUM_A];
  longint  last_wr_cyc  [ NUM_A];
  longint  since_reset;

  task automatic fail(string msg);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: %s (cycle %0d)", msg, cyc);
      $fatal(1, "%s", msg);
    end
  endtask

  function automatic int pick_desc();
    if (int'($urandom_range(99)) < pct_hot) return int'($urandom_range(hot_size - 1));
    return int'($urandom_range(POOL - 1));
  endfunction

  function automatic logic [1:0] kind_of(logic [DW-1:0] value);
    desc_static_t fields;
    fields = desc_static_t'(value[$bits(desc_static_t)-1:0]);
    return fields.kind;
  endfunction

  task automatic model_forget();
    for (int a = 0; a < NUM_A; a++) begin
      last_wr_desc[a] = -1;
      for (int x = 0; x < POOL; x++) known[a][x] = 1'b0;
    end
    for (int p = 0; p < NUM_RP; p++) expq[p].delete();
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic drive_reader(int p, int x);
    bit v;
    v = (int'($urandom_range(99)) < pct_valid);
    // A link never written since power-up holds X, and so would the kind
    // RAM address derived from it
    if ((p >= 7) && !link_written[x]) begin
      v = 1'b0;
    end
    if (p < 4) begin
      st_rd_valid[p] <= v;
      st_rd_desc[p]  <= desc_t'(x);
    end else if (p < 6) begin
      psn_rd_valid[p-4] <= v;
      psn_rd_desc[p-4]  <= desc_t'(x);
    end else if (p == 6) begin
      time_rd_valid <= v;
      time_rd_desc  <= desc_t'(x);
    end else begin
      lk_rd_valid[p-7] <= v;
      lk_rd_desc[p-7]  <= desc_t'(x);
    end
  endtask

  task automatic drive_writer(int w, int x);
    bit            v;
    logic [DW-1:0] value;
    v     = (int'($urandom_range(99)) < pct_valid);
    value = rand_value(wr_array(w));
    if (w < 2) begin
      st_wr_valid[w] <= v;
      st_wr_desc[w]  <= desc_t'(x);
      st_wr_data[w]  <= desc_static_t'(value[$bits(desc_static_t)-1:0]);
    end else if (w == 2) begin
      psn_wr_valid <= v;
      psn_wr_desc  <= desc_t'(x);
      psn_wr_data  <= desc_psn_t'(value[$bits(desc_psn_t)-1:0]);
    end else if (w == 3) begin
      time_wr_valid <= v;
      time_wr_desc  <= desc_t'(x);
      time_wr_data  <= desc_time_t'(value[$bits(desc_time_t)-1:0]);
    end else begin
      lk_wr_valid[w-4] <= v;
      lk_wr_desc[w-4]  <= desc_t'(x);
      lk_wr_next[w-4]  <= desc_t'(value[$clog2(POOL)-1:0]);
    end
  endtask

  // ===========================================================================
  // Per-cycle checks
  // ===========================================================================

  task automatic check_response(int p, longint n);
    expect_t          e;
    logic    [DW-1:0] got;
    int               next_desc;
    logic    [   1:0] kind_got;
    if (expq[p].size() == 0) begin
      fail($sformatf("reader %0d: response without request", p));
      return;
    end
    e   = expq[p].pop_front();
    got = rsp_data_of(p);
    rsp_total++;
    if (n - e.acc != longint'(rd_latency(p))) begin
      fail($sformatf("reader %0d: latency %0d", p, n - e.acc));
    end
    if (e.has_alt && (got === e.alt)) begin
      alt_seen++;
    end else if (e.value_known && (got !== e.value)) begin
      fail($sformatf("reader %0d: got %h, model %h", p, got, e.value));
    end

    // Kind of the next descriptor, as of the link read
    if ((rd_array(p) == A_LK) && !$isunknown(got)) begin
      next_desc = int'(got);
      kind_got  = lk_rsp_kind[p-7];
      if (next_desc >= int'(POOL)) begin
        fail($sformatf("link reader %0d: next %0d out of the pool", p, next_desc));
      end else if ((e.kind_alt_desc == next_desc) && (kind_got == e.kind_alt)) begin
        alt_seen++;
      end else if (e.kinds_known[next_desc] && (kind_got !== e.kinds[2*next_desc+:2])) begin
        fail($sformatf(
             "link reader %0d: kind %0d of next %0d, model %0d",
             p,
             kind_got,
             next_desc,
             e.kinds[2*next_desc+:2]
             ));
      end
    end
  endtask

  always @(posedge clk) begin
    longint          n;
    bit              wr_any  [NUM_A];
    int              wr_desc [NUM_A];
    logic   [DW-1:0] wr_value[NUM_A];
    n = cyc;

    if (!rst_n) begin
      if ((st_wr_ready != '0) || (st_rd_ready != '0) || (psn_rd_ready != '0) || time_rd_ready
          || (lk_wr_ready != '0) || (lk_rd_ready != '0)) begin
        fail("request accepted during reset");
      end
      model_forget();
      foreach (picked[x]) picked[x] = 1'b0;
      since_reset = 0;
    end else begin
      // Responses
      for (int p = 0; p < NUM_RP; p++) begin
        if (rsp_valid_of(p)) begin
          check_response(p, n);
        end else if ((expq[p].size() > 0) && (expq[p][0].acc + longint'(rd_latency(p)) <= n)) begin
          fail($sformatf("reader %0d: response missing", p));
        end
      end

      // Writes taken this cycle, one per array at most
      for (int a = 0; a < NUM_A; a++) wr_any[a] = 1'b0;
      for (int w = 0; w < NUM_WP; w++) begin
        if (wr_valid_of(w) && wr_ready_of(w)) begin
          int a;
          a = wr_array(w);
          if (wr_any[a]) fail($sformatf("two writes taken by array %0d", a));
          wr_any[a] = 1'b1;
          if ((n - wr_wait_start[w]) > longint'(wr_max_wait[w])) begin
            wr_max_wait[w] = int'(n - wr_wait_start[w]);
          end
          wr_desc[a]  = wr_desc_of(w);
          wr_value[a] = wr_data_of(w);
        end
      end

      // Reads taken this cycle see the model before this cycle's writes;
      // a write to the same index in the same cycle may also be seen
      for (int p = 0; p < NUM_RP; p++) begin
        if (rd_valid_of(p) && rd_ready_of(p)) begin
          expect_t e;
          int a, x;
          a               = rd_array(p);
          x               = rd_desc_of(p);
          e.value         = mem[a][x];
          e.value_known   = known[a][x];
          e.has_alt       = wr_any[a] && (wr_desc[a] == x);
          e.alt           = wr_value[a];
          e.acc           = n;
          e.kind_alt_desc = -1;
          e.kind_alt      = '0;
          for (int k = 0; k < POOL; k++) begin
            e.kinds[2*k+:2]  = kind_of(mem[A_ST][k]);
            e.kinds_known[k] = known[A_ST][k];
          end
          if (wr_any[A_ST]) begin
            e.kind_alt_desc = wr_desc[A_ST];
            e.kind_alt      = kind_of(wr_value[A_ST]);
          end
          if (a == A_PSN) begin
            if (!picked[x]) begin
              e.value[PSN_WIN_LSB+:$bits(win_e)] = WIN_UNSENT;
              e.alt[PSN_WIN_LSB+:$bits(win_e)]   = WIN_UNSENT;
              if (e.value_known) unsent_hits++;
            end else begin
              picked_hits++;
            end
          end
          expq[p].push_back(e);
          if ((last_wr_desc[a] == x) && (last_wr_cyc[a] == n - 1)) begin
            raw_checks[a]++;
          end
          if ((n - wait_start[p]) > longint'(max_wait[p])) begin
            max_wait[p] = int'(n - wait_start[p]);
          end
        end
      end

      // Apply this cycle's writes
      for (int a = 0; a < NUM_A; a++) begin
        if (wr_any[a]) begin
          mem[a][wr_desc[a]]   = wr_value[a];
          known[a][wr_desc[a]] = 1'b1;
          last_wr_desc[a]      = wr_desc[a];
          last_wr_cyc[a]       = n;
          if (a == A_LK) link_written[wr_desc[a]] = 1'b1;
          if (a == A_ST) picked[wr_desc[a]] = 1'b0;
          if (a == A_PSN) picked[wr_desc[a]] = 1'b1;
        end
      end

      // Requests held through reset are taken from the first cycle after it
      if ((since_reset == 1) && ((time_rd_valid && !time_rd_ready)
                                 || ((st_rd_valid != '0) && (st_rd_ready == '0))
                                 || ((lk_wr_valid != '0) && (lk_wr_ready == '0)))) begin
        fail("request held through reset not taken after it");
      end
      since_reset++;
    end

    // Next requests: a request not taken stays unchanged
    for (int p = 0; p < NUM_RP; p++) begin
      if (!rd_valid_of(p) || (rst_n && rd_ready_of(p))) begin
        drive_reader(p, pick_desc());
        wait_start[p] = n + 1;
      end else if (n - wait_start[p] > 1000) begin
        fail($sformatf("reader %0d stuck", p));
      end
    end
    for (int w = 0; w < NUM_WP; w++) begin
      if (!wr_has_ready(w) || !wr_valid_of(w) || (rst_n && wr_ready_of(w))) begin
        drive_writer(w, pick_desc());
        wr_wait_start[w] = n + 1;
      end else if (n - wr_wait_start[w] > 1000) begin
        fail($sformatf("writer %0d stuck", w));
      end
    end

    if (n > MAX_CYCLES) fail("watchdog: cycle limit");
    cyc = cyc + 1;
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic quiesce();
    int saved;
    saved = pct_valid;
    pct_valid = 0;
    cycles(10);
    pct_valid = saved;
  endtask

  initial begin
    failed      = 1'b0;
    conv_sets   = 0;
    conv_hits   = 0;
    conv_same   = 0;
    unsent_hits = 0;
    picked_hits = 0;
    cyc         = 0;
    rst_n       = 1'b0;
    pct_valid   = 60;
    hot_size    = 4;
    pct_hot     = 50;
    alt_seen    = 0;
    since_reset = 0;
    rsp_total   = 0;
    for (int a = 0; a < NUM_A; a++) raw_checks[a] = 0;
    for (int p = 0; p < NUM_RP; p++) begin
      wait_start[p] = 0;
      max_wait[p]   = 0;
    end
    for (int w = 0; w < NUM_WP; w++) begin
      wr_wait_start[w] = 0;
      wr_max_wait[w]   = 0;
    end
    st_wr_valid   = '0;
    st_rd_valid   = '0;
    psn_wr_valid  = 1'b0;
    psn_rd_valid  = '0;
    time_wr_valid = 1'b0;
    time_rd_valid = 1'b0;
    lk_wr_valid   = '0;
    lk_rd_valid   = '0;
    model_forget();
    for (int x = 0; x < POOL; x++) link_written[x] = 1'b0;

    // Requests are held through reset and taken once it ends
    cycles(4);
    rst_n = 1'b1;
    cycles(20000);

    // Every port busy: round-robin bounds the wait
    pct_valid = 100;
    for (int p = 0; p < NUM_RP; p++) max_wait[p] = 0;
    for (int w = 0; w < NUM_WP; w++) wr_max_wait[w] = 0;
    cycles(3000);
    for (int w = 0; w < NUM_WP; w++) begin
      int bound;
      bound = (w < 2) ? 1 : (w < 4) ? 0 : 2;
      if (wr_max_wait[w] > bound) begin
        fail($sformatf("writer %0d waited %0d cycles with every port busy", w, wr_max_wait[w]));
      end
    end
    for (int p = 0; p < NUM_RP; p++) begin
      int bound;
      bound = (p < 4) ? 3 : (p < 6) ? 1 : (p < 7) ? 0 : 1;
      if (max_wait[p] > bound) begin
        fail($sformatf("reader %0d waited %0d cycles with every port busy", p, max_wait[p]));
      end
    end
    pct_valid = 60;

    // Resets in mid-operation
    for (int i = 0; i < 4; i++) begin
      cycles(1000 + int'($urandom_range(2000)));
      @(negedge clk);
      rst_n = 1'b0;
      cycles(1 + i);
      rst_n = 1'b1;
    end
    cycles(5000);

    // Whole pool, fewer collisions
    pct_hot = 5;
    cycles(10000);
    quiesce();

    for (int a = 0; a < NUM_A; a++) begin
      if (raw_checks[a] == 0) fail($sformatf("array %0d: no read right after a write", a));
    end
    if (alt_seen == 0) fail("no same-cycle read and write of one index");
    if (rl_checked < 1000) fail("release link port hardly read");
    if (conv_hits < 100) fail($sformatf("only %0d static answers carried a conversion", conv_hits));
    if (conv_same == 0) fail("no cycle in which both setters named one descriptor");
    if (unsent_hits < 100) fail($sformatf("only %0d PSN answers of a descriptor allocated again", unsent_hits));
    if (picked_hits < 100) fail($sformatf("only %0d PSN answers after a PSN write", picked_hits));
    $display("PSN answers: %0d unsent, %0d after a PSN write", unsent_hits, picked_hits);
    $display("conversions set: %0d, answers with a conversion: %0d", conv_sets, conv_hits);
    $display("release link answers checked: %0d", rl_checked);
    $display("responses checked: %0d, read right after write per array: %0d %0d %0d %0d",
             rsp_total, raw_checks[A_ST], raw_checks[A_PSN], raw_checks[A_TIME], raw_checks[A_LK]);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
