// Cycle-by-cycle comparison of the DUT with the fixed-point model
module lcr_tb_compare
  import lcr_tb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              s_axis_tvalid,
    input logic [  IN_W-1:0] s_axis_tdata,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [ OUT_W-1:0] m_axis_tdata,
    input logic [KEEP_W-1:0] m_axis_tkeep,
    input logic [USER_W-1:0] m_axis_tuser,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      11:0] paddr,
    input logic [      31:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [       2:0] pprot,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr,
    input logic              pps,
    input logic              irq
);

  localparam int CONTEXT_CYCLES = 4;
  localparam int SCALARS = 42;

  // model scalar ids, as listed in the model header
  localparam int ID_ING_VALID = 0;
  localparam int ID_ING_BLK_LO = 4;
  localparam int ID_ING_BLK_HI = 5;
  localparam int ID_AGC_VALID = 13;
  localparam int ID_AGC_BLK_LO = 17;
  localparam int ID_AGC_BLK_HI = 18;
  localparam int ID_ROT_VALID = 23;
  localparam int ID_ROT_BLK_LO = 27;
  localparam int ID_ROT_BLK_HI = 28;

  bit enabled = 1'b1;
  chandle model;
  longint fail_cycle = -1;
  longint compared;
  longint first_beat_cycle = -1;

  string name[SCALARS];
  int width[SCALARS];
  logic [31:0] observed[SCALARS];

  // FLL, Doppler, fade and holdover boundaries, with model ids from the model header
  localparam int UNIT_SCALARS = 19;
  localparam string UNIT_NAME[UNIT_SCALARS] = '{
      "dop_f_eph", "dop_applied", "dop_late", "dop_count", "dop_full", "dop_empty", "fll_f_fll",
      "fll_handoff_req", "fll_handoff_step", "fll_estimate", "fll_update", "pll_handoff_ack",
      "pll_hold", "pll_stale", "pll_agc_restart", "pll_fll_restart", "agc_fade",
      "agc_fade_start", "agc_fade_end"
  };
  localparam int UNIT_WIDTH[UNIT_SCALARS] = '{
      32, 1, 1, 4, 1, 1, 32, 1, 32, 32, 1, 1, 1, 1, 1, 1, 1, 1, 1
  };

  int unit_id[UNIT_SCALARS];
  logic [31:0] unit_observed[UNIT_SCALARS];

  import "DPI-C" function int lcr_tb_model_unit_count();
  import "DPI-C" function int lcr_tb_model_unit_id(input int k);

  initial begin
    name = '{
        "ing_valid_s1", "ing_first_s1", "ing_gap_s1", "ing_commit_s1", "ing_blk_s1[31:0]",
        "ing_blk_s1[47:32]", "ing_running", "ing_missing", "ing_blkcnt[31:0]",
        "ing_blkcnt[47:32]", "ing_pps_capture[31:0]", "ing_pps_capture[47:32]",
        "ing_pps_event", "agc_valid_s3", "agc_first_s3", "agc_gap_s3", "agc_commit_s3",
        "agc_blk_s3[31:0]", "agc_blk_s3[47:32]", "agc_settled", "agc_gain", "nco_phase",
        "nco_freq", "rot_valid_s5", "rot_first_s5", "rot_gap_s5", "rot_commit_s5",
        "rot_blk_s5[31:0]", "rot_blk_s5[47:32]", "pll_delta", "pll_nu[31:0]", "pll_nu[47:32]",
        "pll_state", "pll_gear_trk", "pll_lock_clear", "dec_locked", "dec_lock_gained",
        "dec_lock_lost", "dec_slip", "dec_slip_neg", "dec_drop", "dec_overflow"
    };
    width = '{
        1, 1, 1, 1, 32, 16, 1, 1, 32, 16, 32, 16, 1, 1, 1, 1, 1, 32, 16, 1, 16, 32, 32,
        1, 1, 1, 1, 32, 16, 32, 32, 16, 3, 1, 1, 1, 1, 1, 1, 1, 1, 1
    };
    if ($test$plusargs("NOMODEL")) enabled = 1'b0;
`ifdef LCR_TB_NETLIST
    $display("netlist mode: ports compared with the model every clock; unit-boundary signals",
             " not compared and no checkers bound, as the netlist has no RTL hierarchy");
    if (!enabled) $fatal(1, "netlist mode needs the model, which the tests are steered by");
`endif
    if (enabled) begin
      if (lcr_tb_model_obs_count() < SCALARS)
        $fatal(1, "model observes %0d signals, the testbench compares %0d",
               lcr_tb_model_obs_count(), SCALARS);
      model = lcr_tb_model_new(LANES);
      if (model == null) $fatal(1, "model cannot be built for %0d lanes", LANES);
      if (lcr_tb_model_unit_count() != UNIT_SCALARS)
        $fatal(1, "model names %0d unit signals, the testbench compares %0d",
               lcr_tb_model_unit_count(), UNIT_SCALARS);
      foreach (unit_id[k]) unit_id[k] = lcr_tb_model_unit_id(k);
    end
  end

  function automatic void gather_units();
    unit_observed[0] = lcr_tb.dut.dop_f_eph;
    unit_observed[1] = lcr_tb.dut.dop_applied;
    unit_observed[2] = lcr_tb.dut.dop_late;
    unit_observed[3] = 32'(lcr_tb.dut.dop_count);
    unit_observed[4] = lcr_tb.dut.dop_full;
    unit_observed[5] = lcr_tb.dut.dop_empty;
    unit_observed[6] = lcr_tb.dut.fll_f_fll;
    unit_observed[7] = lcr_tb.dut.fll_handoff_req;
    unit_observed[8] = lcr_tb.dut.fll_handoff_step;
    unit_observed[9] = lcr_tb.dut.fll_estimate;
    unit_observed[10] = lcr_tb.dut.fll_update;
    unit_observed[11] = lcr_tb.dut.pll_handoff_ack;
    unit_observed[12] = lcr_tb.dut.pll_hold;
    unit_observed[13] = lcr_tb.dut.pll_stale;
    unit_observed[14] = lcr_tb.dut.pll_agc_restart;
    unit_observed[15] = lcr_tb.dut.pll_fll_restart;
    unit_observed[16] = lcr_tb.dut.agc_fade;
    unit_observed[17] = lcr_tb.dut.agc_fade_start;
    unit_observed[18] = lcr_tb.dut.agc_fade_end;
  endfunction

  function automatic int compare_units();
    int count = 0;
    gather_units();
    for (int k = 0; k < UNIT_SCALARS; k++) begin
      bit [31:0] expected = low_bits(lcr_tb_model_scalar(model, unit_id[k]), UNIT_WIDTH[k]);
      logic [31:0] seen = UNIT_WIDTH[k] >= 32 ? unit_observed[k]
                        : unit_observed[k] & ((32'h1 << UNIT_WIDTH[k]) - 1);
      if (seen !== expected) begin
        differ(UNIT_NAME[k], $sformatf("0x%0h", expected), $sformatf("0x%0h", seen));
        count++;
      end
    end
    count += compare_pll_terms();
    return count;
  endfunction

  // lcr_pll's lane terms at edge 6 and S at edge 7, for valid slots, whose validity the
  // model gave one and two clocks earlier at edge 5
  localparam int SENS_SUM_W = 14 + $clog2(LANES);
  bit pll_valid_s6, pll_valid_s7;

  function automatic int compare_pll_terms();
    int count = 0;
    string signal[3] = '{"pll_sens_s6", "pll_power_s6", "pll_cross_s6"};
    int lane_w[3] = '{14, 14, 15};
    bit [SMP_W-1:0] expected;
    logic [SMP_W-1:0] seen;
    bit [14:0] mask, lane_expected;
    logic [14:0] lane_seen;
    logic [31:0] sum_seen;
    bit [31:0] sum_expected;

    if (pll_valid_s6) begin
      for (int which = 0; which < 3; which++) begin
        lcr_tb_model_pll_lanes(model, which, expected);
        seen = which == 0 ? SMP_W'(lcr_tb.dut.pll_sens_s6)
             : which == 1 ? SMP_W'(lcr_tb.dut.pll_power_s6) : SMP_W'(lcr_tb.dut.pll_cross_s6);
        mask = (15'h1 << lane_w[which]) - 1;
        for (int k = 0; k < LANES; k++) begin
          lane_expected = expected[k*lane_w[which]+:15] & mask;
          lane_seen = seen[k*lane_w[which]+:15] & mask;
          if (lane_seen !== lane_expected) begin
            differ($sformatf("%s lane %0d", signal[which], k), $sformatf("0x%0h", lane_expected),
                   $sformatf("0x%0h", lane_seen));
            count++;
            break;
          end
        end
      end
    end

    if (pll_valid_s7) begin
      sum_expected = low_bits(lcr_tb_model_pll_sens_sum(model), SENS_SUM_W);
      sum_seen = 32'(lcr_tb.dut.pll_sens_sum_s7);
      if (sum_seen !== sum_expected) begin
        differ("pll_sens_sum_s7", $sformatf("0x%0h", sum_expected), $sformatf("0x%0h", sum_seen));
        count++;
      end
    end

    pll_valid_s7 = pll_valid_s6;
    pll_valid_s6 = lcr_tb_model_scalar(model, ID_ROT_VALID) != 0;
    return count;
  endfunction

  // value of a unit signal as the model has it in this cycle, -1 when the model is off
  function automatic longint model_unit(string signal);
    if (!enabled) return -1;
    foreach (UNIT_NAME[k])
      if (UNIT_NAME[k] == signal) return longint'(unsigned'(lcr_tb_model_scalar(model, unit_id[k])));
    return -1;
  endfunction

  // value of a compared scalar as the model has it in this cycle, -1 when the model is off
  function automatic longint model_signal(string signal);
    if (!enabled) return -1;
    foreach (name[k])
      if (name[k] == signal) return longint'(unsigned'(lcr_tb_model_scalar(model, k)));
    return -1;
  endfunction

  function automatic void gather();
    observed[0] = lcr_tb.dut.ing_valid_s1;
    observed[1] = lcr_tb.dut.ing_first_s1;
    observed[2] = lcr_tb.dut.ing_gap_s1;
    observed[3] = lcr_tb.dut.ing_commit_s1;
    observed[4] = lcr_tb.dut.ing_blk_s1[31:0];
    observed[5] = 32'(lcr_tb.dut.ing_blk_s1[47:32]);
    observed[6] = lcr_tb.dut.ing_running;
    observed[7] = lcr_tb.dut.ing_missing;
    observed[8] = lcr_tb.dut.ing_blkcnt[31:0];
    observed[9] = 32'(lcr_tb.dut.ing_blkcnt[47:32]);
    observed[10] = lcr_tb.dut.ing_pps_capture[31:0];
    observed[11] = 32'(lcr_tb.dut.ing_pps_capture[47:32]);
    observed[12] = lcr_tb.dut.ing_pps_event;
    observed[13] = lcr_tb.dut.agc_valid_s3;
    observed[14] = lcr_tb.dut.agc_first_s3;
    observed[15] = lcr_tb.dut.agc_gap_s3;
    observed[16] = lcr_tb.dut.agc_commit_s3;
    observed[17] = lcr_tb.dut.agc_blk_s3[31:0];
    observed[18] = 32'(lcr_tb.dut.agc_blk_s3[47:32]);
    observed[19] = lcr_tb.dut.agc_settled;
    observed[20] = 32'(lcr_tb.dut.agc_gain);
    observed[21] = lcr_tb.dut.nco_phase;
    observed[22] = lcr_tb.dut.nco_freq;
    observed[23] = lcr_tb.dut.rot_valid_s5;
    observed[24] = lcr_tb.dut.rot_first_s5;
    observed[25] = lcr_tb.dut.rot_gap_s5;
    observed[26] = lcr_tb.dut.rot_commit_s5;
    observed[27] = lcr_tb.dut.rot_blk_s5[31:0];
    observed[28] = 32'(lcr_tb.dut.rot_blk_s5[47:32]);
    observed[29] = lcr_tb.dut.pll_delta;
    observed[30] = lcr_tb.dut.pll_nu[31:0];
    observed[31] = 32'(lcr_tb.dut.pll_nu[47:32]);
    observed[32] = 32'(lcr_tb.dut.pll_state);
    observed[33] = lcr_tb.dut.pll_gear_trk;
    observed[34] = lcr_tb.dut.pll_lock_clear;
    observed[35] = lcr_tb.dut.dec_locked;
    observed[36] = lcr_tb.dut.dec_lock_gained;
    observed[37] = lcr_tb.dut.dec_lock_lost;
    observed[38] = lcr_tb.dut.dec_slip;
    observed[39] = lcr_tb.dut.dec_slip_neg;
    observed[40] = lcr_tb.dut.dec_drop;
    observed[41] = lcr_tb.dut.dec_overflow;
  endfunction

  function automatic bit [31:0] low_bits(logic [31:0] value, int bits);
    return bits >= 32 ? value : value & ((32'h1 << bits) - 1);
  endfunction

  function automatic void differ(string signal, string expected, string seen);
    $display("MISMATCH cycle %0d %s expected %s observed %s", cycle, signal, expected, seen);
  endfunction

  function automatic int compare_scalars();
    int count = 0;
    bit [31:0] expected;
    bit slot_valid[3];

    slot_valid[0] = lcr_tb_model_scalar(model, ID_ING_VALID) != 0;
    slot_valid[1] = lcr_tb_model_scalar(model, ID_AGC_VALID) != 0;
    slot_valid[2] = lcr_tb_model_scalar(model, ID_ROT_VALID) != 0;
    gather();
    for (int id = 0; id < SCALARS; id++) begin
      logic [31:0] seen = observed[id];

      // block index of an invalid slot is not specified beyond reset
      if ((id == ID_ING_BLK_LO || id == ID_ING_BLK_HI) && !slot_valid[0]) continue;
      if ((id == ID_AGC_BLK_LO || id == ID_AGC_BLK_HI) && !slot_valid[1]) continue;
      if ((id == ID_ROT_BLK_LO || id == ID_ROT_BLK_HI) && !slot_valid[2]) continue;

      expected = low_bits(lcr_tb_model_scalar(model, id), width[id]);
      seen = width[id] >= 32 ? seen : seen & ((32'h1 << width[id]) - 1);
      if (seen !== expected) begin
        differ(name[id], $sformatf("0x%0h", expected), $sformatf("0x%0h", seen));
        count++;
      end
    end
    return count;
  endfunction

  function automatic int compare_slot(int stage, string signal, logic [SMP_W-1:0] seen);
    bit [SMP_W-1:0] expected;
    int lane_w = stage == 0 ? 16 : 20;
    logic [19:0] lane_seen;
    bit [19:0] lane_expected;

    lcr_tb_model_slot(model, stage, expected);
    for (int k = 0; k < LANES; k++) begin
      lane_seen = lane_w == 16 ? 20'(seen[k*16+:16]) : seen[k*20+:20];
      lane_expected = lane_w == 16 ? 20'(expected[k*16+:16]) : expected[k*20+:20];
      if (lane_seen !== lane_expected) begin
        differ($sformatf("%s lane %0d", signal, k), $sformatf("0x%0h", lane_expected),
               $sformatf("0x%0h", lane_seen));
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int compare_ports();
    int count = 0;
    int tvalid, prdata_x, pready_x, pslverr_x, irq_x;
    bit [OUT_W-1:0] tdata_x;
    bit [USER_W-1:0] tuser_x;
    bit [KEEP_W-1:0] tkeep_x;

    lcr_tb_model_outputs(model, tvalid, tdata_x, tuser_x, tkeep_x, prdata_x, pready_x,
                         pslverr_x, irq_x);
    if (m_axis_tvalid !== 1'(tvalid)) begin
      differ("m_axis_tvalid", $sformatf("%0d", tvalid), $sformatf("%b", m_axis_tvalid));
      count++;
    end
    if (m_axis_tkeep !== tkeep_x) begin
      differ("m_axis_tkeep", $sformatf("0x%0h", tkeep_x), $sformatf("0x%0h", m_axis_tkeep));
      count++;
    end
    if (tvalid != 0) begin
      for (int h = 0; h < 2; h++) begin
        if (m_axis_tdata[h*5*LANES+:5*LANES] !== tdata_x[h*5*LANES+:5*LANES]) begin
          differ($sformatf("m_axis_tdata beat %0d", h),
                 $sformatf("0x%0h", tdata_x[h*5*LANES+:5*LANES]),
                 $sformatf("0x%0h", m_axis_tdata[h*5*LANES+:5*LANES]));
          count++;
        end
        if (m_axis_tuser[h*(LANES+8)+:LANES+8] !== tuser_x[h*(LANES+8)+:LANES+8]) begin
          differ($sformatf("m_axis_tuser beat %0d", h),
                 $sformatf("0x%0h", tuser_x[h*(LANES+8)+:LANES+8]),
                 $sformatf("0x%0h", m_axis_tuser[h*(LANES+8)+:LANES+8]));
          count++;
        end
      end
    end

    // pready is defined in the access phase only, and prdata and pslverr are 0 outside the
    // access phase of a read; nothing is said of prdata and pslverr in reset
    if (psel === 1'b1 && penable === 1'b1 && pready !== 1'(pready_x)) begin
      differ("pready", $sformatf("%0d", pready_x), $sformatf("%b", pready));
      count++;
    end
    if (in_reset) return count;
    if (pslverr !== 1'(pslverr_x)) begin
      differ("pslverr", $sformatf("%0d", pslverr_x), $sformatf("%b", pslverr));
      count++;
    end
    if (prdata !== 32'(prdata_x)) begin
      differ($sformatf("prdata (0x%03h)", paddr), $sformatf("0x%08h", prdata_x),
             $sformatf("0x%08h", prdata));
      count++;
    end
    if (irq !== 1'(irq_x)) begin
      differ("irq", $sformatf("%0d", irq_x), $sformatf("%b", irq));
      count++;
    end
    return count;
  endfunction

  // Control outputs must be known from the first clock after reset release, also where
  // the model has no value for them (pready outside the access phase, pslverr and irq in
  // the first clocks).
  function automatic int unknown_controls();
    if (rst_n !== 1'b1 || !$isunknown({m_axis_tvalid, m_axis_tkeep, pready, pslverr, irq}))
      return 0;
    differ("control outputs", "known",
           $sformatf("tvalid %b tkeep %b pready %b pslverr %b irq %b", m_axis_tvalid,
                     m_axis_tkeep, pready, pslverr, irq));
    return 1;
  endfunction

  always @(posedge clk) begin
    int count;

    if (enabled) begin
      lcr_tb_model_clock(model);
      #(SAMPLE_DELAY);

      lcr_tb_model_sample(model, int'(rst_n === 1'b1), int'(s_axis_tvalid === 1'b1),
                          s_axis_tdata, int'(m_axis_tready === 1'b1), int'(psel === 1'b1),
                          int'(penable === 1'b1), int'(pwrite === 1'b1), int'(paddr),
                          int'(pwdata), int'(pstrb), int'(pprot), int'(pps === 1'b1));
      count = compare_ports() + unknown_controls();
`ifndef LCR_TB_NETLIST
      count += compare_scalars() + compare_units();
      if (lcr_tb_model_scalar(model, ID_ING_VALID) != 0)
        count += compare_slot(0, "ing_data_s1", SMP_W'(lcr_tb.dut.ing_data_s1));
      if (lcr_tb_model_scalar(model, ID_AGC_VALID) != 0)
        count += compare_slot(1, "agc_data_s3", lcr_tb.dut.agc_data_s3);
      if (lcr_tb_model_scalar(model, ID_ROT_VALID) != 0)
        count += compare_slot(2, "rot_data_s5", lcr_tb.dut.rot_data_s5);
`endif
      compared++;
`ifdef LCR_TB_NETLIST
      if (rst_n !== 1'b1) first_beat_cycle = -1;
      else if (first_beat_cycle < 0 && m_axis_tvalid === 1'b1) begin
        first_beat_cycle = cycle;
        $display("first output beat after reset at cycle %0d, %s the model", cycle,
                 count == 0 ? "equal to" : "differing from");
      end
`endif

      if (count > 0 && fail_cycle < 0) fail_cycle = cycle;
      if (fail_cycle >= 0 && cycle >= fail_cycle + longint'(CONTEXT_CYCLES)) begin
        $display("FAIL %s: DUT differs from the model from cycle %0d", lcr_tb.test_name,
                 fail_cycle);
        $fatal(1, "model comparison failed at cycle %0d", fail_cycle);
      end
    end
  end

endmodule
