// Output scoreboard: buffer occupancy, beat identity, latency, flags and bit errors
module lcr_tb_scoreboard
  import lcr_tb_pkg::*;
(
    input logic              clk,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [ OUT_W-1:0] m_axis_tdata,
    input logic [KEEP_W-1:0] m_axis_tkeep,
    input logic [USER_W-1:0] m_axis_tuser
);

  localparam int DEPTH = 8;
  localparam int LATENCY = 8;
  localparam int HALF_DATA = 5 * LANES;
  localparam int HALF_USER = LANES + 8;

  typedef struct {
    beat_t beat;
    bit presented;
    bit gap_out;
  } entry_t;

  // the output buffer as the specification describes it
  entry_t buffer[$];
  bit drop_pending;
  bit transfer;
  bit showed_two;
  bit held;

  // knobs
  bit identity;
  bit count_errors;
  bit record_errors;

  // results
  int errors;
  int drops;
  longint beats_out;
  int latency_min;
  int latency_max;
  longint bits_checked;
  longint bit_errors;
  longint first_locked_cycle = -1;
  int soft_sum[longint];
  bit [31:0] status_seen;
  longint error_seq[$];
  int error_lane[$];
  longint holdover_beats;
  longint holdover_unerased;
  longint slip_beat_cycle[$];
  bit slip_beat_negative[$];

  function automatic void clear_latency();
    latency_min = 1 << 30;
    latency_max = 0;
  endfunction

  initial clear_latency();

  // beat h of the port
  function automatic bit [31:0] port_bits(int h);
    return m_axis_tdata[h*HALF_DATA+:LANES];
  endfunction

  function automatic bit [LANES-1:0] port_erased(int h);
    return m_axis_tuser[h*HALF_USER+:LANES];
  endfunction

  function automatic bit [7:0] port_status(int h);
    return m_axis_tuser[h*HALF_USER+LANES+:8];
  endfunction

  function automatic int port_soft_sum(int h);
    int sum = 0;
    for (int k = 0; k < LANES; k++) sum += m_axis_tdata[h*HALF_DATA+LANES+4*k+:4];
    return sum;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: output %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (in_reset) begin
      buffer.delete();
      taken.delete();
      drop_pending = 1'b0;
      transfer = 1'b0;
      held = 1'b0;
    end else begin
      step();
    end
  end

  task automatic step();
    int shown;

    // drain of the previous cycle
    if (transfer) begin
      retire();
      if (showed_two) retire();
    end

    // write at edge 8 of the beat
    while (taken.size() > 0 && taken[0].cycle + LATENCY <= cycle) begin
      beat_t beat = taken.pop_front();
      if (buffer.size() >= DEPTH) begin
        drops++;
        drop_pending = 1'b1;
      end else begin
        buffer.push_back('{beat: beat, presented: 1'b0, gap_out: drop_pending});
        drop_pending = 1'b0;
      end
    end

    // AXI4-Stream keeps the presented beats stable until they are taken
    if (held) shown = showed_two ? 2 : 1;
    else shown = buffer.size() > 2 ? 2 : buffer.size();
    if (m_axis_tvalid !== (shown > 0)) begin
      fail($sformatf("tvalid %b, %0d beats buffered", m_axis_tvalid, buffer.size()));
    end else if (shown == 0 && m_axis_tkeep !== '0) begin
      fail($sformatf("tkeep 0x%h with tvalid low", m_axis_tkeep));
    end else if (shown > 0) begin
      bit two = m_axis_tkeep[KEEP_W-1];
      if (two !== (shown == 2) || m_axis_tkeep[KEEP_W/2-1:0] !== '1
          || m_axis_tkeep[KEEP_W-1:KEEP_W/2] !== {KEEP_W / 2{two}})
        fail($sformatf("tkeep 0x%h, %0d beats buffered", m_axis_tkeep, buffer.size()));
      for (int h = 0; h < shown; h++) check_beat(h);
      if (shown == 1 && (m_axis_tdata[OUT_W-1:HALF_DATA] !== '0
          || m_axis_tuser[USER_W-1:HALF_USER] !== '0))
        fail("upper half not 0 with one beat presented");
    end

    showed_two = shown == 2;
    transfer = m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1;
    held = m_axis_tvalid === 1'b1 && !transfer;
    if (transfer) beats_out += shown;
  endtask

  function automatic void retire();
    entry_t entry = buffer.pop_front();
    lcr_tb.source.expect_first.delete(entry.beat.seq);
    lcr_tb.source.expect_gap.delete(entry.beat.seq);
  endfunction

  task automatic check_beat(int h);
    beat_t beat = buffer[h].beat;
    bit [7:0] status = port_status(h);
    bit [31:0] bits = port_bits(h);
    bit [LANES-1:0] erased = port_erased(h);
    int latency = cycle - beat.cycle;

    if (!buffer[h].presented) begin
      buffer[h].presented = 1'b1;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      soft_sum[beat.cycle] = port_soft_sum(h);
      if (soft_sum.size() > 4096) begin
        longint oldest;
        void'(soft_sum.first(oldest));
        soft_sum.delete(oldest);
      end
      status_seen |= 32'(status);
      if (status[TU_SLIP] === 1'b1) begin
        slip_beat_cycle.push_back(beat.cycle);
        slip_beat_negative.push_back(status[TU_SLIP_NEG] === 1'b1);
      end
      if (status[TU_HOLDOVER] === 1'b1) begin
        holdover_beats++;
        if (erased !== '1) holdover_unerased++;
      end
      if (status[TU_LOCKED] === 1'b1 && first_locked_cycle < 0) first_locked_cycle = cycle;
      if (count_errors && first_locked_cycle >= 0) count_bit_errors(beat, bits, erased);
    end

    if (status[TU_GAP_OUT] !== buffer[h].gap_out)
      fail($sformatf("beat of cycle %0d: gap_out %b, expected %b", beat.cycle, status[TU_GAP_OUT],
                     buffer[h].gap_out));
    if (status[TU_FIRST] !== lcr_tb.source.expect_first[beat.seq])
      fail($sformatf("beat of cycle %0d: first %b, expected %b", beat.cycle, status[TU_FIRST],
                     lcr_tb.source.expect_first[beat.seq]));
    if (status[TU_GAP_IN] !== lcr_tb.source.expect_gap[beat.seq])
      fail($sformatf("beat of cycle %0d: gap_in %b, expected %b", beat.cycle, status[TU_GAP_IN],
                     lcr_tb.source.expect_gap[beat.seq]));
    if (status[7] !== 1'b0) fail("reserved tuser bit set");

    // lane 0 is left out because its predecessor may have been lost
    if (identity && status[TU_LOCKED] && bits[LANES-1:1] !== beat.bits[LANES-1:1])
      fail($sformatf("beat of cycle %0d: bits 0x%08h, expected 0x%08h (lost or repeated beat)",
                     beat.cycle, bits, beat.bits));
  endtask

  function automatic void count_bit_errors(beat_t beat, bit [31:0] bits, bit [LANES-1:0] erased);
    for (int k = 0; k < LANES; k++) begin
      if (erased[k] === 1'b0) begin
        bits_checked++;
        if (bits[k] !== beat.bits[k]) begin
          bit_errors++;
          if (record_errors) begin
            error_seq.push_back(beat.seq);
            error_lane.push_back(k);
          end
        end
      end
    end
  endfunction

endmodule
