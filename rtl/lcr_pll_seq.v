// Acquisition sequencer of the carrier loop. It steps at edge 8 of every slot, takes the
// loop from IDLE through AGC to PLL_ACQ and on to TRACK once lock has held, and restarts
// PLL_ACQ with the frequency kept on any reacquire cause. The loop filter of a slot runs
// with the state from before that slot's step.

module lcr_pll_seq (
    clk,
    rst_n,
    pll_valid_s7,
    pll_gap_s7,
    pll_commit_s6,
    pll_commit_s7,
    csr_gear,
    csr_gear_dwell,
    csr_acq_timeout,
    csr_unlock_n,
    csr_enable,
    csr_reacquire,
    ing_running,
    agc_settled,
    dec_locked,
    pll_loop_run,
    pll_nu_clear,
    pll_trk_next,
    pll_state,
    pll_gear_trk,
    pll_lock_clear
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

  input clk;
  input rst_n;
  input pll_valid_s7;
  input pll_gap_s7;
  input pll_commit_s6;
  input pll_commit_s7;
  input [GEAR_W-1:0] csr_gear;
  input [DWELL_W-1:0] csr_gear_dwell;
  input [TIMEOUT_W-1:0] csr_acq_timeout;
  input [UNLOCK_W-1:0] csr_unlock_n;
  input csr_enable;
  input csr_reacquire;
  input ing_running;
  input agc_settled;
  input dec_locked;
  output pll_loop_run;
  output pll_nu_clear;
  output pll_trk_next;
  output reg [LCR_STATE_W-1:0] pll_state;
  output reg pll_gear_trk;
  output reg pll_lock_clear;

  // active copies
  // GEAR selects the gains at edge 7, the other fields act in the step at edge 8.
  reg [GEAR_W-1:0] pll_gear_active;
  reg [DWELL_W-1:0] pll_gear_dwell_active;
  reg [TIMEOUT_W-1:0] pll_acq_timeout_active;
  reg [UNLOCK_W-1:0] pll_unlock_n_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_gear_active <= LCR_RST_LOOP_CFG[LCR_LOOP_GEAR_LSB+:GEAR_W];
    end else if (pll_commit_s6) begin
      pll_gear_active <= csr_gear;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_gear_dwell_active  <= LCR_RST_GEAR_DWELL[DWELL_W-1:0];
      pll_acq_timeout_active <= LCR_RST_ACQ_TIMEOUT[TIMEOUT_W-1:0];
      pll_unlock_n_active    <= LCR_RST_UNLOCK_N[UNLOCK_W-1:0];
    end else if (pll_commit_s7) begin
      pll_gear_dwell_active  <= csr_gear_dwell;
      pll_acq_timeout_active <= csr_acq_timeout;
      pll_unlock_n_active    <= csr_unlock_n;
    end
  end

  wire [GEAR_W-1:0] pll_gear_used = pll_commit_s6 ? csr_gear : pll_gear_active;
  wire [DWELL_W-1:0] pll_gear_dwell_used = pll_commit_s7 ? csr_gear_dwell : pll_gear_dwell_active;
  wire [TIMEOUT_W-1:0] pll_acq_timeout_used =
      pll_commit_s7 ? csr_acq_timeout : pll_acq_timeout_active;
  wire [UNLOCK_W-1:0] pll_unlock_n_used = pll_commit_s7 ? csr_unlock_n : pll_unlock_n_active;

  // slot conditions
  reg [DWELL_W-1:0] pll_locked_run;
  reg [TIMEOUT_W-1:0] pll_unlocked_run;
  reg pll_lock_seen;

  wire pll_acq = (pll_state == LCR_ST_PLL_ACQ);
  wire pll_in_loop = pll_acq || (pll_state == LCR_ST_TRACK);

  // The lock flag in the cycle of a lock clear predates the clear, so we take it as low.
  wire pll_locked = dec_locked && !pll_lock_clear;
  wire pll_slot_locked = pll_valid_s7 && pll_locked;
  wire pll_slot_unlocked = pll_valid_s7 && !pll_locked;

  wire [DWELL_W:0] pll_locked_count = {1'b0, pll_locked_run} + 1'b1;
  wire [TIMEOUT_W:0] pll_unlocked_count = {1'b0, pll_unlocked_run} + 1'b1;

  wire pll_dwell_done = pll_slot_locked && (pll_locked_count >= {1'b0, pll_gear_dwell_used});
  wire pll_timeout = pll_acq && !pll_lock_seen && pll_slot_unlocked &&
      (pll_acq_timeout_used != {TIMEOUT_W{1'b0}}) &&
      (pll_unlocked_count >= {1'b0, pll_acq_timeout_used});
  wire pll_unlock = pll_lock_seen && pll_slot_unlocked &&
      (pll_unlocked_count >= {{(TIMEOUT_W - UNLOCK_W + 1) {1'b0}}, pll_unlock_n_used});
  wire pll_reacquire = pll_in_loop &&
      (csr_reacquire || (pll_valid_s7 && pll_gap_s7) || pll_timeout || pll_unlock);

  // state step
  reg [LCR_STATE_W-1:0] pll_state_next;
  reg pll_enter_acq;

  always @(*) begin
    pll_state_next = pll_state;
    pll_enter_acq  = 1'b0;
    if (!csr_enable) begin
      pll_state_next = LCR_ST_IDLE;
    end else if (pll_reacquire) begin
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
          if (agc_settled) begin
            pll_state_next = LCR_ST_PLL_ACQ;
            pll_enter_acq  = 1'b1;
          end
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

  wire pll_next_in_loop = (pll_state_next == LCR_ST_PLL_ACQ) || (pll_state_next == LCR_ST_TRACK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_state      <= LCR_ST_IDLE;
      pll_lock_clear <= 1'b1;
    end else begin
      pll_state <= pll_state_next;
      pll_lock_clear <= (pll_state_next == LCR_ST_IDLE) || (pll_state_next == LCR_ST_AGC) ||
          pll_enter_acq;
    end
  end

  // lock runs of the episode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pll_locked_run   <= {DWELL_W{1'b0}};
      pll_unlocked_run <= {TIMEOUT_W{1'b0}};
      pll_lock_seen    <= 1'b0;
    end else if (pll_enter_acq || !pll_next_in_loop) begin
      pll_locked_run   <= {DWELL_W{1'b0}};
      pll_unlocked_run <= {TIMEOUT_W{1'b0}};
      pll_lock_seen    <= 1'b0;
    end else if (pll_slot_locked) begin
      if (!(&pll_locked_run)) begin
        pll_locked_run <= pll_locked_count[DWELL_W-1:0];
      end
      pll_unlocked_run <= {TIMEOUT_W{1'b0}};
      pll_lock_seen    <= 1'b1;
    end else if (pll_slot_unlocked) begin
      pll_locked_run <= {DWELL_W{1'b0}};
      if (!(&pll_unlocked_run)) begin
        pll_unlocked_run <= pll_unlocked_count[TIMEOUT_W-1:0];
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
