// Sequencer of the front end. It steps at edge 7 of every slot and takes the block from
// IDLE through LEVEL and T_ACQ to T_TRACK once timing lock has held for the dwell. A fade
// parks T_ACQ or T_TRACK in HOLDOVER, and the fade end returns to the same state with a
// grace period, or enters T_ACQ after a holdover past its limit. Only ENABLE, REACQUIRE
// and the limits act on a slot without a valid beat.

module lfe_timing_seq (
    clk,
    rst_n,
    tim_valid_s6,
    tim_commit_s5,
    csr_enable,
    csr_reacquire,
    csr_mode_cfg,
    csr_tdwell,
    csr_fade_cfg,
    csr_hold_cfg,
    lvl_settled,
    lvl_fade,
    tim_locked,
    tim_gear_trk,
    seq_state,
    seq_hold,
    seq_stale,
    seq_tap_init,
    seq_cma_run,
    seq_gate_clear,
    seq_fade_start,
    seq_fade_end,
    seq_hold_limit
);

  // Only the state codes and register layouts apply here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_defs.vh"
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer GEAR_W = 2;
  localparam integer DWELL_W = 16;
  localparam integer UNLOCK_W = 16;
  localparam integer GRACE_W = 12;
  localparam integer HOLD_W = LFE_HOLD_LIMIT_W;
  localparam integer COUNT_W = HOLD_W + 1;
  localparam integer FIELDS_W = GEAR_W + DWELL_W + UNLOCK_W + GRACE_W + HOLD_W;

  input clk;
  input rst_n;
  input tim_valid_s6;
  input tim_commit_s5;
  input csr_enable;
  input csr_reacquire;
  // Each unit takes its own fields from the whole registers.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] csr_mode_cfg;
  input [31:0] csr_tdwell;
  input [31:0] csr_fade_cfg;
  input [31:0] csr_hold_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input lvl_settled;
  input lvl_fade;
  input tim_locked;
  output reg tim_gear_trk;
  output reg [LFE_STATE_W-1:0] seq_state;
  output reg seq_hold;
  output reg seq_stale;
  output reg seq_tap_init;
  output reg seq_cma_run;
  output reg seq_gate_clear;
  output reg seq_fade_start;
  output reg seq_fade_end;
  output reg seq_hold_limit;

  // active fields, all read in the step at edge 7
  // The copy loads one edge early, at edge 6, so the step reads a register. The shadow is
  // held while a commit is in flight.
  localparam [FIELDS_W-1:0] FIELDS_RST = {
    LFE_RST_MODE_CFG[LFE_MODE_GEAR_LSB+:GEAR_W],
    LFE_RST_TDWELL[LFE_TDWELL_DWELL_LSB+:DWELL_W],
    LFE_RST_TDWELL[LFE_TDWELL_UNLOCK_LSB+:UNLOCK_W],
    LFE_RST_FADE_CFG[LFE_FADE_GRACE_LSB+:GRACE_W],
    LFE_RST_HOLD_CFG[HOLD_W-1:0]
  };

  // Nothing reads the used copy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIELDS_W-1:0] fields_used;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  GEAR_W-1:0] gear;
  wire [ DWELL_W-1:0] dwell_blocks;
  wire [UNLOCK_W-1:0] unlock_blocks;
  wire [ GRACE_W-1:0] grace_blocks;
  wire [  HOLD_W-1:0] hold_blocks;

  lcr_commit_reg #(
      .WIDTH      (FIELDS_W),
      .RESET_VALUE(FIELDS_RST)
  ) u_step_commit (
      .clk(clk),
      .rst_n(rst_n),
      .commit(tim_commit_s5),
      .shadow({
        csr_mode_cfg[LFE_MODE_GEAR_LSB+:GEAR_W],
        csr_tdwell[LFE_TDWELL_DWELL_LSB+:DWELL_W],
        csr_tdwell[LFE_TDWELL_UNLOCK_LSB+:UNLOCK_W],
        csr_fade_cfg[LFE_FADE_GRACE_LSB+:GRACE_W],
        csr_hold_cfg[HOLD_W-1:0]
      }),
      .active({gear, dwell_blocks, unlock_blocks, grace_blocks, hold_blocks}),
      .used(fields_used)
  );

  // state decode
  wire in_idle = (seq_state == LFE_ST_IDLE);
  wire in_level = (seq_state == LFE_ST_LEVEL);
  wire in_acq = (seq_state == LFE_ST_T_ACQ);
  wire in_track = (seq_state == LFE_ST_T_TRACK);
  wire in_hold = (seq_state == LFE_ST_HOLDOVER);
  wire in_loop = in_acq || in_track;

  // step counters
  reg resume_track;
  reg return_entry;
  reg [DWELL_W-1:0] dwell_count;
  reg [UNLOCK_W-1:0] unlock_count;
  reg [GRACE_W-1:0] grace_left;
  reg [COUNT_W-1:0] hold_count;
  reg [COUNT_W-1:0] gap_count;

  wire valid = tim_valid_s6;
  wire in_grace = (grace_left != {GRACE_W{1'b0}});
  wire [DWELL_W:0] dwell_inc = {1'b0, dwell_count} + 1'b1;
  wire [UNLOCK_W:0] unlock_inc = {1'b0, unlock_count} + 1'b1;
  wire [COUNT_W-1:0] hold_limit = {1'b0, hold_blocks};

  wire dwell_done = valid && tim_locked && (dwell_inc >= {1'b0, dwell_blocks});
  wire unlock_done = valid && !tim_locked && !in_grace && (unlock_inc >= {1'b0, unlock_blocks});

  // limits
  // The k-th step of a holdover or of a run of missing beats passes HOLD when k is
  // HOLD + 1, which is when the count of earlier steps equals HOLD.
  wire hold_pass = csr_enable && in_hold && (hold_count == hold_limit);
  wire gap_pass = csr_enable && in_loop && !valid && !csr_reacquire && (gap_count == hold_limit);
  wire limit_pass = hold_pass || gap_pass;
  wire return_as_entry = return_entry || (in_hold && csr_reacquire);

  // state step
  reg [LFE_STATE_W-1:0] state_next;
  reg enter_acq;
  reg enter_hold;
  reg resume;

  always @(*) begin
    state_next = seq_state;
    enter_acq  = 1'b0;
    enter_hold = 1'b0;
    resume     = 1'b0;
    if (!csr_enable) begin
      state_next = LFE_ST_IDLE;
    end else begin
      case (seq_state)
        LFE_ST_IDLE: begin
          state_next = LFE_ST_LEVEL;
        end
        LFE_ST_LEVEL: begin
          if (valid && lvl_settled) begin
            state_next = LFE_ST_T_ACQ;
            enter_acq  = 1'b1;
          end
        end
        LFE_ST_T_ACQ, LFE_ST_T_TRACK: begin
          if (csr_reacquire) begin
            state_next = LFE_ST_T_ACQ;
            enter_acq  = 1'b1;
          end else if (valid && lvl_fade) begin
            state_next = LFE_ST_HOLDOVER;
            enter_hold = 1'b1;
          end else if (valid && return_entry) begin
            state_next = LFE_ST_T_ACQ;
            enter_acq  = 1'b1;
          end else if (in_track && unlock_done) begin
            state_next = LFE_ST_T_ACQ;
            enter_acq  = 1'b1;
          end else if (in_acq && dwell_done) begin
            state_next = LFE_ST_T_TRACK;
          end
        end
        // A holdover that passes HOLD restarts through IDLE, where the level unit drops
        // the fade and its reference, because a lasting drop never ends the fade.
        LFE_ST_HOLDOVER: begin
          if (hold_pass) begin
            state_next = LFE_ST_IDLE;
          end else if (valid && !lvl_fade) begin
            if (return_as_entry) begin
              state_next = LFE_ST_T_ACQ;
              enter_acq  = 1'b1;
            end else begin
              state_next = resume_track ? LFE_ST_T_TRACK : LFE_ST_T_ACQ;
              resume     = 1'b1;
            end
          end
        end
        default: begin
          state_next = LFE_ST_IDLE;
        end
      endcase
    end
  end

  wire next_idle = (state_next == LFE_ST_IDLE);
  wire next_track = (state_next == LFE_ST_T_TRACK);
  wire next_hold = (state_next == LFE_ST_HOLDOVER);
  wire stays = (state_next == seq_state);
  wire episode_start = next_idle || enter_acq;
  wire resume_track_next = enter_hold ? in_track : resume_track;

  // state and outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state      <= LFE_ST_IDLE;
      resume_track   <= 1'b0;
      return_entry   <= 1'b0;
      seq_hold       <= 1'b0;
      seq_cma_run    <= 1'b0;
      seq_tap_init   <= 1'b0;
      seq_gate_clear <= 1'b0;
      seq_fade_start <= 1'b0;
      seq_fade_end   <= 1'b0;
      seq_hold_limit <= 1'b0;
      tim_gear_trk   <= 1'b0;
    end else begin
      seq_state <= state_next;
      resume_track <= resume_track_next;
      return_entry <= !episode_start && (return_as_entry || gap_pass);
      seq_hold <= next_hold;
      seq_cma_run <= next_track;
      seq_tap_init <= in_level && enter_acq;
      seq_gate_clear <= (next_idle && !in_idle) || enter_acq ||
          (csr_enable && csr_reacquire && (in_loop || in_hold));
      seq_fade_start <= enter_hold;
      seq_fade_end <= in_hold && !next_hold && !next_idle;
      seq_hold_limit <= limit_pass;
      tim_gear_trk <= (gear == LFE_GEAR_FORCE_TRK) ||
          ((gear != LFE_GEAR_FORCE_ACQ) && (next_track || (next_hold && resume_track_next)));
    end
  end

  // stale frequency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_stale <= 1'b0;
    end else if (next_idle || (next_track && !in_track)) begin
      seq_stale <= 1'b0;
    end else if (limit_pass) begin
      seq_stale <= 1'b1;
    end
  end

  // lock counts of the episode
  // A step that leaves for HOLDOVER keeps them as they were, for the return.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwell_count  <= {DWELL_W{1'b0}};
      unlock_count <= {UNLOCK_W{1'b0}};
    end else if (episode_start) begin
      dwell_count  <= {DWELL_W{1'b0}};
      unlock_count <= {UNLOCK_W{1'b0}};
    end else if (valid && stays) begin
      if (in_acq) begin
        if (!tim_locked) begin
          dwell_count <= {DWELL_W{1'b0}};
        end else if (!(&dwell_count)) begin
          dwell_count <= dwell_inc[DWELL_W-1:0];
        end
      end
      if (in_track) begin
        if (tim_locked || in_grace) begin
          unlock_count <= {UNLOCK_W{1'b0}};
        end else if (!(&unlock_count)) begin
          unlock_count <= unlock_inc[UNLOCK_W-1:0];
        end
      end
    end
  end

  // grace after a fade
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grace_left <= {GRACE_W{1'b0}};
    end else if (episode_start) begin
      grace_left <= {GRACE_W{1'b0}};
    end else if (resume) begin
      grace_left <= grace_blocks;
    end else if (in_loop && valid && in_grace) begin
      grace_left <= grace_left - 1'b1;
    end
  end

  // holdover length and missing run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count <= {COUNT_W{1'b0}};
      gap_count  <= {COUNT_W{1'b0}};
    end else begin
      if (in_hold && next_hold) begin
        if (!(&hold_count)) begin
          hold_count <= hold_count + 1'b1;
        end
      end else begin
        hold_count <= {COUNT_W{1'b0}};
      end
      if (in_loop && !valid && !episode_start) begin
        if (!(&gap_count)) begin
          gap_count <= gap_count + 1'b1;
        end
      end else begin
        gap_count <= {COUNT_W{1'b0}};
      end
    end
  end

endmodule
