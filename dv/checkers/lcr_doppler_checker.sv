// Assertions on the Doppler segment queue and the ephemeris ramp

module lcr_doppler_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [47:0] ing_blk_s1,
    input logic        csr_dq_push,
    input logic        csr_dq_flush,
    input logic [47:0] csr_dq_start,
    input logic [31:0] csr_dq_freq,
    input logic [31:0] csr_dq_rate,
    input logic [31:0] dop_f_eph,
    input logic        dop_applied,
    input logic        dop_late,
    input logic [ 3:0] dop_count,
    input logic        dop_full,
    input logic        dop_empty
);

  localparam int DEPTH = 8;

  // Scoreboard of the segments in push order. Pushes and pops are counted modulo 16,
  // so their difference is the occupancy and a lost or extra entry shows as a mismatch
  // instead of wrapping. A flush catches the pop count up with the push count.
  logic [47:0] sb_start[DEPTH];
  logic [31:0] sb_freq[DEPTH];
  logic [31:0] sb_rate[DEPTH];
  logic [3:0] pushed;
  logic [3:0] popped;

  // scoreboard head and push
  wire [3:0] sb_count = pushed - popped;
  wire [2:0] sb_head = popped[2:0];
  wire sb_due = sb_count != 4'd0 && sb_start[sb_head] <= ing_blk_s1;
  wire sb_late = sb_count != 4'd0 && sb_start[sb_head] < ing_blk_s1;
  wire sb_take = csr_dq_push && (csr_dq_flush || sb_count != 4'd8 || sb_due);

  // reference ramp, LSB 2^-52
  logic [51:0] ramp;
  logic [31:0] ramp_rate;
  logic expect_applied;
  logic expect_late;
  logic [31:0] applied_freq;
  logic [31:0] feph_last;
  logic armed;

  wire [31:0] rate_whole = {{20{ramp_rate[31]}}, ramp_rate[31:20]};
  wire [31:0] feph_step = dop_f_eph - feph_last;

  always_ff @(posedge clk) begin
    if (sb_take) begin
      sb_start[pushed[2:0]] <= csr_dq_start;
      sb_freq[pushed[2:0]]  <= csr_dq_freq;
      sb_rate[pushed[2:0]]  <= csr_dq_rate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed         <= '0;
      popped         <= '0;
      ramp           <= '0;
      ramp_rate      <= '0;
      expect_applied <= 1'b0;
      expect_late    <= 1'b0;
      applied_freq   <= '0;
      feph_last      <= '0;
      armed          <= 1'b0;
    end else begin
      armed          <= 1'b1;
      feph_last      <= dop_f_eph;
      expect_applied <= sb_due;
      expect_late    <= sb_late;
      if (sb_take) pushed <= pushed + 4'd1;
      if (csr_dq_flush) popped <= pushed;
      else if (sb_due) popped <= popped + 4'd1;
      if (sb_due) begin
        ramp         <= {sb_freq[sb_head], 20'd0};
        ramp_rate    <= sb_rate[sb_head];
        applied_freq <= sb_freq[sb_head];
      end else begin
        ramp <= ramp + {{20{ramp_rate[31]}}, ramp_rate};
      end
    end
  end

  // verilog_format: off

  // Assertions sample rst_n in disable iff, where the design uses it as an async reset.
  /* verilator lint_off SYNCASYNCNET */

  // occupancy
  a_count_max: assert property (@(posedge clk) disable iff (!rst_n)
    dop_count <= 4'd8);

  a_count_ref: assert property (@(posedge clk) disable iff (!rst_n)
    dop_count == sb_count);

  a_full_flag: assert property (@(posedge clk) disable iff (!rst_n)
    dop_full == (dop_count == 4'd8));

  a_empty_flag: assert property (@(posedge clk) disable iff (!rst_n)
    dop_empty == (dop_count == 4'd0));

  // The CSR refuses a push to a full queue unless the same write flushes it.
  a_push_not_full: assert property (@(posedge clk) disable iff (!rst_n)
    csr_dq_push && !csr_dq_flush |-> !dop_full);

  a_flush_empties: assert property (@(posedge clk) disable iff (!rst_n)
    (csr_dq_flush && !csr_dq_push) ##1 armed |-> dop_empty);

  a_flush_then_push: assert property (@(posedge clk) disable iff (!rst_n)
    (csr_dq_flush && csr_dq_push) ##1 armed |-> dop_count == 4'd1);

  // order and timing of the applied segments
  a_applied_ref: assert property (@(posedge clk) disable iff (!rst_n)
    dop_applied == expect_applied);

  a_late_ref: assert property (@(posedge clk) disable iff (!rst_n)
    dop_late == expect_late);

  a_late_applied: assert property (@(posedge clk) disable iff (!rst_n)
    dop_late |-> dop_applied);

  a_applied_held: assert property (@(posedge clk) disable iff (!rst_n)
    armed && dop_applied |-> !$past(dop_empty));

  a_applied_freq: assert property (@(posedge clk) disable iff (!rst_n)
    dop_applied |-> dop_f_eph == applied_freq);

  // ramp
  // Between applications the accumulator adds the rate exactly, so its upper 32 bits
  // step by the rate's whole part or one more, depending on the carry from the low bits.
  a_ramp_step: assert property (@(posedge clk) disable iff (!rst_n)
    armed && !dop_applied |-> (feph_step == rate_whole) || (feph_step == rate_whole + 32'd1));

  a_ramp_ref: assert property (@(posedge clk) disable iff (!rst_n)
    dop_f_eph == ramp[51:20]);

  /* verilator lint_on SYNCASYNCNET */

  // verilog_format: on

endmodule
