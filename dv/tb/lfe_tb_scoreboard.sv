// Output streams against the input beats: latency, gaps and decoded bits
module lfe_tb_scoreboard
  import lfe_tb_pkg::*;
(
    input logic             clk,
    input logic             m_axis_x_tvalid,
    input logic [OUT_W-1:0] m_axis_x_tdata,
    input logic             m_axis_y_tvalid,
    input logic [OUT_W-1:0] m_axis_y_tdata
);

  // knobs
  bit decode;
  bit check_beats = 1'b1;
  bit single_mode = 1'b1;
  bit count_rails;

  // counts since the last clear
  longint beats[2];
  longint orphans;
  longint y_in_single;
  longint unknown_data;
  longint last_valid_cycle[2];
  longint gaps[2];
  longint bad_beats;
  longint rails[2];

  function automatic void clear();
    beats = '{0, 0};
    orphans = 0;
    y_in_single = 0;
    unknown_data = 0;
    last_valid_cycle = '{-1, -1};
    gaps = '{0, 0};
    bad_beats = 0;
    rails = '{0, 0};
  endfunction

  initial clear();

  // Every valid output beat must come from a delivered input beat LFE_LATENCY cycles
  // earlier, and its bits are decoded against that beat's symbols. A beat of eight bits
  // or more with a quarter of them wrong against both tributaries is taken as a beat out
  // of place. From 8 dB up that happens by noise far less than once in a run, and below
  // it the tests turn the check off.
  task automatic take(int index, logic valid, logic [OUT_W-1:0] data);
    longint source_cycle = cycle - LFE_LATENCY;
    int slot = int'(source_cycle % HISTORY);

    if (valid !== 1'b1) begin
      if (stream != null) lfe_tb_decode_gap(stream, index);
      if (last_valid_cycle[index] == cycle - 1) gaps[index]++;
      return;
    end
    beats[index]++;
    last_valid_cycle[index] = cycle;
    if ($isunknown(data)) begin
      unknown_data++;
      if (unknown_data <= 4)
        $display("ERROR cycle %0d: output %s valid with unknown data", cycle,
                 index == 0 ? "X" : "Y");
    end
    if (source_cycle < 0 || !input_valid[slot]) begin
      orphans++;
      if (orphans <= 4)
        $display("ERROR cycle %0d: output %s valid, but no beat was taken %0d cycles earlier",
                 cycle, index == 0 ? "X" : "Y", LFE_LATENCY);
      if (stream != null) lfe_tb_decode_gap(stream, index);
      return;
    end
    if (count_rails)
      for (int k = 0; k < 2 * LANES; k++)
        if (data[8*k+:8] == 8'h7F || data[8*k+:8] == 8'h80) rails[index]++;
    if (decode && stream != null) begin
      longint errors_before[2], checked;
      for (int t = 0; t < 2; t++) errors_before[t] = lfe_tb_decode_errors(stream, index, t);
      checked = lfe_tb_decode(stream, index, input_clock[slot], data);
      if (check_beats && checked >= 8 &&
          lfe_tb_decode_errors(stream, index, 0) - errors_before[0] > checked / 4 &&
          lfe_tb_decode_errors(stream, index, 1) - errors_before[1] > checked / 4) begin
        bad_beats++;
        if (bad_beats <= 4)
          $display("ERROR cycle %0d: output %s decodes against neither tributary", cycle,
                   index == 0 ? "X" : "Y");
      end
    end
  endtask

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (!in_reset) begin
      take(0, m_axis_x_tvalid, m_axis_x_tdata);
      take(1, m_axis_y_tvalid, m_axis_y_tdata);
      if (single_mode && m_axis_y_tvalid === 1'b1) y_in_single++;
    end
  end

endmodule
