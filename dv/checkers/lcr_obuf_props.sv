// Reset and drain-time properties of lcr_obuf, the twins of its formal proof

module lcr_obuf_props #(
    parameter int LANES = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  dec_valid_s7,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [10*LANES/8-1:0] m_axis_tkeep,
    input logic [   5*LANES-1:0] dec_data_s7,
    input logic [     LANES+7:0] dec_user_s7,
    input logic [           3:0] obuf_count,
    input logic [           2:0] obuf_rd_ptr,
    input logic                  obuf_hold_one,
    input logic                  obuf_gap_pending,
    input logic [ 6*LANES+7:0]   obuf_mem        [8]
);

  // disable iff reads rst_n as a plain signal next to the design's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int BEAT_W = 5 * LANES;
  localparam int ENTRY_W = 6 * LANES + 8;
  localparam int KEEP_W = 5 * LANES / 8;
  localparam int GAP_OUT = BEAT_W + LANES + 5;
  localparam logic [3:0] DEPTH = 4'd8;

  wire shown_two = m_axis_tkeep[2*KEEP_W-1];
  wire take = m_axis_tvalid && m_axis_tready;
  wire drop = dec_valid_s7 && obuf_count == DEPTH && !take;

  // Written and departed beats, counted modulo 32, and the last five clocks of them.
  // The backlog of beats written five clocks ago stays between -5 and 8.
  logic [ 4:0] written;
  logic [ 4:0] departed;
  logic [24:0] written_history;
  logic [ 4:0] ready_history;
  wire signed [4:0] backlog = written_history[24:20] - departed;

  // Stall debt counts the clocks with tready low and is paid back one per clock with
  // tready high, except the transfer that ends a stall, which may take only the one beat
  // the stall began with.
  logic       stalled;
  logic [3:0] debt;

  // Shadow of the held beats, written at the same slot as the buffer, with gap_out set on
  // the first beat written after a drop.
  logic [ENTRY_W-1:0] shadow[8];
  logic               gap;
  logic               last_two;
  logic [        2:0] offset       [8];
  logic [        7:0] held_ok;
  wire  [        4:0] level = written - departed;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      offset[i] = 3'(i) - departed[2:0];
      held_ok[i] = {2'b00, offset[i]} >= level || obuf_mem[i] == shadow[i];
    end
  end

  always_ff @(posedge clk) begin
    if (dec_valid_s7 && !drop)
      shadow[written[2:0]] <= {dec_user_s7, dec_data_s7} | (ENTRY_W'(gap) << GAP_OUT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      departed <= '0;
      written_history <= '0;
      ready_history <= '0;
      stalled <= 1'b0;
      debt <= '0;
      gap <= 1'b0;
      last_two <= 1'b0;
    end else begin
      written_history <= {written_history[19:0], written};
      ready_history <= {ready_history[3:0], m_axis_tready};
      if (dec_valid_s7 && !drop) written <= written + 1'b1;
      if (take) departed <= departed + (shown_two ? 5'd2 : 5'd1);
      stalled <= m_axis_tvalid && !m_axis_tready;
      if (!m_axis_tready) debt <= debt == 4'hF ? debt : debt + 1'b1;
      else if (!stalled && debt != 0) debt <= debt - 1'b1;
      if (drop) gap <= 1'b1;
      else if (dec_valid_s7) gap <= 1'b0;
      last_two <= shown_two;
    end
  end

  // verilog_format: off

  // The first edge in reset is skipped because a reset that is low from time zero has had
  // no falling edge yet.
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axis_tvalid);

  // Five clocks with tready high take every beat written before them.
  a_leave_within_five :
  assert property (@(posedge clk) disable iff (!rst_n) &ready_history |-> backlog <= 0);

  // After a stall of s clocks the buffer holds at most one beat within s ready clocks
  // of the transfer that ends it.
  a_drain_debt :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(obuf_count) <= 5'(debt) + 5'd1);

  // pointer, flags and held beats
  a_count_written :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(obuf_count) == level);

  a_read_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_rd_ptr == departed[2:0]);

  a_gap_pending :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_gap_pending == gap);

  a_hold_one :
  assert property (@(posedge clk) disable iff (!rst_n) obuf_hold_one == (stalled && !last_two));

  a_held_beats :
  assert property (@(posedge clk) disable iff (!rst_n) &held_ok);

  // verilog_format: on

endmodule
