// Assertions on the APB handshake, commands, interrupts, counters and snapshots of lcr_csr

module lcr_csr_checker (
    input         clk,
    input         rst_n,
    input         psel,
    input         pwrite,
    input         pready,
    input         pslverr,
    input [ 31:0] prdata,
    input         irq,
    input         csr_access,
    input         csr_read_done,
    input         csr_sel_blk_lo,
    input         csr_sel_pps_lo,
    input         csr_sel_shadow,
    input         csr_sel_cmd,
    input         csr_commit_start,
    input         csr_commit_busy,
    input         csr_commit_req,
    input         csr_reacquire,
    input         csr_ovf_clear,
    input         csr_dq_push,
    input         csr_dq_flush,
    input         csr_push_refused,
    input         csr_err_clear,
    input         csr_dq_error,
    input         dop_full,
    input         csr_cnt_clear,
    input [  6:0] csr_cnt_event,
    input [223:0] csr_cnt,
    input [  9:0] csr_int_event,
    input [  9:0] csr_int_status,
    input [  9:0] csr_int_enable,
    input [ 15:0] csr_blk_hi,
    input [ 15:0] csr_pps_hi,
    input [ 15:0] ing_blkcnt_high,
    input [ 15:0] ing_pps_high,
    input [  3:0] csr_shadow_loop,
    input [133:0] csr_shadow_gains,
    input [ 79:0] csr_shadow_rest,
    input [ 79:0] csr_shadow_fade,
    input [ 87:0] csr_shadow_fll
);

  localparam int CNT_W = 32;
  localparam int CNT_NUM = 7;
  localparam int INT_DQ_EVENT = 6;
  localparam int INT_COMMIT_DONE = 8;

  wire busy = csr_commit_busy;
  wire read_access = csr_access && !pwrite;
  wire held_write = psel && pwrite && busy && (csr_sel_shadow || csr_sel_cmd);
  wire snapshot_load = csr_read_done && (csr_sel_blk_lo || csr_sel_pps_lo);
  wire [385:0] shadow = {
    csr_shadow_loop, csr_shadow_gains, csr_shadow_rest, csr_shadow_fade, csr_shadow_fll
  };

  logic [CNT_NUM-1:0][CNT_W-1:0] count;
  logic [CNT_NUM-1:0] step;

  assign count = csr_cnt;

  always_comb begin
    for (int k = 0; k < CNT_NUM; k++) begin
      step[k] = !csr_cnt_clear && csr_cnt_event[k] && count[k] != '1;
    end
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
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> csr_access && pready);

  // pready stays low in the first cycle after the reset release, so these skip it.
  a_read_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) armed && read_access |-> pready);

  a_wait_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) armed && !pready |-> held_write);

  a_prdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !read_access |-> prdata == 32'd0);

  // commit
  a_commit_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) csr_commit_start |-> !busy);

  a_commit_req_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_commit_start ##1 armed |-> csr_commit_req && busy);

  a_commit_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_commit_req ##1 armed |-> !csr_commit_req);

  // A reset ends the window early, so each of its clocks is checked only while armed.
  for (genvar k = 1; k <= 8; k++) begin : g_busy_length
    a_commit_busy_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        armed && $rose(busy) ##1 armed [*k] |-> busy == (k < 8));
  end

  a_commit_done_int :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && $fell(busy) |-> csr_int_status[INT_COMMIT_DONE]);

  // Units load their active copies while the marker travels, so the shadows must hold.
  a_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy ##1 armed |-> $stable(shadow));

  a_reacquire_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_reacquire ##1 armed |-> !csr_reacquire);

  a_ovf_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ovf_clear ##1 armed |-> !csr_ovf_clear);

  // Doppler queue commands
  a_dq_push_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dq_push ##1 armed |-> !csr_dq_push);

  a_dq_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dq_flush ##1 armed |-> !csr_dq_flush);

  // The queue must never see a push it cannot take.
  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_dq_push && !csr_dq_flush |-> !dop_full);

  a_refused_full :
  assert property (@(posedge clk) disable iff (!rst_n) csr_push_refused |-> dop_full && pslverr);

  a_refused_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_push_refused |-> !csr_commit_start && !csr_cnt_clear && !csr_err_clear);

  a_refused_no_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_push_refused ##1 armed |->
      !csr_dq_push && !csr_dq_flush && !csr_commit_req && !csr_reacquire && !csr_ovf_clear);

  a_refused_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_push_refused ##1 armed |-> csr_dq_error && csr_int_status[INT_DQ_EVENT]);

  a_err_clear :
  assert property (@(posedge clk) disable iff (!rst_n) csr_err_clear ##1 armed |-> !csr_dq_error);

  a_dq_error_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!csr_push_refused && !csr_err_clear) ##1 armed |-> $stable(csr_dq_error));

  // interrupts
  a_int_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> ($past(csr_int_event) & ~csr_int_status) == '0);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq == |(csr_int_status & csr_int_enable));

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |=> !irq);

  // counters
  for (genvar k = 0; k < CNT_NUM; k++) begin : g_counter
    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        csr_cnt_clear ##1 armed |-> count[k] == '0);

    a_increment :
    assert property (@(posedge clk) disable iff (!rst_n)
        step[k] ##1 armed |-> count[k] == $past(count[k]) + 1'b1);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!csr_cnt_clear && !step[k]) ##1 armed |-> $stable(count[k]));
  end

  // snapshots
  a_blk_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (csr_read_done && csr_sel_blk_lo) ##1 armed |-> csr_blk_hi == $past(ing_blkcnt_high));

  a_pps_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (csr_read_done && csr_sel_pps_lo) ##1 armed |-> csr_pps_hi == $past(ing_pps_high));

  a_snapshot_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!snapshot_load) ##1 armed |-> $stable(csr_blk_hi) && $stable(csr_pps_hi));

  // verilog_format: on

endmodule
