// Ephemeris frequency ramp driven by a queue of up to eight timed segments. At edge 2 of
// every slot we compare the head segment's start block with the slot's block index: a
// head that is due (or already past, then flagged late) loads the accumulator with its
// frequency and becomes the active rate, otherwise the accumulator adds the active rate.
// The queue is a ring of registers filled from the CSR staging registers by push pulses.

module lcr_doppler #(
    // The lane count is kept so that every unit takes the same parameter.
    /* verilator lint_off UNUSEDPARAM */
    parameter integer LANES = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    input wire [47:0] ing_blk_s1,

    input wire        csr_dq_push,
    input wire        csr_dq_flush,
    input wire [47:0] csr_dq_start,
    input wire [31:0] csr_dq_freq,
    input wire [31:0] csr_dq_rate,

    output wire [31:0] dop_f_eph,
    output reg         dop_applied,
    output reg         dop_late,
    output reg  [ 3:0] dop_count,
    output reg         dop_full,
    output reg         dop_empty
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DEPTH = LCR_DQ_DEPTH;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = LCR_DQ_CNT_W;
  localparam integer ACC_W = LCR_EPH_ACC_W;
  localparam integer FRAC = LCR_EPH_FRAC;
  localparam integer RATE_W = LCR_FREQ_W;
  localparam [CNT_W-1:0] COUNT_FULL = DEPTH[CNT_W-1:0];

  reg [LCR_BLK_W-1:0] dop_seg_start[0:DEPTH-1];
  reg [LCR_FREQ_W-1:0] dop_seg_freq[0:DEPTH-1];
  reg [RATE_W-1:0] dop_seg_rate[0:DEPTH-1];
  reg [PTR_W-1:0] dop_head;
  reg [PTR_W-1:0] dop_tail;

  reg [RATE_W-1:0] dop_rate;

  // a < b over 48 bits, from the compares of four 12-bit slices
  localparam integer SLICE_W = LCR_BLK_W / 4;

  function block_before;
    input [LCR_BLK_W-1:0] a;
    input [LCR_BLK_W-1:0] b;
    integer slice;
    reg [SLICE_W-1:0] a_slice;
    reg [SLICE_W-1:0] b_slice;
    begin
      block_before = 1'b0;
      for (slice = 0; slice < 4; slice = slice + 1) begin
        a_slice = a[slice*SLICE_W+:SLICE_W];
        b_slice = b[slice*SLICE_W+:SLICE_W];
        block_before = (a_slice < b_slice) || ((a_slice == b_slice) && block_before);
      end
    end
  endfunction

  // head segment
  // An empty queue masks the head, so the unwritten storage never reaches a decision.
  wire [LCR_BLK_W-1:0] head_start = dop_seg_start[dop_head];
  wire head_on_time = !dop_empty && (head_start == ing_blk_s1);
  wire head_late = !dop_empty && block_before(head_start, ing_blk_s1);
  wire dop_apply = head_on_time || head_late;

  // queue occupancy
  // A push meets a full queue only when the CSR misbehaves. It is then dropped, unless
  // the head leaves at the same edge or a flush comes with it.
  wire dop_take = csr_dq_push && (csr_dq_flush || !dop_full || dop_apply);
  wire [CNT_W-1:0] count_kept = csr_dq_flush ? {CNT_W{1'b0}}
                                             : dop_count - {{(CNT_W - 1) {1'b0}}, dop_apply};
  wire [CNT_W-1:0] count_next = count_kept + {{(CNT_W - 1) {1'b0}}, dop_take};

  // segment storage
  // No reset: an entry is read only between its push and its pop.
  always @(posedge clk) begin
    if (dop_take) begin
      dop_seg_start[dop_tail] <= csr_dq_start;
      dop_seg_freq[dop_tail]  <= csr_dq_freq;
      dop_seg_rate[dop_tail]  <= csr_dq_rate;
    end
  end

  // pointers and count
  // A flush moves the head to the tail, which is also where a push of the same edge lands.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_head  <= {PTR_W{1'b0}};
      dop_tail  <= {PTR_W{1'b0}};
      dop_count <= {CNT_W{1'b0}};
      dop_full  <= 1'b0;
      dop_empty <= 1'b1;
    end else begin
      if (csr_dq_flush) begin
        dop_head <= dop_tail;
      end else if (dop_apply) begin
        dop_head <= dop_head + 1'b1;
      end
      if (dop_take) begin
        dop_tail <= dop_tail + 1'b1;
      end
      dop_count <= count_next;
      dop_full  <= count_next == COUNT_FULL;
      dop_empty <= count_next == {CNT_W{1'b0}};
    end
  end

  // frequency ramp
  // The accumulator steps in two halves. The lower half is kept one step ahead, with the
  // carry that step passes up, so the upper half adds a carry that already sits in a
  // register and no carry runs through all 52 bits in one clock. Of the lower half as it
  // stands, only the f_eph bits are kept.
  localparam integer LOW_W = ACC_W / 2;
  localparam integer HIGH_W = ACC_W - LOW_W;

  reg [HIGH_W-1:0] dop_acc_high;
  reg [LOW_W-1:FRAC] dop_acc_low;
  reg [LOW_W-1:0] dop_acc_low_ahead;
  reg dop_acc_carry;

  wire [ACC_W-1:0] rate_step = {{(ACC_W - RATE_W) {dop_rate[RATE_W-1]}}, dop_rate};
  wire [LOW_W:0] low_step = {1'b0, dop_acc_low_ahead} + {1'b0, rate_step[LOW_W-1:0]};
  wire [HIGH_W-1:0] high_step = dop_acc_high + rate_step[ACC_W-1:LOW_W] +
      {{(HIGH_W - 1) {1'b0}}, dop_acc_carry};

  // a segment's first value and the lower half of its first step
  wire [LCR_FREQ_W-1:0] head_freq = dop_seg_freq[dop_head];
  wire [RATE_W-1:0] head_rate = dop_seg_rate[dop_head];
  wire [ACC_W-1:0] head_acc = {head_freq, {FRAC{1'b0}}};
  wire [LOW_W:0] head_low_step = {1'b0, head_acc[LOW_W-1:0]} + {1'b0, head_rate[LOW_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_acc_high      <= {HIGH_W{1'b0}};
      dop_acc_low       <= {(LOW_W - FRAC) {1'b0}};
      dop_acc_low_ahead <= {LOW_W{1'b0}};
      dop_acc_carry     <= 1'b0;
      dop_rate          <= {RATE_W{1'b0}};
      dop_applied       <= 1'b0;
      dop_late          <= 1'b0;
    end else begin
      dop_applied <= dop_apply;
      dop_late    <= head_late;
      if (dop_apply) begin
        dop_acc_high      <= head_acc[ACC_W-1:LOW_W];
        dop_acc_low       <= head_acc[LOW_W-1:FRAC];
        dop_acc_low_ahead <= head_low_step[LOW_W-1:0];
        dop_acc_carry     <= head_low_step[LOW_W];
        dop_rate          <= head_rate;
      end else begin
        dop_acc_high <= high_step;
        dop_acc_low <= dop_acc_low_ahead[LOW_W-1:FRAC];
        dop_acc_low_ahead <= low_step[LOW_W-1:0];
        dop_acc_carry <= low_step[LOW_W];
      end
    end
  end

  assign dop_f_eph = {dop_acc_high, dop_acc_low};

endmodule
