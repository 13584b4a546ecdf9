// =============================================================================
// hrm_tx_sched_pkg.sv : transmit scheduler internal types
// =============================================================================

package hrm_tx_sched_pkg;

  import hrm_pkg::*;

  // Per-connection word of the scheduler's pace RAM: the earliest next send
  // of a paced connection
  typedef struct packed {
    logic  pace_valid;
    time_t pace_next;
  } sched_word_t;

  // States of a pick
  typedef enum logic [3:0] {
    P_FREE,
    P_LOCK,
    P_RSP,
    P_DEC,
    P_TURN,
    P_RSN,
    P_LOOK,
    P_PKT,
    P_PWAIT,
    P_FIN,
    P_WB
  } pick_state_e;

  // Sources of a packet in a pick, in priority order
  typedef enum logic [1:0] {
    Q_RESEND,
    Q_PDATA,
    Q_PUSH,
    Q_PULL
  } pick_src_e;

  // Packet type of a resend, from its window
  function automatic pkt_type_e resend_type(win_e window);
    case (window)
      WIN_REQ:   return PKT_PULL_REQ;
      WIN_PDATA: return PKT_PULL_DATA;
      default:   return PKT_PUSH_DATA;
    endcase
  endfunction

endpackage
