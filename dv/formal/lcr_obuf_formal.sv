// Formal harness for lcr_obuf at eight lanes

module lcr_obuf_formal (
    input logic clk,
    input logic rst_n,
    input logic beat_valid,
    input logic ovf_clear,
    input logic tready
);

  localparam int LANES = 8;
  localparam int BEAT_W = 5 * LANES;
  localparam int USER_W = LANES + 8;
  localparam int KEEP_W = BEAT_W / 8;
  localparam int GAP_OUT = LANES + 5;
  localparam int DEPTH = 8;
  localparam int SEQ_W = 5;
  localparam int HIST = 5;

  // Every beat carries a tag in its low data bits: its sequence number among the beats
  // that are kept, then a poison bit on a beat that must be dropped, then whether gap_out
  // is expected on it. The other bits repeat the sequence number, so a beat that comes out
  // with any bit moved or mixed with another beat fails the tag check.
  localparam int TAG_GAP = SEQ_W + 1;
  localparam int TAG_W = SEQ_W + 2;
  localparam int FULL_W = BEAT_W + USER_W;

  logic [   10*LANES-1:0] m_axis_tdata;
  logic [ 10*LANES/8-1:0] m_axis_tkeep;
  logic [2*(LANES+8)-1:0] m_axis_tuser;
  logic                   m_axis_tvalid;
  logic                   dec_drop;
  logic                   dec_overflow;
  logic [  BEAT_W-1:0] beat_data;
  logic [  USER_W-1:0] beat_user;

  lcr_obuf #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .dec_valid_s7 (beat_valid),
      .dec_data_s7  (beat_data),
      .dec_user_s7  (beat_user),
      .csr_ovf_clear(ovf_clear),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tuser (m_axis_tuser),
      .dec_drop     (dec_drop),
      .dec_overflow (dec_overflow)
  );

  // The decide stage leaves gap_out clear, so only the buffer may set it.
  function automatic logic [FULL_W-1:0] expand(input logic [TAG_W-1:0] tag, input logic gap_out);
    logic [FULL_W-1:0] beat;
    beat = FULL_W'({(FULL_W / SEQ_W + 1) {tag[SEQ_W-1:0]}});
    beat[TAG_W-1:0] = tag;
    beat[BEAT_W+GAP_OUT] = gap_out;
    return beat;
  endfunction

  function automatic logic [FULL_W-1:0] half(input logic [10*LANES-1:0] data,
                                                     input logic [2*USER_W-1:0] user,
                                                     input logic upper);
    return upper ? {user[2*USER_W-1:USER_W], data[2*BEAT_W-1:BEAT_W]}
                 : {user[USER_W-1:0], data[BEAT_W-1:0]};
  endfunction

  // reference occupancy
  logic [3:0] level;
  logic       take;
  logic       shown_two;
  logic       drop;
  logic       push;
  logic [1:0] leaving;

  assign take = m_axis_tvalid && tready;
  assign shown_two = m_axis_tkeep[2*KEEP_W-1];
  assign drop = beat_valid && level == DEPTH && !take;
  assign push = beat_valid && !drop;
  assign leaving = take ? (shown_two ? 2'd2 : 2'd1) : 2'd0;

  // tags in and out
  logic [SEQ_W-1:0] next_in;
  logic [SEQ_W-1:0] next_out;
  logic             gap_pending;
  logic [TAG_W-1:0] tag_in;

  assign tag_in = {gap_pending, drop, next_in};
  assign {beat_user, beat_data} = expand(tag_in, 1'b0);

  // expected beats, gap_out as the tag recorded it at the write
  wire [FULL_W-1:0] out_low = half(m_axis_tdata, m_axis_tuser, 1'b0);
  wire [FULL_W-1:0] out_high = half(m_axis_tdata, m_axis_tuser, 1'b1);
  wire [SEQ_W-1:0] seq_high = next_out + 1'b1;
  wire [FULL_W-1:0] expect_low = expand({out_low[TAG_GAP], 1'b0, next_out}, out_low[TAG_GAP]);
  wire [FULL_W-1:0] expect_high = expand({out_high[TAG_GAP], 1'b0, seq_high}, out_high[TAG_GAP]);

  // Port history for stability. Stall debt counts the clocks with tready low and is paid
  // back one per clock with tready high, except the transfer that ends a stall, which may
  // take only the one beat the stall began with.
  logic                    stalled;
  logic [  10*LANES-1:0]   last_tdata;
  logic [  2*USER_W-1:0]   last_tuser;
  logic [10*LANES/8-1:0]   last_tkeep;
  logic [           3:0]   debt;
  logic [SEQ_W*HIST-1:0]   in_history;
  logic [      HIST-1:0]   ready_history;

  // Beats written before the oldest history entry that have not left yet. It stays
  // between -5 and 8, so the wrap of the sequence numbers does not reach it.
  wire signed [SEQ_W-1:0] backlog = in_history[SEQ_W*HIST-1-:SEQ_W] - next_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
      next_in <= '0;
      next_out <= '0;
      gap_pending <= 1'b0;
      stalled <= 1'b0;
      last_tdata <= '0;
      last_tuser <= '0;
      last_tkeep <= '0;
      debt <= '0;
      in_history <= '0;
      ready_history <= '0;
    end else begin
      level <= level + push - leaving;
      if (push) next_in <= next_in + 1'b1;
      next_out <= next_out + leaving;
      if (drop) gap_pending <= 1'b1;
      else if (push) gap_pending <= 1'b0;

      stalled <= m_axis_tvalid && !tready;
      last_tdata <= m_axis_tdata;
      last_tuser <= m_axis_tuser;
      last_tkeep <= m_axis_tkeep;

      if (!tready) debt <= debt == 4'hF ? debt : debt + 1'b1;
      else if (!stalled && debt != 0) debt <= debt - 1'b1;

      in_history <= {in_history[SEQ_W*(HIST-1)-1:0], next_in};
      ready_history <= {ready_history[HIST-2:0], tready};
    end
  end

  logic       overflow_ref;
  logic       drop_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_ref <= 1'b0;
      drop_ref <= 1'b0;
    end else begin
      drop_ref <= drop;
      overflow_ref <= drop || (overflow_ref && !ovf_clear);
    end
  end

`ifdef FORMAL
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Invariants for induction. The read pointer advances with every beat that leaves, so
  // it equals next_out modulo the depth, and a held beat sits at its offset from it with
  // the tag of that place in the sequence.
  logic [      2:0] slot_offset [DEPTH];
  logic [DEPTH-1:0] live;
  logic [TAG_W-1:0] slot_tag    [DEPTH];

  always @(*) begin
    for (int i = 0; i < DEPTH; i++) begin
      slot_offset[i] = 3'(i) - next_out[2:0];
      live[i] = {1'b0, slot_offset[i]} < level;
      slot_tag[i] = {dut.obuf_mem[i][TAG_GAP], 1'b0, next_out + SEQ_W'(slot_offset[i])};
    end
  end

  always @(posedge clk) begin
    if (!started) assume (!rst_n);

    // reset
    if (!rst_n) assert (!m_axis_tvalid);

    if (rst_n) begin
      // occupancy
      assert (dut.obuf_count == level);
      assert (dut.obuf_count <= DEPTH);
      assert (m_axis_tvalid == (level != 0));

      // port shape
      if (m_axis_tvalid) assert (m_axis_tkeep[KEEP_W-1:0] == {KEEP_W{1'b1}});
      assert (m_axis_tkeep[2*KEEP_W-1:KEEP_W] == {KEEP_W{shown_two}});
      if (!m_axis_tvalid) assert (out_low == '0);
      if (!shown_two) assert (out_high == '0);

      // one beat with more held only while a stall that began with one lasts
      if (stalled) assert (shown_two == last_tkeep[2*KEEP_W-1]);
      else assert (shown_two == (level >= 2));

      // stability under backpressure
      if (stalled) begin
        assert (m_axis_tvalid);
        assert (m_axis_tdata == last_tdata);
        assert (m_axis_tuser == last_tuser);
        assert (m_axis_tkeep == last_tkeep);
      end

      // order, no loss, no duplicate, gap_out only after a drop
      if (m_axis_tvalid) assert (out_low == expect_low);
      if (shown_two) assert (out_high == expect_high);

      // drops counted and flagged
      assert (dec_drop == drop_ref);
      assert (dec_overflow == overflow_ref);

      // progress: five ready clocks move every beat held before them out
      if (&ready_history) assert (backlog <= 0);

      // progress: the buffer drains one beat per ready clock after the first transfer
      assert (level <= debt + 1);

      // pointers, flags and held beats
      assert (SEQ_W'(level) == next_in - next_out);
      assert (dut.obuf_rd_ptr == next_out[2:0]);
      assert (dut.obuf_gap_pending == gap_pending);
      assert (dut.obuf_hold_one == (stalled && !last_tkeep[2*KEEP_W-1]));
      for (int i = 0; i < DEPTH; i++)
        if (live[i]) assert (dut.obuf_mem[i] == expand(slot_tag[i], slot_tag[i][TAG_GAP]));
    end
  end
`endif

endmodule
