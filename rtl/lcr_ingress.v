// Input stream ingress. Every clock forms one slot from the s_axis beat, valid only
// while the stream runs, and tags it with the free-running block counter, the first
// and gap flags and the commit marker. It also tracks missing beats and captures the
// block counter on a rising edge of the synchronized PPS.

module lcr_ingress #(
    parameter LANES = 32
) (
    input clk,
    input rst_n,

    input                s_axis_tvalid,
    input [16*LANES-1:0] s_axis_tdata,
    input                csr_enable,
    input                csr_commit_req,
    input                pps_sync,

    output reg                ing_valid_s1,
    output reg                ing_first_s1,
    output reg                ing_gap_s1,
    output reg                ing_commit_s1,
    output reg [        47:0] ing_blk_s1,
    output reg [16*LANES-1:0] ing_data_s1,
    output reg                ing_running,
    output reg                ing_missing,
    output reg [        47:0] ing_blkcnt,
    output reg [        47:0] ing_pps_capture,
    output reg                ing_pps_event
);

  // The shared definitions serve every unit, so most of them are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "lcr_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg  gap_pending;
  reg  pps_last;

  wire beat_accept = csr_enable & s_axis_tvalid;
  wire beat_missing = csr_enable & ing_running & ~s_axis_tvalid;
  wire pps_rise = pps_sync & ~pps_last;

  // block counter
  // The upper half takes its carry from a register set one clock ahead, when the lower
  // half is one short of all ones, so no carry runs through all 48 bits in one clock.
  localparam integer LOW_W = LCR_BLK_W / 2;
  localparam [LOW_W-1:0] LOW_LAST = {LOW_W{1'b1}};

  wire [LOW_W-1:0] blkcnt_low = ing_blkcnt[LOW_W-1:0];
  wire [LCR_BLK_W-LOW_W-1:0] blkcnt_high = ing_blkcnt[LCR_BLK_W-1:LOW_W];
  reg blkcnt_carry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_blkcnt   <= {LCR_BLK_W{1'b0}};
      blkcnt_carry <= 1'b0;
    end else begin
      ing_blkcnt   <= {blkcnt_high + blkcnt_carry, blkcnt_low + 1'b1};
      blkcnt_carry <= blkcnt_low == LOW_LAST - 1'b1;
    end
  end

  // stream state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_running <= 1'b0;
      gap_pending <= 1'b0;
      ing_missing <= 1'b0;
    end else begin
      ing_missing <= beat_missing;
      if (!csr_enable) begin
        ing_running <= 1'b0;
        gap_pending <= 1'b0;
      end else if (s_axis_tvalid) begin
        ing_running <= 1'b1;
        gap_pending <= 1'b0;
      end else if (ing_running) begin
        gap_pending <= 1'b1;
      end
    end
  end

  // slot sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s1  <= 1'b0;
      ing_first_s1  <= 1'b0;
      ing_gap_s1    <= 1'b0;
      ing_commit_s1 <= 1'b0;
      ing_blk_s1    <= {LCR_BLK_W{1'b0}};
    end else begin
      ing_valid_s1  <= beat_accept;
      ing_first_s1  <= beat_accept & ~ing_running;
      ing_gap_s1    <= beat_accept & ing_running & gap_pending;
      ing_commit_s1 <= csr_commit_req;
      ing_blk_s1    <= ing_blkcnt;
    end
  end

  // Samples load only with a beat and hold otherwise, so idle cycles do not toggle the
  // datapath downstream and an undriven bus never enters it. No reset: nothing acts on
  // the samples of an invalid slot.
  always @(posedge clk) begin
    if (s_axis_tvalid) begin
      ing_data_s1 <= s_axis_tdata;
    end
  end

  // PPS capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_last        <= 1'b0;
      ing_pps_event   <= 1'b0;
      ing_pps_capture <= {LCR_BLK_W{1'b0}};
    end else begin
      pps_last      <= pps_sync;
      ing_pps_event <= pps_rise;
      if (pps_rise) begin
        ing_pps_capture <= ing_blkcnt;
      end
    end
  end

endmodule
