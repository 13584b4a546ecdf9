// =============================================================================
// hrm_tb_tx_probe.sv : wait cycles of the transmit path, for perf cases
// =============================================================================

// Reads the units of its end by upward names, so it is placed next to u_dut
// and never in a netlist run. The counts go to hrm_tb_probe::tx_wait.
module hrm_tb_tx_probe
  import hrm_tb_base_pkg::*;
  import hrm_tx_sched_pkg::*;
#(
    parameter int unsigned END = 0
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int unsigned NUM_PICKS = 16;
  localparam int unsigned TX_CLI = 5;
  localparam int unsigned WAIT_DEPTH = 8;

  typedef hrm_tb_probe probe_t;

  initial probe_t::tx_placed[END] = 1'b1;

  // ===========================================================================
  // Picks
  // ===========================================================================

  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_pick
    always @(posedge clk_i) begin
      if (rst_ni) begin
        case (u_dut.u_tx_sched.g_pick[p].u_pick.state_q)
          P_FREE: probe_t::count(END, TXW_PK_FREE);
          P_LOCK: begin
            if (!u_dut.u_tx_sched.g_pick[p].u_pick.slot_q) begin
              probe_t::count(END, TXW_PK_LOCK_SLOT);
            end else if (u_dut.u_tx_sched.u_lock.conflict[p]) begin
              probe_t::count(END, TXW_PK_LOCK_CONFLICT);
            end else if (u_dut.u_tx_sched.u_lock.ctx_req_valid_o &&
                         (u_dut.u_tx_sched.u_lock.id == p)) begin
              if (!u_dut.u_tx_sched.u_lock.ctx_req_ready_i) begin
                probe_t::count(END, TXW_PK_LOCK_STORE);
              end else begin
                probe_t::count(END, TXW_PK_LOCK_TAKEN);
              end
            end else begin
              probe_t::count(END, TXW_PK_LOCK_OTHER);
            end
          end
          P_RSP: probe_t::count(END, TXW_PK_RSP);
          P_DEC, P_LOOK: probe_t::count(END, TXW_PK_DEC);
          P_PKT: begin
            if (u_dut.u_tx_sched.g_pick[p].u_pick.want && !u_dut.u_tx_sched.g_pick[p].u_pick.slot_q) begin
              probe_t::count(END, TXW_PK_PKT_SLOT);
            end else if (u_dut.u_tx_sched.g_pick[p].u_pick.job_valid_o &&
                         !u_dut.u_tx_sched.g_pick[p].u_pick.job_ready_i) begin
              probe_t::count(END, TXW_PK_PKT_JOB);
            end else if (u_dut.u_tx_sched.g_pick[p].u_pick.cmd_valid_o &&
                         !u_dut.u_tx_sched.g_pick[p].u_pick.cmd_ready_i) begin
              probe_t::count(END, TXW_PK_PKT_CMD);
            end else begin
              probe_t::count(END, TXW_PK_PKT);
            end
          end
          P_PWAIT: begin
            if (!u_dut.u_tx_sched.g_pick[p].u_pick.unit_done_q &&
                !u_dut.u_tx_sched.g_pick[p].u_pick.job_done_i) begin
              probe_t::count(END, TXW_PK_PWAIT_JOB);
            end else begin
              probe_t::count(END, TXW_PK_PWAIT_LINK);
            end
          end
          P_FIN: probe_t::count(END, TXW_PK_FIN);
          P_WB: begin
            if (u_dut.u_tx_sched.g_pick[p].u_pick.arm_valid_o &&
                !u_dut.u_tx_sched.g_pick[p].u_pick.arm_ready_i) begin
              probe_t::count(END, TXW_PK_WB_ARM);
            end else if (u_dut.u_tx_sched.g_pick[p].u_pick.wr_valid_o &&
                         !u_dut.u_tx_sched.g_pick[p].u_pick.wr_ready_i) begin
              probe_t::count(END, TXW_PK_WB_WR);
            end else if (u_dut.u_tx_sched.g_pick[p].u_pick.rq_valid_o &&
                         !u_dut.u_tx_sched.g_pick[p].u_pick.rq_ready_i) begin
              probe_t::count(END, TXW_PK_WB_RQ);
            end else begin
              probe_t::count(END, TXW_PK_WB);
            end
          end
          default: ;
        endcase
        if (u_dut.u_tx_sched.g_pick[p].u_pick.pkt_fire) probe_t::count(END, TXW_PK_SENT);
        if (u_dut.u_tx_sched.g_pick[p].u_pick.start_valid_i) probe_t::count(END, TXW_PK_START);
      end
    end
  end

  // ===========================================================================
  // Ring, command slots and output
  // ===========================================================================

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_dut.u_tx_sched.pop_valid && !u_dut.u_tx_sched.pop_ready) begin
        if (u_dut.u_tx_sched.pk_free == '0) probe_t::count(END, TXW_RING_NO_PICK);
        else if (!u_dut.u_tx_sched.pop_slot_ok) probe_t::count(END, TXW_RING_NO_SLOT);
        else probe_t::count(END, TXW_RING_OTHER);
      end
      if (!u_dut.u_tx_sched.pop_valid && (u_dut.u_tx_sched.pk_free != '0)) begin
        probe_t::count(END, TXW_RING_EMPTY);
      end
      if (!u_dut.u_tx_sched.u_out.slot_avail) probe_t::count(END, TXW_SLOTS_FULL);
      probe_t::add(END, TXW_SLOTS_QUEUED, u_dut.u_tx_sched.u_out.cmdq_count);
      probe_t::add(END, TXW_SLOTS_RESERVED, u_dut.u_tx_sched.u_out.resv_q);
      if (u_dut.u_tx_sched.cmd_valid_o && !u_dut.u_tx_sched.cmd_ready_i) begin
        probe_t::count(END, TXW_FMT_WAIT);
      end
      if (u_dut.u_tx_sched.tmr_valid_o && !u_dut.u_tx_sched.tmr_ready_i) begin
        probe_t::count(END, TXW_SCH_TMR);
      end
      if (u_dut.u_tx_sched.ref_valid_o && !u_dut.u_tx_sched.ref_ready_i) begin
        probe_t::count(END, TXW_SCH_REF);
      end
      if (u_dut.u_tx_sched.ctx_req_valid_o && !u_dut.u_tx_sched.ctx_req_ready_i) begin
        probe_t::count(END, TXW_SCH_STORE_FULL);
      end
      if (u_dut.u_tx_sched.lk_fire) begin
        if (u_dut.u_tx_sched.lk_take[NUM_PICKS]) probe_t::count(END, TXW_SCH_LOCK_RUE);
        else probe_t::count(END, TXW_SCH_LOCK_PICK);
      end
      if (u_dut.u_ack_proc.rx_valid_i && u_dut.u_ack_proc.rx_ready_o) probe_t::count(END, TXW_ACK_RX);
      if (u_dut.u_ack_proc.ctx_req_valid_o && u_dut.u_ack_proc.ctx_req_ready_i) begin
        probe_t::count(END, TXW_ACK_LOCK);
      end
      if (u_dut.u_tx_sched.rue_valid_i && !u_dut.u_tx_sched.rue_ready_o) probe_t::count(END, TXW_RUE_RES_WAIT);
      if (u_dut.u_rue.evt_valid_i && !u_dut.u_rue.evt_ready_o) probe_t::count(END, TXW_RUE_EVT_WAIT);
    end
  end

  // ===========================================================================
  // tx_ctx grants, per client and bank
  // ===========================================================================

  for (genvar c = 0; c < TX_CLI; c++) begin : g_client
    always @(posedge clk_i) begin
      if (rst_ni) begin
        for (int b = 0; b < 2; b++) begin
          automatic logic valid, grant, held, full, pend, elig, urgent_block;
          if (b == 0) begin
            valid = u_dut.u_tx_ctx.g_bank[0].u_bank.req_valid_i[c];
            grant = u_dut.u_tx_ctx.g_bank[0].u_bank.grant_o[c];
            held  = u_dut.u_tx_ctx.g_bank[0].u_bank.held_other[c] ||
                    u_dut.u_tx_ctx.g_bank[0].u_bank.rmw_near_any[c];
            full  = u_dut.u_tx_ctx.g_bank[0].u_bank.slot_wait[c];
            pend  = u_dut.u_tx_ctx.g_bank[0].u_bank.pend_hit[c];
            elig  = u_dut.u_tx_ctx.g_bank[0].u_bank.elig[c];
            urgent_block = u_dut.u_tx_ctx.g_bank[0].u_bank.elig_base[c] && !elig;
          end else begin
            valid = u_dut.u_tx_ctx.g_bank[1].u_bank.req_valid_i[c];
            grant = u_dut.u_tx_ctx.g_bank[1].u_bank.grant_o[c];
            held  = u_dut.u_tx_ctx.g_bank[1].u_bank.held_other[c] ||
                    u_dut.u_tx_ctx.g_bank[1].u_bank.rmw_near_any[c];
            full  = u_dut.u_tx_ctx.g_bank[1].u_bank.slot_wait[c];
            pend  = u_dut.u_tx_ctx.g_bank[1].u_bank.pend_hit[c];
            elig  = u_dut.u_tx_ctx.g_bank[1].u_bank.elig[c];
            urgent_block = u_dut.u_tx_ctx.g_bank[1].u_bank.elig_base[c] && !elig;
          end
          if (valid && grant) probe_t::count(END, txw_e'(TXW_ST_GRANT + c));
          if (valid && !grant) begin
            if (held) probe_t::count(END, txw_e'(TXW_ST_HELD + c));
            else if (full) probe_t::count(END, txw_e'(TXW_ST_FULL + c));
            else if (pend) probe_t::count(END, txw_e'(TXW_ST_PEND + c));
            else if (urgent_block) probe_t::count(END, txw_e'(TXW_ST_AGED + c));
            else if (elig) probe_t::count(END, txw_e'(TXW_ST_ARB + c));
            else probe_t::count(END, txw_e'(TXW_ST_OTHER + c));
          end
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int e = 0; e < 16; e++) begin
        if (u_dut.u_tx_ctx.g_bank[0].u_bank.lock_state_q[e] != 0) probe_t::count(END, TXW_LOCKS_B0);
        if (u_dut.u_tx_ctx.g_bank[1].u_bank.lock_state_q[e] != 0) probe_t::count(END, TXW_LOCKS_B1);
        if (u_dut.u_tx_ctx.g_bank[0].u_bank.lock_state_q[e] == 2) probe_t::count(END, TXW_PEND_B0);
        if (u_dut.u_tx_ctx.g_bank[1].u_bank.lock_state_q[e] == 2) probe_t::count(END, TXW_PEND_B1);
      end
    end
  end

  // ===========================================================================
  // Intake and free list
  // ===========================================================================

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_dut.u_init_tl.u_intake.push_valid_i && !u_dut.u_init_tl.u_intake.push_ready_o) begin
        if (!u_dut.u_init_tl.u_intake.desc_room) probe_t::count(END, TXW_IN_ACC_DESC);
        else if (!u_dut.u_init_tl.u_intake.i1_in_ready) probe_t::count(END, TXW_IN_ACC_FULL);
        else probe_t::count(END, TXW_IN_ACC_OTHER);
      end
      if (u_dut.u_init_tl.u_intake.i1_valid && !u_dut.u_init_tl.u_intake.i1_pop) begin
        if (u_dut.u_init_tl.u_intake.conflict) probe_t::count(END, TXW_IN_CONFLICT);
        else if (!u_dut.u_init_tl.u_intake.desc_ok) probe_t::count(END, TXW_IN_NO_DESC);
        else if (int'(u_dut.u_init_tl.u_intake.w_count_q) >= WAIT_DEPTH) probe_t::count(END, TXW_IN_WAIT_FULL);
        else if (u_dut.u_init_tl.u_intake.ctx_req_valid_o && !u_dut.u_init_tl.u_intake.ctx_req_ready_i) begin
          probe_t::count(END, TXW_IN_STORE_FULL);
        end else probe_t::count(END, TXW_IN_OTHER);
      end
      if ((u_dut.u_init_tl.u_intake.w_count_q != 0) && !u_dut.u_init_tl.u_intake.head_attach &&
          !u_dut.u_init_tl.u_intake.rspq_valid) begin
        probe_t::count(END, TXW_IN_RSP_WAIT);
      end
      probe_t::add(END, TXW_IN_WAITING, u_dut.u_init_tl.u_intake.w_count_q);
      if (u_dut.u_init_tl.u_intake.e2_valid_q && !u_dut.u_init_tl.u_intake.e2_done) begin
        if (u_dut.u_init_tl.u_intake.st_wr_valid_o && !u_dut.u_init_tl.u_intake.st_wr_ready_i) begin
          probe_t::count(END, TXW_IN_E2_STATIC);
        end else if (u_dut.u_init_tl.u_intake.lk_wr_valid_o && !u_dut.u_init_tl.u_intake.lk_wr_ready_i) begin
          probe_t::count(END, TXW_IN_E2_LINK);
        end else begin
          probe_t::count(END, TXW_IN_E2_OTHER);
        end
      end
      if (u_dut.u_init_tl.u_intake.issue_fire) probe_t::count(END, TXW_IN_LOCKS);
      if (u_dut.u_init_tl.u_intake.c_take) probe_t::count(END, TXW_IN_COMMITS);
      if (u_dut.u_init_tl.u_intake.pf_count == 0) probe_t::count(END, TXW_FL_EMPTY);
      if (u_dut.u_init_tl.u_intake.alloc_valid_i && u_dut.u_init_tl.u_intake.alloc_ready_o) begin
        probe_t::count(END, TXW_FL_TAKEN);
      end
      if (!u_dut.u_init_tl.u_intake.alloc_valid_i && u_dut.u_init_tl.u_intake.alloc_ready_o) begin
        probe_t::count(END, TXW_FL_NO_OFFER);
      end
    end
  end

  // ===========================================================================
  // Descriptor store ports
  // ===========================================================================

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int i = 0; i < 2; i++) begin
        if (u_dut.u_desc_store.lk_rd_valid_i[i] && !u_dut.u_desc_store.lk_rd_ready_o[i]) begin
          probe_t::count(END, txw_e'(TXW_DS_LK_RD + i));
        end
        if (u_dut.u_desc_store.st_wr_valid_i[i] && !u_dut.u_desc_store.st_wr_ready_o[i]) begin
          probe_t::count(END, txw_e'(TXW_DS_ST_WR + i));
        end
      end
      for (int i = 0; i < 4; i++) begin
        if (u_dut.u_desc_store.lk_wr_valid_i[i] && !u_dut.u_desc_store.lk_wr_ready_o[i]) begin
          probe_t::count(END, txw_e'(TXW_DS_LK_WR + i));
        end
        if (u_dut.u_desc_store.st_rd_valid_i[i] && !u_dut.u_desc_store.st_rd_ready_o[i]) begin
          probe_t::count(END, txw_e'(TXW_DS_ST_RD + i));
        end
      end
      if (u_dut.u_desc_store.lk_rd_valid_i[0] && u_dut.u_desc_store.lk_rd_ready_o[0]) begin
        probe_t::count(END, TXW_DS_LK_RD_SCHED);
      end
      if (u_dut.u_desc_store.lk_rd_valid_i[1] && u_dut.u_desc_store.lk_rd_ready_o[1]) begin
        probe_t::count(END, TXW_DS_LK_RD_ACK);
      end
      if (u_dut.u_desc_store.lk_we) probe_t::count(END, TXW_LINK_WR);
      if (u_dut.u_desc_store.rl_rd_valid_i) probe_t::count(END, TXW_LINK_RD_RELEASE);
      probe_t::add(END, TXW_STATIC_RD, $countones(u_dut.u_desc_store.st_rd_valid_i & u_dut.u_desc_store.st_rd_ready_o));
    end
  end

  // ===========================================================================
  // Timer commands and slot-list writes
  // ===========================================================================

  always @(posedge clk_i) begin
    if (rst_ni) begin
      probe_t::add(END, TXW_TMR_CMD, $countones(u_dut.u_timer_mgr.tmr_valid_i & u_dut.u_timer_mgr.tmr_ready_o));
      probe_t::add(END, TXW_REF_MSG, $countones(u_dut.u_timer_mgr.ref_valid_i & u_dut.u_timer_mgr.ref_ready_o));
      if (u_dut.u_timer_mgr.u_wheel.move_start) probe_t::count(END, TXW_TMR_MOVE);
      if (u_dut.u_timer_mgr.u_wheel.iss_op != hrm_timer_mgr_pkg::OP_NONE) probe_t::count(END, TXW_TMR_ISSUE);
      if (!(u_dut.u_timer_mgr.u_wheel.iss_op inside {hrm_timer_mgr_pkg::OP_NONE, hrm_timer_mgr_pkg::OP_CMD})) begin
        probe_t::count(END, TXW_TMR_WHEEL);
      end
      if ((u_dut.u_timer_mgr.tmr_valid_i & ~u_dut.u_timer_mgr.tmr_ready_o) != '0) probe_t::count(END, TXW_TMR_CMD_WAIT);
      if (u_dut.u_timer_mgr.u_wheel.u_links.next_we_i) probe_t::count(END, TXW_TMR_NEXT_WR);
      if (u_dut.u_timer_mgr.u_wheel.u_links.prev_we_i) probe_t::count(END, TXW_TMR_PREV_WR);
    end
  end

endmodule
