// Assertions on the APB handshake, commit, tap shadows, interrupts, counters and
// snapshots of lfe_csr
module lfe_csr_checker #(
    parameter int LANES = 32
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              psel,
    input logic                              penable,
    input logic                              pwrite,
    input logic                              pready,
    input logic                              pslverr,
    input logic [                      31:0] prdata,
    input logic                              irq,
    input logic                              held,
    input logic                              write_done,
    input logic [                       3:0] sel_tap,
    input logic                              mode_frozen,
    input logic                              commit_start,
    input logic                              commit_busy,
    input logic                              csr_commit_req,
    input logic                              csr_reacquire,
    input logic                              count_clear,
    input logic                              snapshot,
    input logic [                     479:0] csr_config,
    input logic [                      95:0] csr_taps,
    input logic [                      95:0] cma_taps,
    input logic [                       6:0] tim_code,
    input logic [                      31:0] tim_nu,
    input logic [                      95:0] snap_taps,
    input logic [                       6:0] snap_code,
    input logic [                      31:0] snap_nu,
    input logic [                       8:0] int_event,
    input logic [                       8:0] int_status,
    input logic [                       8:0] int_enable,
    input logic [10*($clog2(2*LANES)+1)-1:0] count_step,
    input logic [                     319:0] count
);

  // disable iff reads rst_n as a plain signal next to the design's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int CLIP_W = $clog2(2 * LANES) + 1;
  localparam int CNT_NUM = 10;
  localparam int COMMIT_CLOCKS = 8;
  localparam int INT_COMMIT_DONE = 7;

  wire access = psel && penable;
  wire read_access = access && !pwrite;
  wire tap_write = write_done && (|sel_tap);

  logic [CNT_NUM-1:0][31:0] counter;
  logic [CNT_NUM-1:0][CLIP_W-1:0] step;

  logic [CNT_NUM-1:0][32:0] sum;

  assign counter = count;
  assign step = count_step;

  always_comb begin
    for (int k = 0; k < CNT_NUM; k++) sum[k] = {1'b0, counter[k]} + 33'(step[k]);
  end

  // A property that looks back or ahead is held off until the second edge after a reset,
  // because a reset pulse that falls between two edges is seen by no edge.
  logic armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed <= 1'b0;
    else armed <= 1'b1;
  end

  // The formatter splits system calls inside properties, so it skips the assertions.
  // verilog_format: off

  // APB
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);

  a_slverr_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);

  a_read_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) armed && read_access |-> pready);

  a_wait_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) armed && !pready |-> held);

  a_prdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !read_access |-> prdata == 32'd0);

  // commit
  a_commit_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) commit_start |-> !commit_busy);

  a_commit_req_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_start ##1 armed |-> csr_commit_req && commit_busy);

  a_commit_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_commit_req ##1 armed |-> !csr_commit_req);

  for (genvar k = 1; k <= COMMIT_CLOCKS; k++) begin : g_busy_length
    a_commit_busy_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        armed && $rose(commit_busy) ##1 armed [*k] |-> commit_busy == (k < COMMIT_CLOCKS));
  end

  a_commit_done_int :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && $fell(commit_busy) |-> int_status[INT_COMMIT_DONE]);

  // Units load their active copies while the marker travels, so the shadows must hold.
  a_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_busy ##1 armed |-> $stable(csr_config));

  a_reacquire_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_reacquire ##1 armed |-> !csr_reacquire);

  // tap shadows
  a_tap_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mode_frozen ##1 armed |-> csr_taps == $past(cma_taps));

  a_tap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_frozen && !tap_write ##1 armed |-> $stable(csr_taps));

  a_tap_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_write && !mode_frozen |-> pslverr);

  // interrupts
  a_int_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> ($past(int_event) & ~int_status) == '0);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status & int_enable));

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |=> !irq);

  // counters
  for (genvar k = 0; k < CNT_NUM; k++) begin : g_counter
    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_clear ##1 armed |-> counter[k] == '0);

    a_add :
    assert property (@(posedge clk) disable iff (!rst_n)
        !count_clear && !sum[k][32] ##1 armed |-> counter[k] == $past(sum[k][31:0]));

    a_saturate :
    assert property (@(posedge clk) disable iff (!rst_n)
        !count_clear && sum[k][32] ##1 armed |-> counter[k] == '1);
  end

  // snapshots
  a_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot ##1 armed |->
      snap_taps == $past(cma_taps) && snap_code == $past(tim_code) && snap_nu == $past(tim_nu));

  a_snapshot_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !snapshot ##1 armed |-> $stable(snap_taps) && $stable(snap_code) && $stable(snap_nu));

  // verilog_format: on

endmodule
