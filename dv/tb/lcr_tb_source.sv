// Input stream from the channel model, with missing beats on request
module lcr_tb_source
  import lcr_tb_pkg::*;
(
    input  logic            clk,
    output logic            s_axis_tvalid,
    output logic [IN_W-1:0] s_axis_tdata
);

  // knobs, read at the clock edge so that a test can set them at the drive point
  bit running;
  int skip;

  // stream as the block should see it
  bit started;
  bit missed;

  // expected flags of the beats taken, by sequence number
  bit expect_first[int];
  bit expect_gap[int];

  initial begin
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
  end

  always @(posedge clk) begin
    bit send;
    bit [IN_W-1:0] data;
    int seq;

    send = running && skip == 0;
    if (running && skip > 0) skip--;

    #(DRIVE_DELAY);
    seq_ring[cycle % 8] = -1;
    if (send && stream != null) begin
      seq = lcr_tb_stream_beat(stream, data);
      s_axis_tvalid = 1'b1;
      s_axis_tdata = data;
      seq_ring[cycle % 8] = seq;
    end else begin
      s_axis_tvalid = 1'b0;
      s_axis_tdata = '0;
    end

    if (in_reset || !enable_reg) begin
      started = 1'b0;
      missed = 1'b0;
    end else if (s_axis_tvalid) begin
      taken.push_back('{cycle: cycle, seq: seq, bits: lcr_tb_stream_bits(stream, seq)});
      expect_first[seq] = !started;
      expect_gap[seq] = missed;
      started = 1'b1;
      missed = 1'b0;
    end else if (started) begin
      missed = 1'b1;
    end
  end

endmodule
