// ADC beats from the channel model, sampled with the phase code of L clocks before
module lfe_tb_source
  import lfe_tb_pkg::*;
(
    input  logic            clk,
    input  logic [     6:0] phase_code,
    output logic            s_axis_tvalid,
    output logic [IN_W-1:0] s_axis_tdata
);

  // knobs, read at the clock edge so that a test can set them at the drive point
  bit running;
  int skip;

  // clipped codes of the delivered beats, in all and up to the end of each recent cycle
  longint clips[4];
  longint clips_until[HISTORY][4];

  int unknown_codes;

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    foreach (input_clock[k]) input_clock[k] = -1;
  end

  // The code read just after the edge is the one the block presents in this clock, and
  // the channel takes it for the beat L clocks on. An unknown code is taken as 0 and
  // counted, because the synthesizer cannot follow it.
  always @(posedge clk) begin
    bit [IN_W-1:0] data;
    int code, valid;
    bit deliver;
    longint clock_index;

    deliver = running && skip == 0;
    if (running && skip > 0) skip--;

    #(DRIVE_DELAY);
    input_clock[cycle % HISTORY] = -1;
    input_valid[cycle % HISTORY] = 1'b0;
    if (stream == null) begin
      s_axis_tvalid = 1'b0;
      s_axis_tdata = '0;
    end else begin
      if ($isunknown(phase_code)) begin
        code = 0;
        if (!in_reset) unknown_codes++;
      end else begin
        code = int'(phase_code);
      end
      clock_index = lfe_tb_stream_clocks(stream);
      valid = lfe_tb_stream_clock(stream, code, data);
      s_axis_tvalid = deliver && valid != 0;
      s_axis_tdata = data;
      input_clock[cycle % HISTORY] = clock_index;
      input_valid[cycle % HISTORY] = s_axis_tvalid;
      if (s_axis_tvalid)
        for (int c = 0; c < 4; c++)
          for (int m = 0; m < 2 * LANES; m++)
            if (data[16*LANES*c+8*m+:8] == 8'h7F || data[16*LANES*c+8*m+:8] == 8'h80) clips[c]++;
    end
    clips_until[cycle % HISTORY] = clips;
  end

endmodule
