// Acquisition sequencer of the carrier loop. It steps at edge 8 of every slot and takes the
// loop from IDLE through AGC and the FLL to PLL_ACQ, and on to TRACK once lock has held.
// A fade parks FLL, PLL_ACQ or TRACK in HOLDOVER and the fade end returns to the same state,
// while a holdover that outlasts HOLD_LIMIT restarts the AGC. Only one rule acts per step,
// in the order ENABLE, holdover limit, reacquire cause, fade, hand-off, then the table.

module lcr_pll_seq (
    clk,
    rst_n,
    pll_valid_s7,
    pll_gap_s7,
    pll_commit_s6,
    pll_commit_s7,
    csr_fll_disable,
    csr_gear,
    csr_gear_dwell,
    csr_acq_timeout,
    csr_unlock_n,
    csr_hold_limit,
    csr_grace,
    csr_enable,
    csr_reacquire,
    ing_running,
    agc_settled,
    agc_fade,
    dec_locked,
    fll_handoff_req,
    pll_loop_run,
    pll_nu_clear,
    pll_trk_next,
    pll_state,
    pll_gear_trk,
    pll_lock_clear,
    pll_handoff_ack,
    pll_hold,
    pll_stale,
    pll_agc_restart,
    pll_fll_restart
);

  // Only part of the shared definitions applies to this unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  `include "lcr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GEAR_W = 2;
  localparam integer DWELL_W = 16;
  localparam integer TIMEOUT_W = 24;
  localparam integer UNLOCK_W = 16;
  localparam integer GRACE_W = 16;
  localparam integer HOLD_W = LCR_HOLD_LIMIT_W;

  input clk;
  input rst_n;
  input pll_valid_s7;
  input pll_gap_s7;
  input pll_commit_s6;
  input pll_commit_s7;
  input csr_fll_disable;
  input [GEAR_W-1:0] csr_gear;
  input [DWELL_W-1:0] csr_gear_dwell;
  input [TIMEOUT_W-1:0] csr_acq_timeout;
  input [UNLOCK_W-1:0] csr_unlock_n;
  input [HOLD_W-1:0] csr_hold_limit;
  input [GRACE_W-1:0] csr_grace;
  input csr_enable;
  input csr_reacquire;
  input ing_running;
  input agc_settled;
  input agc_fade;
  input dec_locked;
  input fll_handoff_req;
  output pll_loop_run;
  output pll_nu_clear;
  output pll_trk_next;
  output reg [LCR_STATE_W-1:0] pll_state;
  output reg pll_gear_trk;
  output reg pll_lock_clear;
  output pll_handoff_ack;
  output reg pll_hold;
  output reg pll_stale;
  output reg pll_agc_restart;
  output reg pll_fll_restart;

  // active copies
  // GEAR selects the gains at edge 7, the other fields act in the step at edge 8.
  localparam integer STEP_FIELDS_W = 1 + DWELL_W + TIMEOUT_W + UNLOCK_W + HOLD_W + GRACE_W;
  localparam [STEP_FIELDS_W-1:0] STEP_FIELDS_RST = {
    LCR_RST_LOOP_CFG[LCR_LOOP_FLL_DISABLE],
    LCR_RST_GEAR_DWELL[DWELL_W-1:0],
    LCR_RST_ACQ_TIMEOUT[TIMEOUT_W-1:0],
    LCR_RST_UNLOCK_N[UNLOCK_W-1:0],
    LCR_RST_HOLD_CFG[HOLD_W-1:0],
    LCR_RST_FADE_EXIT[LCR_GRACE_LSB+:GRACE_W]
  };

  /* verilator lint_off UNUSEDSIGNAL */
  wire [GEAR_W-1:0] pll_gear_active;
  wire [STEP_FIELDS_W-1:0] pll_step_fields_active;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GEAR_W-1:0] pll_gear_used;
  wire pll_fll_disable_used;
  wire [DWELL_W-1:0] pll_gear_dwell_used;
  wire [TIMEOUT_W-1:0] pll_acq_timeout_used;
  wire [UNLOCK_W-1:0] pll_unlock_n_used;
  wire [HOLD_W-1:0] pll_hold_limit_used;
  wire [GRACE_W-1:0] pll_grace_used;

  lcr_commit_reg #(
      .WIDTH      (GEAR_W),
      .RESET_VALUE(LCR_RST_LOOP_CFG[LCR_LOOP_GEAR_LSB+:GEAR_W])
  ) u_gear_commit (
      .clk   (clk),
      .rst_n (rst_n),
      .commit(pll_commit_s6),
      .shadow(csr_gear),
      .active(pll_gear_active),
      .used  (pll_gear_used)
  );

  lcr_commit_reg #(
      .WIDTH      (STEP_FIELDS_W),
      .RESET_VALUE(STEP_FIELDS_RST)
  ) u_step_commit (
      .clk(clk),
      .rst_n(rst_n),
      .commit(pll_commit_s7),
      .shadow({
        csr_fll_disable, csr_gear_dwell, csr_acq_timeout, csr_unlock_n, csr_hold_limit, csr_grace
      }),
      .active(pll_step_fields_active),
      .used({
        pll_fll_disable_used,
        pll_gear_dwell_used,
        pll_acq_timeout_used,
        pll_unlock_n_used,
        pll_hold_limit_used,
        pll_grace_used
      })
  );

  // state decode
  wire pll_in_fll = (pll_state == LCR_ST_FLL);
  wire pll_in_acq = (pll_state == LCR_ST_PLL_ACQ);
  wire pll_in_track = (pll_state == LCR_ST_TRACK);
  wire pll_in_hold = (pll_state == LCR_ST_HOLDOVER);
  wire pll_in_loop = pll_in_acq || pll_in_track;
  wire pll_in_run = pll_in_fll || pll_in_loop;

  // The reacquire causes and the AGC both lead to the FLL unless it is disabled.
  wire [LCR_STATE_W-1:0] pll_acquire_state = pll_fll_disable_used ? LCR_ST_PLL_ACQ : LCR_ST_FLL;

  // slot conditions
  reg [LCR_STATE_W-1:0] pll_resume_state;
  reg [DWELL_W-1:0] pll_dwell_count;
  reg [TIMEOUT_W-1:0] pll_acq_count;
  reg [UNLOCK_W-1:0] pll_unlock_count;
  reg [GRACE_W-1:0] pll_grace_left;
  reg [HOLD_W-1:0] pll_hold_count;
  reg pll_lock_seen;

  // The lock flag in the cycle of a lock clear predates the clear, so we take it as low.
  // The same holds for the settled flag in the cycle of the AGC restart.
  wire pll_locked = dec_locked && !pll_lock_clear;
  wire pll_settled = agc_settled && !pll_agc_restart;
  wire pll_slot_locked = pll_valid_s7 && pll_locked;
  wire pll_slot_unlocked = pll_valid_s7 && !pll_locked;
  wire pll_in_grace = (pll_grace_left != {GRACE_W{1'b0}});

  wire [DWELL_W:0] pll_dwell_inc = {1'b0, pll_dwell_count} + 1'b1;
  wire [TIMEOUT_W:0] pll_acq_inc = {1'b0, pll_acq_count} + 1'b1;
  wire [UNLOCK_W:0] pll_unlock_inc = {1'b0, pll_unlock_count} + 1'b1;
  wire [HOLD_W:0] pll_hold_inc = {1'b0, pll_hold_count} + 1'b1;

  wire pll_dwell_done = pll_in_acq && pll_slot_locked &&
      (pll_dwell_inc >= {1'b0, pll_gear_dwell_used});
  wire pll_timeout = pll_in_acq && !pll_lock_seen && pll_slot_unlocked &&
      (pll_acq_timeout_used != {TIMEOUT_W{1'b0}}) &&
      (pll_acq_inc >= {1'b0, pll_acq_timeout_used});
  wire pll_unlock = pll_in_loop && pll_lock_seen && pll_slot_unlocked && !pll_in_grace &&
      (pll_unlock_inc >= {1'b0, pll_unlock_n_used});
  wire pll_reacquire_event = csr_reacquire || (pll_valid_s7 && pll_gap_s7);

  // rules 2 to 5
  // A HOLD_LIMIT of 0 ends holdover at its first step, as a limit of 1 does.
  wire pll_hold_expired = pll_in_hold && (pll_hold_inc >= {1'b0, pll_hold_limit_used});
  wire pll_reacquire = pll_in_run && (pll_reacquire_event || pll_timeout || pll_unlock);
  wire pll_fade = pll_in_run && agc_fade;

  // A reacquire cause in holdover rewrites the state to return to and makes the return an
  // entry, which pll_return_entry keeps until the fade ends.
  reg pll_return_entry;
  wire pll_return_entry_next = pll_return_entry || pll_reacquire_event;
  wire [LCR_STATE_W-1:0] pll_return_state =
      pll_reacquire_event ? pll_acquire_state : pll_resume_state;
  wire pll_return_fll = (pll_return_state == LCR_ST_FLL);

  // The acknowledge leaves the unit without a register, and lcr_fll clears f_fll on the
  // edge at which the loop filter adds it to nu. Only the command and a gap slot can cause
  // a reacquire in FLL, so we leave the timeout and unlock compares out of this path. A
  // request still standing at the restart edge was raised before the restart and is dropped.
  assign pll_handoff_ack = csr_enable && pll_in_fll && fll_handoff_req && !pll_fll_restart &&
      !pll_reacquire_event && !agc_fade;

  // state step
  reg [LCR_STATE_W-1:0] pll_state_next;
  reg [LCR_STATE_W-1:0] pll_resume_state_next;
  reg pll_enter_acq;
  reg pll_enter_fll;
  reg pll_resume;

  always @(*) begin
    pll_state_next = pll_state;
    pll_resume_state_next = pll_resume_state;
    pll_enter_acq = 1'b0;
    pll_enter_fll = 1'b0;
    pll_resume = 1'b0;
    if (!csr_enable) begin
      pll_state_next = LCR_ST_IDLE;
    end else if (pll_hold_expired) begin
      pll_state_next = LCR_ST_AGC;
    end else if (pll_reacquire) begin
      pll_state_next = pll_acquire_state;
      pll_enter_acq  = pll_fll_disable_used;
      pll_enter_fll  = !pll_fll_disable_used;
    end else if (pll_in_hold) begin
      pll_resume_state_next = pll_return_state;
      if (!agc_fade) begin
        pll_state_next = pll_return_state;
        pll_resume     = 1'b1;
        pll_enter_fll  = pll_return_entry_next && pll_return_fll;
        pll_enter_acq  = pll_return_entry_next && !pll_return_fll;
      end
    end else if (pll_fade) begin
      pll_state_next = LCR_ST_HOLDOVER;
      pll_resume_state_next = pll_state;
    end else if (pll_handoff_ack) begin
      pll_state_next = LCR_ST_PLL_ACQ;
      pll_enter_acq  = 1'b1;
    end else begin
      case (pll_state)
        LCR_ST_IDLE: begin
          if (ing_running) begin
            pll_state_next = LCR_ST_AGC;
          end
        end
        LCR_ST_AGC: begin
          if (pll_settled) begin
            pll_state_next = pll_acquire_state;
            pll_enter_acq  = pll_fll_disable_used;
            pll_enter_fll  = !pll_fll_disable_used;
          end
        end
        LCR_ST_FLL: begin
          pll_state_next = LCR_ST_FLL;
        end
        LCR_ST_PLL_ACQ: begin
          if (pll_dwell_done) begin
            pll_state_next = LCR_ST_TRACK;
          end
        end
        LCR_ST_TRACK: begin
          pll_state_next = LCR_ST_TRACK;
        end
        default: begin
          pll_state_next = LCR_ST_IDLE;
        end
      endcase
    end
  end

  wire pll_next_idle = (pll_state_next == LCR_ST_IDLE);
  wire pll_next_agc = (pll_state_next == LCR_ST_AGC);
  wire pll_next_fll = (pll_state_next == LCR_ST_FLL);
  wire pll_next_hold = (pll_state_next == LCR_ST_HOLDOVER);
  wire pll_enter = pll_enter_fll || pll_enter_acq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_state        <= LCR_ST_IDLE;
      pll_resume_state <= LCR_ST_FLL;
      pll_lock_clear   <= 1'b1;
      pll_hold         <= 1'b0;
      pll_agc_restart  <= 1'b0;
      pll_fll_restart  <= 1'b0;
      pll_return_entry <= 1'b0;
    end else begin
      pll_state        <= pll_state_next;
      pll_resume_state <= pll_resume_state_next;
      pll_lock_clear   <= pll_next_idle || pll_next_agc || pll_next_fll || pll_enter_acq;
      pll_hold         <= pll_next_hold;
      pll_agc_restart  <= csr_enable && pll_hold_expired;
      pll_fll_restart  <= pll_enter_fll;
      pll_return_entry <= pll_in_hold && pll_next_hold && pll_return_entry_next;
    end
  end

  // stale frequency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_stale <= 1'b0;
    end else if (!csr_enable) begin
      pll_stale <= 1'b0;
    end else if (pll_hold_expired) begin
      pll_stale <= 1'b1;
    end else if (pll_in_loop && pll_locked) begin
      pll_stale <= 1'b0;
    end
  end

  // holdover length
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_hold_count <= {HOLD_W{1'b0}};
    end else if (pll_in_hold && pll_next_hold) begin
      if (!(&pll_hold_count)) begin
        pll_hold_count <= pll_hold_inc[HOLD_W-1:0];
      end
    end else begin
      pll_hold_count <= {HOLD_W{1'b0}};
    end
  end

  // lock counts of the episode
  // They start afresh on every entry to the FLL or PLL_ACQ and hold through holdover.
  wire pll_episode_start = pll_next_idle || pll_enter;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_dwell_count <= {DWELL_W{1'b0}};
      pll_acq_count   <= {TIMEOUT_W{1'b0}};
      pll_lock_seen   <= 1'b0;
    end else if (pll_episode_start) begin
      pll_dwell_count <= {DWELL_W{1'b0}};
      pll_acq_count   <= {TIMEOUT_W{1'b0}};
      pll_lock_seen   <= 1'b0;
    end else if (pll_in_loop && pll_slot_locked) begin
      if (pll_in_acq && !(&pll_dwell_count)) begin
        pll_dwell_count <= pll_dwell_inc[DWELL_W-1:0];
      end
      pll_lock_seen <= 1'b1;
    end else if (pll_in_loop && pll_slot_unlocked) begin
      pll_dwell_count <= {DWELL_W{1'b0}};
      if (pll_in_acq && !pll_lock_seen && !(&pll_acq_count)) begin
        pll_acq_count <= pll_acq_inc[TIMEOUT_W-1:0];
      end
    end
  end

  // unlock count and grace
  // A return from holdover keeps the unlock count, which then stays at 0 for GRACE valid
  // slots. With GRACE at 0 the count carries on from before the fade.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_unlock_count <= {UNLOCK_W{1'b0}};
      pll_grace_left   <= {GRACE_W{1'b0}};
    end else if (pll_episode_start) begin
      pll_unlock_count <= {UNLOCK_W{1'b0}};
      pll_grace_left   <= {GRACE_W{1'b0}};
    end else if (pll_resume) begin
      pll_grace_left <= pll_grace_used;
    end else if (pll_in_loop && pll_valid_s7) begin
      if (pll_in_grace) begin
        pll_grace_left <= pll_grace_left - 1'b1;
      end
      if (pll_locked || pll_in_grace) begin
        pll_unlock_count <= {UNLOCK_W{1'b0}};
      end else if (pll_lock_seen && !(&pll_unlock_count)) begin
        pll_unlock_count <= pll_unlock_inc[UNLOCK_W-1:0];
      end
    end
  end

  // gear
  // The gains of the next slot depend on the state after this step, so they are
  // picked here. pll_gear_trk follows one clock later, with the delta they produce.
  assign pll_trk_next = (pll_gear_used == LCR_GEAR_FORCE_TRK) ||
      ((pll_gear_used != LCR_GEAR_FORCE_ACQ) && (pll_state_next == LCR_ST_TRACK));

  reg pll_trk_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_trk_s7   <= 1'b0;
      pll_gear_trk <= 1'b0;
    end else begin
      pll_trk_s7   <= pll_trk_next;
      pll_gear_trk <= pll_trk_s7;
    end
  end

  assign pll_loop_run = pll_valid_s7 && pll_in_loop;
  assign pll_nu_clear = !csr_enable || (pll_state == LCR_ST_IDLE);

endmodule
