// Assertions on the ingress slot, stream state and PPS capture

module lcr_ingress_checker (
    input        clk,
    input        rst_n,
    input        s_axis_tvalid,
    input        csr_enable,
    input        csr_commit_req,
    input        pps_sync,
    input        ing_valid_s1,
    input        ing_first_s1,
    input        ing_gap_s1,
    input        ing_commit_s1,
    input [47:0] ing_blk_s1,
    input        ing_running,
    input        ing_missing,
    input [47:0] ing_blkcnt,
    input [47:0] ing_pps_capture,
    input        ing_pps_event
);

  // Clocks since reset release, one bit per clock. A check that looks n clocks back waits
  // for bit n - 1, so that it never reaches past a reset, not even a pulse between edges.
  logic [1:0] armed;
  logic missing_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 2'b00;
    end else begin
      armed <= {armed[0], 1'b1};
    end
  end

  // missing beat since the last valid slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missing_seen <= 1'b0;
    end else if (ing_missing) begin
      missing_seen <= 1'b1;
    end else if (ing_valid_s1) begin
      missing_seen <= 1'b0;
    end
  end

  // verilog_format: off

  // Assertions sample rst_n in disable iff, where the design uses it as an async reset.
  /* verilator lint_off SYNCASYNCNET */

  // stream state
  a_valid_running: assert property (@(posedge clk) disable iff (!rst_n)
    ing_valid_s1 |-> ing_running);

  a_disabled_idle: assert property (@(posedge clk) disable iff (!rst_n)
    (!csr_enable) ##1 armed[0] |-> !ing_valid_s1 && !ing_running && !ing_missing);

  a_missing_cause: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && ing_missing |-> $past(ing_running) && $past(csr_enable) && !$past(s_axis_tvalid));

  a_missing_event: assert property (@(posedge clk) disable iff (!rst_n)
    (ing_running && csr_enable && !s_axis_tvalid) ##1 armed[0] |-> ing_missing && !ing_valid_s1);

  // slot flags
  a_gap_after_missing: assert property (@(posedge clk) disable iff (!rst_n)
    ing_gap_s1 |-> ing_valid_s1 && missing_seen);

  a_first_start: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && ing_first_s1 |-> ing_valid_s1 && !ing_gap_s1 && !$past(ing_running));

  a_commit_next_slot: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] |-> ing_commit_s1 == $past(csr_commit_req));

  // block counter and index
  a_blkcnt_step: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] |-> ing_blkcnt == $past(ing_blkcnt) + 48'd1);

  a_blk_index: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] |-> ing_blkcnt == ing_blk_s1 + 48'd1);

  // PPS capture
  a_pps_rise: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] |-> ing_pps_event == ($past(pps_sync) && !$past(pps_sync, 2)));

  a_pps_capture: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && ing_pps_event |-> ing_pps_capture == $past(ing_blkcnt));

  a_pps_hold: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && !ing_pps_event |-> $stable(ing_pps_capture));

  /* verilator lint_on SYNCASYNCNET */

  // verilog_format: on

endmodule
