// =============================================================================
// hrm_rx_parse_pkg.sv : receive parser internal types
// =============================================================================

package hrm_rx_parse_pkg;

  import hrm_pkg::*;

  // Packets retired without a context access
  typedef enum logic [1:0] {
    NOREQ_NONE = 2'd0,
    NOREQ_SEC  = 2'd1,  // security engine error
    NOREQ_BAD  = 2'd2   // byte count, length, window or connection
  } rx_noreq_e;

  // Decoded header of a packet that reaches admission
  typedef struct packed {
    rx_noreq_e            noreq;
    logic                 hold;        // payload beats follow in the hold FIFO
    logic [23:0]          index;
    pkt_type_e            pkt_type;
    pkt_flags_t           flags;
    gen_t                 gen;
    seq_t                 psn;
    seq_t                 rsn;
    seq_t                 req_psn;     // request base of a full RESYNC
    seq_t                 pdata_psn;   // pull-data base of a full RESYNC
    logic [7:0]           kind;
    logic [7:0]           code;
    logic [31:0]          handle;
    logic [31:0]          src_handle;
    len_t                 len;
    logic [63:0]          t1;
    logic [ULP_HDR_W-1:0] ulp_hdr;
    time_t                arrival;
  } rx_pinfo_t;

  typedef enum logic [1:0] {
    DEST_NONE = 2'd0,
    DEST_TGT  = 2'd1,
    DEST_PD   = 2'd2
  } rx_dest_e;

  // Admission result, in packet order, for the payload drain
  typedef struct packed {
    rx_dest_e     dest;
    logic         hold;
    len_t         beats;
    logic [7:0]   nbytes;   // bytes in the last beat
    logic         ack_req;  // acknowledge at once when accepted
    logic         probe;    // CIE record lookup, no payload
    rx_pkt_meta_t meta;
  } rx_disp_t;

  // A valid stamp within (lo, now], circularly, is younger than the interval
  // that gave lo = now - interval. One compare deep, unlike (now - stamp) >=
  // ivl. The circular compare is exact because the generator's sweep clears
  // the valid bit of every stamp before it is 2^32 ns old.
  function automatic logic stamp_recent(logic valid, time_t stamp, time_t lo, time_t now);
    if (lo <= now) begin
      return valid && (stamp > lo) && (stamp <= now);
    end
    return valid && ((stamp > lo) || (stamp <= now));
  endfunction

  // Admission NACK stamp of a window; the unused code reads the push-data one
  function automatic time_t nack_stamp(time_t [NUM_WIN-1:0] stamps, win_e win);
    unique case (win)
      WIN_REQ:   return stamps[WIN_REQ];
      WIN_PDATA: return stamps[WIN_PDATA];
      default:   return stamps[WIN_DATA];
    endcase
  endfunction

  function automatic logic nack_stamp_v(logic [NUM_WIN-1:0] valid, win_e win);
    unique case (win)
      WIN_REQ:   return valid[WIN_REQ];
      WIN_PDATA: return valid[WIN_PDATA];
      default:   return valid[WIN_DATA];
    endcase
  endfunction

endpackage
