// =============================================================================
// hrm_tb_mem.svh : host memory contents and AXI4 read slave
// =============================================================================

// =============================================================================
// Host memory
// =============================================================================

// Contents are a hash of the address and a per-page salt, so nothing is
// stored. A buffer sits in its own 16 KB slot, and a slot is live while its
// owner allows reads. Reuse changes the salt, so a late read returns other
// data and the payload check fails as well.
class hrm_tb_hostmem;
  localparam int unsigned SLOT_SHIFT = 14;
  localparam byte         LIVE       = 1;
  localparam byte         CLOSED     = 2;

  int unsigned     end_id;
  int unsigned     salt[longint unsigned];
  byte             slot_state[longint unsigned];
  string           slot_owner[longint unsigned];
  longint unsigned err_lo;
  longint unsigned err_hi;

  // beats answered in error on the read port
  longint unsigned err_beat_addr[$];
  longint unsigned err_beat_at[$];

  function new(int unsigned end_id);
    this.end_id = end_id;
    err_lo      = 64'hFFFF_FFFF_FFFF_FFFF;
    err_hi      = 0;
  endfunction

  function byte unsigned rd(longint unsigned addr);
    bit [31:0] x;
    int unsigned s;
    s = salt.exists(addr >> 12) ? salt[addr >> 12] : 0;
    x = addr[31:0] ^ (addr[63:32] * 32'h9E37_79B1) ^ (s * 32'h85EB_CA6B) ^ (end_id * 32'hC2B2_AE35);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x[7:0];
  endfunction

  function void snapshot(longint unsigned addr, int unsigned len, ref byte unsigned data[$]);
    data.delete();
    for (int unsigned k = 0; k < len; k++) data.push_back(rd(addr + k));
  endfunction

  function void note_error(longint unsigned addr, longint unsigned now);
    err_beat_addr.push_back(addr);
    err_beat_at.push_back(now);
  endfunction

  // First beat in error within a range at or after a cycle, or 0
  function longint unsigned first_error(longint unsigned addr, int unsigned len,
                                        longint unsigned after);
    foreach (err_beat_at[j]) begin
      if (err_beat_at[j] >= after && err_beat_addr[j] < addr + len &&
          err_beat_addr[j] + hrm_tb_base_pkg::BEAT_B > addr) begin
        return err_beat_at[j];
      end
    end
    return 0;
  endfunction

  function bit in_error(longint unsigned addr, int unsigned len);
    if (len == 0) return 1'b0;
    return (addr + len > err_lo) && (addr < err_hi);
  endfunction

  function void open(longint unsigned addr, string owner);
    longint unsigned slot = addr >> SLOT_SHIFT;
    if (slot_state.exists(slot) && slot_state[slot] == LIVE) begin
      hrm_tb_log::error($sformatf("end %0d: buffer slot %h opened twice", end_id, slot));
    end
    if (slot_state.exists(slot)) begin
      for (int unsigned p = 0; p < 4; p++) begin
        longint unsigned k = (slot << 2) + p;
        salt[k] = salt.exists(k) ? salt[k] + 1 : 1;
      end
    end
    slot_state[slot] = LIVE;
    slot_owner[slot] = owner;
  endfunction

  function void close(longint unsigned addr);
    slot_state[addr >> SLOT_SHIFT] = CLOSED;
  endfunction

  function bit is_live(longint unsigned addr);
    longint unsigned slot = addr >> SLOT_SHIFT;
    return slot_state.exists(slot) && slot_state[slot] == LIVE;
  endfunction

  // Every slot a read touches must be live
  function void check_read(longint unsigned addr, int unsigned bytes);
    longint unsigned first = addr >> SLOT_SHIFT;
    longint unsigned last  = (addr + bytes - 1) >> SLOT_SHIFT;
    for (longint unsigned slot = first; slot <= last; slot++) begin
      if (!slot_state.exists(slot)) begin
        hrm_tb_log::error($sformatf("end %0d: read at %h outside every buffer", end_id, addr));
      end else if (slot_state[slot] != LIVE) begin
        hrm_tb_log::error($sformatf("end %0d: read at %h of %s after the ULP released it",
                                    end_id, addr, slot_owner[slot]));
      end
    end
  endfunction
endclass

// =============================================================================
// AXI4 read slave
// =============================================================================

class hrm_tb_axi_slave;
  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned due;
  } burst_t;

  virtual hrm_tb_if vif;
  hrm_tb_hostmem    mem;
  hrm_tb_cov        cov;
  int unsigned      end_id;
  int unsigned      lat_min;
  int unsigned      lat_max;
  hrm_tb_ready_gen  ar_gen;
  hrm_tb_ready_gen  r_gen;
  burst_t           bursts[$];
  int unsigned      beat;
  longint unsigned  last_due;
  int unsigned      out_bursts;
  int unsigned      out_bytes;
  int unsigned      max_bursts;
  int unsigned      max_bytes;
  longint unsigned  bytes_read;
  int unsigned      err_bursts;

  function new(virtual hrm_tb_if vif, hrm_tb_hostmem mem, hrm_tb_cov cov, int unsigned end_id);
    this.vif    = vif;
    this.mem    = mem;
    this.cov    = cov;
    this.end_id = end_id;
    lat_min     = hrm_tb_knob::get("MEM_LAT_MIN", 20);
    lat_max     = hrm_tb_knob::get("MEM_LAT_MAX", 60);
    if (lat_max < lat_min) lat_max = lat_min;
    ar_gen      = new(hrm_tb_knob::get("MEM_AR_PCT", 100));
    r_gen       = new(hrm_tb_knob::get("MEM_R_PCT", 100));
  endfunction

  function void flush();
    bursts.delete();
    beat       = 0;
    out_bursts = 0;
    out_bytes  = 0;
    last_due   = 0;
  endfunction

  task run();
    vif.m_axi_arready <= 1'b0;
    vif.m_axi_rvalid  <= 1'b0;
    vif.m_axi_rid     <= 1'b0;
    vif.m_axi_rdata   <= '0;
    vif.m_axi_rresp   <= 2'b00;
    vif.m_axi_rlast   <= 1'b0;
    flush();
    forever begin
      @(posedge vif.clk);
      if (!vif.drv_ok) begin
        flush();
        vif.m_axi_arready <= 1'b0;
        vif.m_axi_rvalid  <= 1'b0;
        continue;
      end
      if (vif.m_axi_arvalid && !vif.m_axi_arready) cov.sample_bp(hrm_tb_cov::BP_AR);
      if (vif.m_axi_rvalid && !vif.m_axi_rready) cov.sample_bp(hrm_tb_cov::BP_R);
      sample_ar();
      sample_r();
      drive_r();
      vif.m_axi_arready <= ar_gen.next();
    end
  endtask

  function void sample_ar();
    burst_t b;
    longint unsigned lat;
    if (!(vif.m_axi_arvalid && vif.m_axi_arready)) return;
    b.addr  = vif.m_axi_araddr;
    b.beats = int'(vif.m_axi_arlen) + 1;
    lat     = rnd(lat_min, lat_max);
    b.due   = vif.cycle + lat;
    if (b.due < last_due) b.due = last_due;
    last_due = b.due;
    bursts.push_back(b);
    out_bursts++;
    out_bytes += b.beats * hrm_tb_base_pkg::BEAT_B;
    if (out_bursts > max_bursts) max_bursts = out_bursts;
    if (out_bytes > max_bytes) max_bytes = out_bytes;
    if (out_bursts > hrm_tb_base_pkg::READ_BURSTS) begin
      hrm_tb_log::error($sformatf("end %0d: %0d read bursts outstanding", end_id, out_bursts));
    end
    if (out_bytes > hrm_tb_base_pkg::READ_CREDIT_B) begin
      hrm_tb_log::error($sformatf("end %0d: %0d read bytes outstanding", end_id, out_bytes));
    end
    mem.check_read(b.addr, b.beats * hrm_tb_base_pkg::BEAT_B);
    if (mem.in_error(b.addr, b.beats * hrm_tb_base_pkg::BEAT_B)) err_bursts++;
  endfunction

  function void sample_r();
    if (!(vif.m_axi_rvalid && vif.m_axi_rready)) return;
    if (vif.m_axi_rresp[1] && bursts.size() > 0) begin
      mem.note_error(bursts[0].addr + beat * hrm_tb_base_pkg::BEAT_B, vif.cycle);
    end
    beat++;
    bytes_read += hrm_tb_base_pkg::BEAT_B;
    out_bytes  -= hrm_tb_base_pkg::BEAT_B;
    if (beat == bursts[0].beats) begin
      out_bursts--;
      void'(bursts.pop_front());
      beat = 0;
    end
  endfunction

  function void drive_r();
    logic [hrm_tb_base_pkg::DATA_W-1:0] data;
    longint unsigned base;
    bit hold;
    hold = vif.m_axi_rvalid && !vif.m_axi_rready;
    if (hold) return;
    if (bursts.size() == 0 || bursts[0].due > vif.cycle || !r_gen.next()) begin
      vif.m_axi_rvalid <= 1'b0;
      return;
    end
    base = bursts[0].addr + beat * hrm_tb_base_pkg::BEAT_B;
    for (int unsigned k = 0; k < hrm_tb_base_pkg::BEAT_B; k++) data[8*k +: 8] = mem.rd(base + k);
    vif.m_axi_rvalid <= 1'b1;
    vif.m_axi_rdata  <= data;
    vif.m_axi_rlast  <= (beat + 1 == bursts[0].beats);
    vif.m_axi_rresp  <= mem.in_error(base, hrm_tb_base_pkg::BEAT_B) ? 2'b10 : 2'b00;
  endfunction
endclass
