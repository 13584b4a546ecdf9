// =============================================================================
// hrm_tb_util.svh : knobs, random helpers and packets
// =============================================================================

// =============================================================================
// Plusargs
// =============================================================================

class hrm_tb_knob;
  static function int unsigned get(string name, int unsigned dflt);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return dflt;
  endfunction

  static function longint unsigned get64(string name, longint unsigned dflt);
    longint unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return dflt;
  endfunction

  static function longint unsigned get_hex(string name, longint unsigned dflt);
    longint unsigned value;
    if ($value$plusargs({name, "=%h"}, value)) return value;
    return dflt;
  endfunction

  static function string get_str(string name, string dflt);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return dflt;
  endfunction
endclass

// =============================================================================
// Random helpers
// =============================================================================

function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
  if (hi <= lo) return lo;
  return $urandom_range(hi, lo);
endfunction

function automatic bit chance(int unsigned pct);
  if (pct >= 100) return 1'b1;
  if (pct == 0) return 1'b0;
  return $urandom_range(99, 0) < pct;
endfunction

function automatic bit chance_ppm(int unsigned ppm);
  if (ppm == 0) return 1'b0;
  return $urandom_range(999999, 0) < ppm;
endfunction

// Ready pattern: a random duty with bursts, so stalls last several cycles
class hrm_tb_ready_gen;
  int unsigned pct;
  int unsigned burst;
  int unsigned left;
  bit          level;

  function new(int unsigned pct, int unsigned burst = 8);
    this.pct   = pct;
    this.burst = burst;
    this.left  = 0;
    this.level = 1'b1;
  endfunction

  function bit next();
    if (pct >= 100) return 1'b1;
    if (left == 0) begin
      level = chance(pct);
      left  = rnd(1, burst);
    end
    left--;
    return level;
  endfunction
endclass

// =============================================================================
// Sequence arithmetic
// =============================================================================

function automatic int unsigned seq_add(int unsigned a, int unsigned b);
  return (a + b) & 32'hFF_FFFF;
endfunction

function automatic int unsigned seq_diff(int unsigned a, int unsigned b);
  return (a - b) & 32'hFF_FFFF;
endfunction

function automatic bit seq_before(int unsigned a, int unsigned b);
  return seq_diff(a, b) >= 32'h80_0000;
endfunction

// =============================================================================
// Flow label step: shift left, bit 0 from bits 19 and 16, never zero
// =============================================================================

function automatic int unsigned label_step(int unsigned label);
  int unsigned next = ((label << 1) | (((label >> 19) ^ (label >> 16)) & 1)) & 20'hF_FFFF;
  return (next == 0) ? 1 : next;
endfunction

// =============================================================================
// Cycles and nanoseconds
// =============================================================================

function automatic longint unsigned ns_to_cycles(longint unsigned ns);
  return (ns * 1000 + hrm_tb_base_pkg::CLK_PS - 1) / hrm_tb_base_pkg::CLK_PS;
endfunction

// =============================================================================
// Packet on the wire
// =============================================================================

class hrm_tb_pkt;
  byte unsigned    b[$];
  int unsigned     src;
  bit              sec_err;
  bit              sec_last;
  bit              injected;
  bit              abort;
  longint unsigned t_first;
  longint unsigned t_last;
  longint unsigned ts_first;
  longint unsigned ts_valid;
  longint unsigned rx_ts_lo;
  bit              rx_seen;
  longint unsigned due;
  int unsigned     flow_label;

  function longint unsigned field(int unsigned offset, int unsigned bytes);
    longint unsigned value = 0;
    for (int unsigned k = 0; k < bytes; k++) begin
      value = (value << 8) | ((offset + k < b.size()) ? b[offset + k] : 8'h00);
    end
    return value;
  endfunction

  // Offset of the first nonzero byte in a range, -1 when all are zero
  function int nonzero(int unsigned offset, int unsigned bytes);
    for (int unsigned k = 0; k < bytes; k++) begin
      if (offset + k < b.size() && b[offset + k] != 0) return offset + k;
    end
    return -1;
  endfunction

  function bit zero(int unsigned offset, int unsigned bytes);
    return nonzero(offset, bytes) < 0;
  endfunction

  function int unsigned ptype();     return b.size() > 4 ? b[4] : 0;                endfunction
  function int unsigned flags();     return b.size() > 5 ? b[5] : 0;                endfunction
  function int unsigned dst_gen();   return int'(field(0, 1));                      endfunction
  function int unsigned dst_index(); return int'(field(1, 3));                      endfunction
  function int unsigned psn();       return int'(field(9, 3));                      endfunction
  function int unsigned rsn();       return int'(field(13, 3));                     endfunction
  function int unsigned plen();      return int'(field(28, 2));                     endfunction
  function int unsigned handle();    return int'(field(24, 4));                     endfunction
  function int unsigned src_handle(); return int'(field(48, 4));                    endfunction
  function longint unsigned t1();    return field(16, 8);                           endfunction
  function int unsigned kind();      return int'(field(6, 1));                      endfunction
  function int unsigned code();      return int'(field(7, 1));                      endfunction
  function bit f_ordered();          return flags() >> 7 & 1;                       endfunction
  function bit f_ack_req();          return flags() >> 6 & 1;                       endfunction
  function bit f_retx();             return flags() >> 5 & 1;                       endfunction
  function bit f_full();             return flags() >> 4 & 1;                       endfunction
  function bit [1:0] f_window();     return flags() >> 2 & 3;                       endfunction
  function bit f_error();            return flags() >> 1 & 1;                       endfunction

  function bit is_data_pkt();
    return ptype() inside {8'h01, 8'h02, 8'h03};
  endfunction

  function bit is_ack();
    return ptype() inside {8'h05, 8'h06};
  endfunction

  // Window a data-path packet occupies (win_e), -1 for none
  function int win();
    case (ptype())
      8'h01:   return 0;
      8'h02:   return 1;
      8'h03:   return 2;
      8'h04:   return f_full() ? -1 : int'(f_window());
      default: return -1;
    endcase
  endfunction

  // Window a data-path type belongs to
  static function int unsigned type_win(int unsigned t);
    return (t == 8'h02) ? 1 : (t == 8'h03) ? 2 : 0;
  endfunction

  // BACK and EACK fields
  function int unsigned pdata_cum(); return int'(field(6, 3));                     endfunction
  function int unsigned data_cum();  return int'(field(9, 3));                     endfunction
  function int unsigned req_cum();   return int'(field(13, 3));                    endfunction
  function int unsigned echo_psn();  return int'(field(25, 3));                    endfunction

  // EACK bitmap bit i of the field ending at byte last
  function bit bm(int unsigned last, int unsigned i);
    return b[last - i / 8] >> (i % 8) & 1;
  endfunction

  // Bytes the type and length call for, 0 for an unknown type
  function int unsigned expected_size();
    case (ptype())
      8'h01, 8'h03: return 64 + plen();
      8'h02:        return 64;
      8'h04, 8'h05, 8'h07: return 32;
      8'h06:        return 96;
      default:      return 0;
    endcase
  endfunction

  function string describe();
    return $sformatf("type %02h cid %0d/%0d psn %06h rsn %06h flags %02h len %0d",
                     ptype(), dst_gen(), dst_index(), psn(), rsn(), flags(), b.size());
  endfunction

  function hrm_tb_pkt copy();
    hrm_tb_pkt c = new();
    c.b   = b;
    c.src = src;
    return c;
  endfunction
endclass
