// Output sink with programmable backpressure
module lcr_tb_sink
  import lcr_tb_pkg::*;
(
    input  logic clk,
    output logic m_axis_tready
);

  // knobs, read at the clock edge
  int stall_request;
  int sparse_period;
  int stall_percent;

  int stall_left;
  int until_sparse;
  int stalled_cycles;

  initial m_axis_tready = 1'b0;

  always @(posedge clk) begin
    bit ready;

    ready = 1'b1;
    if (stall_request > 0) begin
      stall_left = stall_request;
      stall_request = 0;
    end

    if (stall_left > 0) begin
      ready = 1'b0;
      stall_left--;
    end else if (sparse_period > 0) begin
      if (until_sparse <= 0) until_sparse = sparse_period / 2 + $urandom_range(sparse_period);
      until_sparse--;
      if (until_sparse == 0) ready = 1'b0;
    end else if (stall_percent > 0 && $urandom_range(99) < stall_percent) begin
      ready = 1'b0;
    end
    if (!ready) stalled_cycles++;

    #(DRIVE_DELAY);
    m_axis_tready = ready;
  end

  // tready low for the next n cycles
  task automatic stall(input int n);
    stall_request = n;
  endtask

endmodule
