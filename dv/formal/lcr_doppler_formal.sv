// Formal harness for lcr_doppler: segment order, occupancy, flush and the ephemeris ramp

module lcr_doppler_formal (
    input logic        clk,
    input logic        rst_n,
    input logic [47:0] blk,
    input logic        push,
    input logic        flush,
    input logic [47:0] start,
    input logic [31:0] freq,
    input logic [31:0] rate
);

  localparam int DEPTH = 8;
  localparam int FRAC = 20;

  logic [31:0] f_eph;
  logic        applied;
  logic        late;
  logic [ 3:0] count;
  logic        full;
  logic        empty;

  lcr_doppler dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ing_blk_s1  (blk),
      .csr_dq_push (push),
      .csr_dq_flush(flush),
      .csr_dq_start(start),
      .csr_dq_freq (freq),
      .csr_dq_rate (rate),
      .dop_f_eph   (f_eph),
      .dop_applied (applied),
      .dop_late    (late),
      .dop_count   (count),
      .dop_full    (full),
      .dop_empty   (empty)
  );

  // Every pushed segment carries its sequence number, modulo 16, in the low four bits of
  // its frequency. A segment that is lost, repeated or overtaken then shows up as a wrong
  // tag at the edge that applies it.
  logic [3:0] pushed;
  logic [3:0] head_tag;

  // reference queue in push order
  logic [47:0] ref_start[DEPTH];
  logic [31:0] ref_freq[DEPTH];
  logic [31:0] ref_rate[DEPTH];
  wire [3:0] ref_count = pushed - head_tag;
  wire [2:0] ref_head = head_tag[2:0];
  wire due = ref_count != 0 && ref_start[ref_head] <= blk;
  wire overdue = ref_count != 0 && ref_start[ref_head] < blk;

  // reference ramp, LSB 2^-52
  logic [51:0] ramp;
  logic [31:0] ramp_rate;
  logic [31:0] applied_freq;
  logic [ 3:0] applied_tag;
  logic        expect_applied;
  logic        expect_late;
  logic        was_flush;
  logic        was_push;
  logic [31:0] last_f_eph;
  logic [31:0] last_rate;
  logic        armed;

  always_ff @(posedge clk) begin
    if (push) begin
      ref_start[pushed[2:0]] <= start;
      ref_freq[pushed[2:0]] <= freq;
      ref_rate[pushed[2:0]] <= rate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed <= '0;
      head_tag <= '0;
      ramp <= '0;
      ramp_rate <= '0;
      applied_freq <= '0;
      applied_tag <= '0;
      expect_applied <= 1'b0;
      expect_late <= 1'b0;
      was_flush <= 1'b0;
      was_push <= 1'b0;
      last_f_eph <= '0;
      last_rate <= '0;
      armed <= 1'b0;
    end else begin
      armed <= 1'b1;
      expect_applied <= due;
      expect_late <= overdue;
      was_flush <= flush;
      was_push <= push;
      last_f_eph <= f_eph;
      last_rate <= ramp_rate;

      // A flush drops the queue after a head that is due at the same edge has been applied,
      // and a push of the same edge lands in the emptied queue.
      if (push) pushed <= pushed + 1'b1;
      if (flush) head_tag <= pushed;
      else if (due) head_tag <= head_tag + 1'b1;

      if (due) begin
        ramp <= {ref_freq[ref_head], FRAC'(0)};
        ramp_rate <= ref_rate[ref_head];
        applied_freq <= ref_freq[ref_head];
        applied_tag <= head_tag;
      end else begin
        ramp <= ramp + 52'($signed(ramp_rate));
      end
    end
  end

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Invariants for induction. The harness writes its queue at pushed[2:0] and the unit at
  // its tail, so both hold a segment in the same slot and only the slots between head and
  // tail are compared. The ramp is split as the unit splits its accumulator.
  localparam int LOW_W = 26;
  logic [ 2:0] slot_offset[DEPTH];
  logic [DEPTH-1:0] live;
  wire  [LOW_W:0] ramp_ahead = {1'b0, ramp[LOW_W-1:0]} + {1'b0, ramp_rate[LOW_W-1:0]};

  always @(*) begin
    for (int i = 0; i < DEPTH; i++) begin
      slot_offset[i] = 3'(i) - ref_head;
      live[i] = {1'b0, slot_offset[i]} < ref_count;
    end
  end

  always @(*) begin
    if (!started) assume (!rst_n);

    // The CSR refuses a push to a full queue unless the same write flushes it.
    if (rst_n && push && !flush) assume (!full);
    if (push) assume (freq[3:0] == pushed);

    if (rst_n && started) begin
      // occupancy and flags
      assert (count <= DEPTH);
      assert (count == ref_count);
      assert (full == (count == DEPTH));
      assert (empty == (count == 0));

      // flush, alone or with a push
      if (armed && was_flush && !was_push) assert (empty);
      if (armed && was_flush && was_push) assert (count == 1);

      // segments applied in push order, on time or flagged late
      assert (applied == expect_applied);
      assert (late == expect_late);
      if (applied) assert (f_eph == applied_freq && f_eph[3:0] == applied_tag);

      // Between segments the accumulator adds the rate exactly, so f_eph follows the
      // reference ramp and steps by the whole part of the rate or one more.
      assert (f_eph == ramp[51:FRAC]);
      if (armed && !applied)
        assert (f_eph - last_f_eph == 32'($signed(last_rate) >>> FRAC) ||
                f_eph - last_f_eph == 32'($signed(last_rate) >>> FRAC) + 1);

      // pointers and stored segments
      assert (ref_count <= DEPTH);
      assert (dut.dop_head == ref_head);
      assert (dut.dop_tail == pushed[2:0]);
      for (int i = 0; i < DEPTH; i++) begin
        if (live[i]) begin
          assert (dut.dop_seg_start[i] == ref_start[i]);
          assert (dut.dop_seg_freq[i] == ref_freq[i]);
          assert (dut.dop_seg_rate[i] == ref_rate[i]);
          assert (ref_freq[i][3:0] == head_tag + 4'(slot_offset[i]));
        end
      end

      // accumulator halves, the lower one a step ahead
      assert (dut.dop_rate == ramp_rate);
      assert (dut.dop_acc_high == ramp[51:LOW_W]);
      assert (dut.dop_acc_low == ramp[LOW_W-1:FRAC]);
      assert ({dut.dop_acc_carry, dut.dop_acc_low_ahead} == ramp_ahead);
      assert (applied_tag == applied_freq[3:0]);
      if (expect_applied) assert (applied_freq == ramp[51:FRAC]);
    end
  end
`endif

endmodule
