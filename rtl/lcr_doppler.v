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

  reg [ACC_W-1:0] dop_acc;
  reg [RATE_W-1:0] dop_rate;

  // head segment
  // An empty queue masks the head, so the unwritten storage never reaches a decision.
  wire [LCR_BLK_W-1:0] head_start = dop_seg_start[dop_head];
  wire head_on_time = !dop_empty && (head_start == ing_blk_s1);
  wire head_late = !dop_empty && (head_start < ing_blk_s1);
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
  wire [ACC_W-1:0] rate_step = {{(ACC_W - RATE_W) {dop_rate[RATE_W-1]}}, dop_rate};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_acc     <= {ACC_W{1'b0}};
      dop_rate    <= {RATE_W{1'b0}};
      dop_applied <= 1'b0;
      dop_late    <= 1'b0;
    end else begin
      dop_applied <= dop_apply;
      dop_late    <= head_late;
      if (dop_apply) begin
        dop_acc  <= {dop_seg_freq[dop_head], {FRAC{1'b0}}};
        dop_rate <= dop_seg_rate[dop_head];
      end else begin
        dop_acc <= dop_acc + rate_step;
      end
    end
  end

  assign dop_f_eph = dop_acc[ACC_W-1:FRAC];

endmodule
