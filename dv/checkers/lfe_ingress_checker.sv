// Assertions on the ingress slot flags, missing beats, clip counts and DC estimates

module lfe_ingress_checker #(
    parameter int LANES = 32
) (
    input                             clk,
    input                             rst_n,
    input                             s_axis_tvalid,
    input                             csr_enable,
    input                             csr_commit_req,
    input                             seq_hold,
    input                             ing_valid_s2,
    input                             ing_prev_valid_s2,
    input                             ing_touch_s2,
    input                             ing_commit_s2,
    input                             ing_running,
    input                             ing_missing,
    input [4*($clog2(2*LANES)+1)-1:0] ing_clip_count,
    input [                     31:0] ing_dc
);

  localparam int ClipW = $clog2(2 * LANES) + 1;
  localparam int Samples = 2 * LANES;

  // Clocks since reset release, so that checks looking back never reach reset values.
  logic [1:0] armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 2'b00;
    end else begin
      armed <= {armed[0], 1'b1};
    end
  end

  function automatic logic clip_in_range(input logic [4*ClipW-1:0] counts);
    for (int c = 0; c < 4; c++) begin
      if (int'(counts[ClipW*c+:ClipW]) > Samples) return 1'b0;
    end
    return 1'b1;
  endfunction

  // verilog_format: off

  // Assertions sample rst_n in disable iff, where the design uses it as an async reset.
  /* verilator lint_off SYNCASYNCNET */

  // stream state
  a_lfe_ing_disabled: assert property (@(posedge clk) disable iff (!rst_n)
    (!csr_enable) ##1 armed[0] |-> !ing_running && !ing_missing);

  a_lfe_ing_missing_cause: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] && ing_missing |-> $past(ing_running) && $past(csr_enable) && !$past(s_axis_tvalid));

  a_lfe_ing_missing_event: assert property (@(posedge clk) disable iff (!rst_n)
    (ing_running && csr_enable && !s_axis_tvalid) ##1 armed[0] |-> ing_missing);

  a_lfe_ing_missing_slot: assert property (@(posedge clk) disable iff (!rst_n)
    ing_missing ##1 armed[0] |-> !ing_valid_s2 && ing_touch_s2);

  // slot flags
  a_lfe_ing_valid_delay: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] |-> ing_valid_s2 == $past(csr_enable && s_axis_tvalid, 2));

  a_lfe_ing_commit_delay: assert property (@(posedge clk) disable iff (!rst_n)
    armed[1] |-> ing_commit_s2 == $past(csr_commit_req, 2));

  a_lfe_ing_prev_valid: assert property (@(posedge clk) disable iff (!rst_n)
    armed[0] |-> ing_prev_valid_s2 == $past(ing_valid_s2));

  a_lfe_ing_touch_invalid: assert property (@(posedge clk) disable iff (!rst_n)
    !ing_valid_s2 |-> ing_touch_s2);

  a_lfe_ing_touch_run: assert property (@(posedge clk) disable iff (!rst_n)
    ing_valid_s2 && ing_prev_valid_s2 |-> !ing_touch_s2);

  // clip counts
  a_lfe_ing_clip_invalid: assert property (@(posedge clk) disable iff (!rst_n)
    !ing_valid_s2 |-> ing_clip_count == '0);

  a_lfe_ing_clip_range: assert property (@(posedge clk) disable iff (!rst_n)
    clip_in_range(ing_clip_count));

  // DC estimates
  a_lfe_ing_dc_cleared: assert property (@(posedge clk) disable iff (!rst_n)
    (!csr_enable) ##1 armed[0] |-> ing_dc == '0);

  a_lfe_ing_dc_hold: assert property (@(posedge clk) disable iff (!rst_n)
    (csr_enable && seq_hold) ##1 armed[0] |-> $stable(ing_dc));

  a_lfe_ing_dc_no_slot: assert property (@(posedge clk) disable iff (!rst_n)
    (csr_enable && !ing_valid_s2) ##1 armed[0] |-> $stable(ing_dc));

  /* verilator lint_on SYNCASYNCNET */

  // verilog_format: on

endmodule
