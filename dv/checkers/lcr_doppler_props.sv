// Segment queue and ramp properties of lcr_doppler, the twins of its formal proof

module lcr_doppler_props (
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
    input logic        dop_empty,
    input logic [ 2:0] dop_head,
    input logic [ 2:0] dop_tail,
    input logic [47:0] dop_seg_start[8],
    input logic [31:0] dop_seg_freq [8],
    input logic [31:0] dop_seg_rate [8],
    input logic [31:0] dop_rate,
    input logic [25:0] dop_acc_high,
    input logic [ 5:0] dop_acc_low,
    input logic [25:0] dop_acc_low_ahead,
    input logic        dop_acc_carry
);

  // disable iff reads rst_n as a plain signal next to the design's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int DEPTH = 8;
  localparam int FRAC = 20;
  localparam int LOW_W = 26;

  // Reference queue in push order. Pushes and pops are counted modulo 16, so a lost or
  // extra entry shows as a count mismatch instead of wrapping.
  logic [47:0] ref_start[DEPTH];
  logic [31:0] ref_freq[DEPTH];
  logic [31:0] ref_rate[DEPTH];
  logic [ 3:0] pushed;
  logic [ 3:0] popped;

  wire [3:0] ref_count = pushed - popped;
  wire [2:0] ref_head = popped[2:0];
  wire due = ref_count != 0 && ref_start[ref_head] <= ing_blk_s1;
  wire overdue = ref_count != 0 && ref_start[ref_head] < ing_blk_s1;
  wire [31:0] head_freq = ref_freq[ref_head];

  // reference ramp, LSB 2^-52
  logic [51:0] ramp;
  logic [31:0] ramp_rate;
  wire [31:0] rate_whole = 32'($signed(ramp_rate) >>> FRAC);
  wire [LOW_W:0] ramp_ahead = {1'b0, ramp[LOW_W-1:0]} + {1'b0, ramp_rate[LOW_W-1:0]};

  // Only the slots from head to tail hold segments, and each must equal the reference slot
  // of the same index.
  logic [2:0] offset[DEPTH];
  logic [DEPTH-1:0] stored_ok;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      offset[i] = 3'(i) - ref_head;
      stored_ok[i] = {1'b0, offset[i]} >= ref_count ||
                     (dop_seg_start[i] == ref_start[i] && dop_seg_freq[i] == ref_freq[i] &&
                      dop_seg_rate[i] == ref_rate[i]);
    end
  end

  // A property that looks back or ahead is held off until the second edge after a reset,
  // because a reset pulse that falls between two edges is seen by no edge.
  logic armed;

  always_ff @(posedge clk) begin
    if (csr_dq_push) begin
      ref_start[pushed[2:0]] <= csr_dq_start;
      ref_freq[pushed[2:0]] <= csr_dq_freq;
      ref_rate[pushed[2:0]] <= csr_dq_rate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      popped <= '0;
      ramp <= '0;
      ramp_rate <= '0;
      armed <= 1'b0;
    end else begin
      armed <= 1'b1;
      if (csr_dq_push) pushed <= pushed + 1'b1;
      if (csr_dq_flush) popped <= pushed;
      else if (due) popped <= popped + 1'b1;
      if (due) begin
        ramp <= {head_freq, FRAC'(0)};
        ramp_rate <= ref_rate[ref_head];
      end else begin
        ramp <= ramp + 52'($signed(ramp_rate));
      end
    end
  end

  // verilog_format: off

  // The CSR refuses a push to a full queue unless the same write flushes it.
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dq_push && !csr_dq_flush |-> !dop_full);

  // occupancy
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) dop_count == ref_count && dop_count <= 4'd8);

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) dop_full == (dop_count == 4'd8));

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) dop_empty == (dop_count == 4'd0));

  // flush, alone or with a push, and a head due at the flush edge
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_dq_flush && !csr_dq_push ##1 armed |-> dop_empty);

  a_flush_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_dq_flush && csr_dq_push ##1 armed |-> dop_count == 4'd1);

  a_flush_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_dq_flush && due ##1 armed |-> dop_applied && dop_f_eph == $past(head_freq));

  // segments applied in push order, on time or flagged late
  a_applied :
  assert property (@(posedge clk) disable iff (!rst_n) due ##1 armed |-> dop_applied);

  a_not_applied :
  assert property (@(posedge clk) disable iff (!rst_n) !due ##1 armed |-> !dop_applied);

  a_late :
  assert property (@(posedge clk) disable iff (!rst_n) overdue ##1 armed |-> dop_late);

  a_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue ##1 armed |-> !dop_late);

  a_applied_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
      due ##1 armed |-> dop_f_eph == $past(head_freq));

  // Between segments the accumulator adds the rate exactly, so f_eph follows the reference
  // ramp and steps by the whole part of the rate or one more.
  a_ramp :
  assert property (@(posedge clk) disable iff (!rst_n) dop_f_eph == ramp[51:FRAC]);

  a_ramp_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && !dop_applied |-> dop_f_eph - $past(dop_f_eph) == $past(rate_whole) ||
                                dop_f_eph - $past(dop_f_eph) == $past(rate_whole) + 32'd1);

  // pointers, stored segments and the two accumulator halves
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      dop_head == ref_head && dop_tail == pushed[2:0]);

  a_stored :
  assert property (@(posedge clk) disable iff (!rst_n) &stored_ok);

  a_accumulator :
  assert property (@(posedge clk) disable iff (!rst_n)
      dop_rate == ramp_rate && dop_acc_high == ramp[51:LOW_W] &&
      dop_acc_low == ramp[LOW_W-1:FRAC] && {dop_acc_carry, dop_acc_low_ahead} == ramp_ahead);

  // verilog_format: on

endmodule
