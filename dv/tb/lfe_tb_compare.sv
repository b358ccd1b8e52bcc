// Cycle-by-cycle comparison of the DUT with the bit-exact model
module lfe_tb_compare
  import lfe_tb_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             s_axis_tvalid,
    input logic [ IN_W-1:0] s_axis_tdata,
    input logic             m_axis_x_tvalid,
    input logic [OUT_W-1:0] m_axis_x_tdata,
    input logic             m_axis_y_tvalid,
    input logic [OUT_W-1:0] m_axis_y_tdata,
    input logic [      6:0] phase_code,
    input logic             psel,
    input logic             penable,
    input logic             pwrite,
    input logic [     11:0] paddr,
    input logic [     31:0] pwdata,
    input logic [      3:0] pstrb,
    input logic [      2:0] pprot,
    input logic [     31:0] prdata,
    input logic             pready,
    input logic             pslverr,
    input logic             irq
);

`include "lfe_fx_dpi.svh"

  localparam int CONTEXT_CYCLES = 4;
  localparam int MISMATCH_LIMIT = 24;
  localparam int VEC_W = 2048;

  bit enabled = 1'b1;
  chandle model;
  longint fail_cycle = -1;
  longint compared;
  int mismatches;

  string obs_name[LFE_FX_OBS_COUNT];
  int obs_width[LFE_FX_OBS_COUNT];

  initial begin
    if ($test$plusargs("NOMODEL")) enabled = 1'b0;
    if (enabled) begin
      if (lfe_fx_dpi_obs_count() != int'(LFE_FX_OBS_COUNT))
        $fatal(1, "model observes %0d signals, the testbench knows %0d", lfe_fx_dpi_obs_count(),
               LFE_FX_OBS_COUNT);
      model = lfe_fx_dpi_new(LANES);
      if (model == null) $fatal(1, "model cannot be built for %0d lanes", LANES);
      for (int id = 0; id < int'(LFE_FX_OBS_COUNT); id++) begin
        obs_name[id] = lfe_fx_dpi_obs_name(id);
        obs_width[id] = lfe_fx_dpi_obs_width(model, id);
      end
    end
  end

  // the DUT's value of a model scalar, by hierarchical reference into the units
  function automatic logic [31:0] dut_scalar(int id);
    case (id)
      LFE_FX_ING_VALID_S2: return 32'(lfe_tb.dut.u_ingress.ing_valid_s2);
      LFE_FX_ING_PREV_VALID_S2: return 32'(lfe_tb.dut.u_ingress.ing_prev_valid_s2);
      LFE_FX_ING_TOUCH_S2: return 32'(lfe_tb.dut.u_ingress.ing_touch_s2);
      LFE_FX_ING_COMMIT_S2: return 32'(lfe_tb.dut.u_ingress.ing_commit_s2);
      LFE_FX_ING_RUNNING: return 32'(lfe_tb.dut.u_ingress.ing_running);
      LFE_FX_ING_MISSING: return 32'(lfe_tb.dut.u_ingress.ing_missing);
      LFE_FX_ING_CLIP_COUNT: return 32'(lfe_tb.dut.u_ingress.ing_clip_count);
      LFE_FX_ING_DC: return 32'(lfe_tb.dut.u_ingress.ing_dc);
      LFE_FX_LVL_SETTLED: return 32'(lfe_tb.dut.u_level.lvl_settled);
      LFE_FX_LVL_FADE: return 32'(lfe_tb.dut.u_level.lvl_fade);
      LFE_FX_LVL_LOG: return 32'(lfe_tb.dut.u_level.lvl_log);
      LFE_FX_LVL_NORM_MANT: return 32'(lfe_tb.dut.u_level.lvl_norm_mant);
      LFE_FX_LVL_NORM_EXP: return 32'(lfe_tb.dut.u_level.lvl_norm_exp);
      LFE_FX_LVL_TAP0: return 32'(lfe_tb.dut.u_level.lvl_tap0);
      LFE_FX_LVL_Y_GT_X: return 32'(lfe_tb.dut.u_level.lvl_y_gt_x);
      LFE_FX_LVL_POW_VALID_S5: return 32'(lfe_tb.dut.u_level.lvl_pow_valid_s5);
      LFE_FX_LVL_POW_ON_S5: return 32'(lfe_tb.dut.u_level.lvl_pow_on_s5);
      LFE_FX_LVL_POW_MID_S5: return 32'(lfe_tb.dut.u_level.lvl_pow_mid_s5);
      LFE_FX_TIM_CODE: return 32'(lfe_tb.dut.u_timing.tim_code);
      LFE_FX_TIM_NU: return 32'(lfe_tb.dut.u_timing.tim_nu);
      LFE_FX_TIM_LOCKED: return 32'(lfe_tb.dut.u_timing.tim_locked);
      LFE_FX_TIM_GEAR_TRK: return 32'(lfe_tb.dut.u_timing.tim_gear_trk);
      LFE_FX_TIM_LOCK_GAINED: return 32'(lfe_tb.dut.u_timing.tim_lock_gained);
      LFE_FX_TIM_LOCK_LOST: return 32'(lfe_tb.dut.u_timing.tim_lock_lost);
      LFE_FX_SEQ_STATE: return 32'(lfe_tb.dut.u_timing.seq_state);
      LFE_FX_SEQ_HOLD: return 32'(lfe_tb.dut.u_timing.seq_hold);
      LFE_FX_SEQ_STALE: return 32'(lfe_tb.dut.u_timing.seq_stale);
      LFE_FX_SEQ_TAP_INIT: return 32'(lfe_tb.dut.u_timing.seq_tap_init);
      LFE_FX_SEQ_CMA_RUN: return 32'(lfe_tb.dut.u_timing.seq_cma_run);
      LFE_FX_SEQ_GATE_CLEAR: return 32'(lfe_tb.dut.u_timing.seq_gate_clear);
      LFE_FX_SEQ_FADE_START: return 32'(lfe_tb.dut.u_timing.seq_fade_start);
      LFE_FX_SEQ_FADE_END: return 32'(lfe_tb.dut.u_timing.seq_fade_end);
      LFE_FX_SEQ_HOLD_LIMIT: return 32'(lfe_tb.dut.u_timing.seq_hold_limit);
      LFE_FX_POL_VALID_S5: return 32'(lfe_tb.dut.u_pol.pol_valid_s5);
      LFE_FX_POL_PREV_VALID_S5: return 32'(lfe_tb.dut.u_pol.pol_prev_valid_s5);
      LFE_FX_POL_TOUCH_S5: return 32'(lfe_tb.dut.u_pol.pol_touch_s5);
      LFE_FX_POL_SAT_X: return 32'(lfe_tb.dut.u_pol.pol_sat_x);
      LFE_FX_POL_SAT_Y: return 32'(lfe_tb.dut.u_pol.pol_sat_y);
      LFE_FX_CMA_TAP_A: return 32'(lfe_tb.dut.u_cma.cma_taps[0*LFE_CTAP_W+:LFE_CTAP_W]);
      LFE_FX_CMA_TAP_B: return 32'(lfe_tb.dut.u_cma.cma_taps[1*LFE_CTAP_W+:LFE_CTAP_W]);
      LFE_FX_CMA_TAP_C: return 32'(lfe_tb.dut.u_cma.cma_taps[2*LFE_CTAP_W+:LFE_CTAP_W]);
      LFE_FX_CMA_TAP_D: return 32'(lfe_tb.dut.u_cma.cma_taps[3*LFE_CTAP_W+:LFE_CTAP_W]);
      LFE_FX_CMA_MODE: return 32'(lfe_tb.dut.u_cma.cma_mode);
      LFE_FX_CMA_CONVERGED: return 32'(lfe_tb.dut.u_cma.cma_converged);
      LFE_FX_CMA_CONVERGED_RISE: return 32'(lfe_tb.dut.u_cma.cma_converged_rise);
      LFE_FX_CMA_GATE_OPEN: return 32'(lfe_tb.dut.u_cma.cma_gate_open);
      LFE_FX_CMA_SINGULAR: return 32'(lfe_tb.dut.u_cma.cma_singular);
      LFE_FX_CSR_ENABLE: return 32'(lfe_tb.dut.u_csr.csr_enable);
      LFE_FX_CSR_COMMIT_REQ: return 32'(lfe_tb.dut.u_csr.csr_commit_req);
      LFE_FX_CSR_REACQUIRE: return 32'(lfe_tb.dut.u_csr.csr_reacquire);
      LFE_FX_CSR_MODE_CFG: return lfe_tb.dut.u_csr.csr_mode_cfg;
      LFE_FX_CSR_TKP_ACQ: return lfe_tb.dut.u_csr.csr_tkp_acq;
      LFE_FX_CSR_TKI_ACQ: return lfe_tb.dut.u_csr.csr_tki_acq;
      LFE_FX_CSR_TKP_TRK: return lfe_tb.dut.u_csr.csr_tkp_trk;
      LFE_FX_CSR_TKI_TRK: return lfe_tb.dut.u_csr.csr_tki_trk;
      LFE_FX_CSR_TLOCK_CFG: return lfe_tb.dut.u_csr.csr_tlock_cfg;
      LFE_FX_CSR_TDWELL: return lfe_tb.dut.u_csr.csr_tdwell;
      LFE_FX_CSR_LEVEL_CFG: return lfe_tb.dut.u_csr.csr_level_cfg;
      LFE_FX_CSR_FADE_CFG: return lfe_tb.dut.u_csr.csr_fade_cfg;
      LFE_FX_CSR_HOLD_CFG: return lfe_tb.dut.u_csr.csr_hold_cfg;
      LFE_FX_CSR_DESKEW: return lfe_tb.dut.u_csr.csr_deskew;
      LFE_FX_CSR_DC_CFG: return lfe_tb.dut.u_csr.csr_dc_cfg;
      LFE_FX_CSR_CMA_CFG: return lfe_tb.dut.u_csr.csr_cma_cfg;
      LFE_FX_CSR_CONV_CFG: return lfe_tb.dut.u_csr.csr_conv_cfg;
      LFE_FX_CSR_SING_CFG: return lfe_tb.dut.u_csr.csr_sing_cfg;
      LFE_FX_CSR_TAP_A: return 32'(lfe_tb.dut.u_csr.csr_taps[0*LFE_CTAP_W+:LFE_CTAP_W]);
      LFE_FX_CSR_TAP_B: return 32'(lfe_tb.dut.u_csr.csr_taps[1*LFE_CTAP_W+:LFE_CTAP_W]);
      LFE_FX_CSR_TAP_C: return 32'(lfe_tb.dut.u_csr.csr_taps[2*LFE_CTAP_W+:LFE_CTAP_W]);
      LFE_FX_CSR_TAP_D: return 32'(lfe_tb.dut.u_csr.csr_taps[3*LFE_CTAP_W+:LFE_CTAP_W]);
      default: return '0;
    endcase
  endfunction

  function automatic bit [VEC_W-1:0] dut_vector(int id);
    case (id)
      LFE_FX_VEC_ING_SMP_S2: return VEC_W'(lfe_tb.dut.u_ingress.ing_smp_s2);
      LFE_FX_VEC_POL_ZX_S5: return VEC_W'(lfe_tb.dut.u_pol.pol_zx_s5);
      default: return VEC_W'(lfe_tb.dut.u_pol.pol_zy_s5);
    endcase
  endfunction

  function automatic void differ(string signal, string expected, string seen);
    mismatches++;
    if (mismatches <= MISMATCH_LIMIT)
      $display("MISMATCH cycle %0d %s expected %s observed %s", cycle, signal, expected, seen);
  endfunction

  function automatic logic [31:0] low_bits(logic [31:0] value, int bits);
    return bits >= 32 ? value : value & ((32'h1 << bits) - 1);
  endfunction

  // value of a unit signal in the model in this cycle, for the tests; -1 with the model off
  function automatic longint model_scalar(int id);
    if (!enabled) return -1;
    return longint'(unsigned'(lfe_fx_dpi_obs(model, id)));
  endfunction

  // Slots carry no data when invalid, so the block power sums and the sample vectors
  // are compared only for the slots that the model has valid.
  function automatic int compare_units();
    int count = 0;
    bit pow_valid = lfe_fx_dpi_obs(model, LFE_FX_LVL_POW_VALID_S5) != 0;

    for (int id = 1; id < int'(LFE_FX_OBS_COUNT); id++) begin
      logic [31:0] seen, expected;
      if (!pow_valid && (id == LFE_FX_LVL_POW_ON_S5 || id == LFE_FX_LVL_POW_MID_S5)) continue;
      expected = low_bits(lfe_fx_dpi_obs(model, id), obs_width[id]);
      seen = low_bits(dut_scalar(id), obs_width[id]);
      if (seen !== expected) begin
        differ(obs_name[id], $sformatf("0x%0h", expected), $sformatf("0x%0h", seen));
        count++;
      end
    end

    if (lfe_fx_dpi_obs(model, LFE_FX_ING_VALID_S2) != 0)
      count += compare_vector(LFE_FX_VEC_ING_SMP_S2, "ing_smp_s2", 8);
    if (lfe_fx_dpi_obs(model, LFE_FX_POL_VALID_S5) != 0) begin
      count += compare_vector(LFE_FX_VEC_POL_ZX_S5, "pol_zx_s5", 16);
      count += compare_vector(LFE_FX_VEC_POL_ZY_S5, "pol_zy_s5", 16);
    end
    return count;
  endfunction

  // the first differing element is named, sample m or lane k
  function automatic int compare_vector(int id, string signal, int element_w);
    bit [VEC_W-1:0] expected;
    logic [VEC_W-1:0] seen = dut_vector(id);
    int width = lfe_fx_dpi_obs_vector(model, id, expected);

    for (int e = 0; e < width / element_w; e++) begin
      if (seen[e*element_w+:16] !== expected[e*element_w+:16] && element_w == 16 ||
          seen[e*element_w+:8] !== expected[e*element_w+:8] && element_w == 8) begin
        differ(element_w == 8 ? $sformatf("%s converter %0d sample %0d", signal,
                                          e / (2 * LANES), e % (2 * LANES))
                              : $sformatf("%s lane %0d", signal, e),
               $sformatf("0x%0h", element_w == 8 ? expected[e*8+:8] : expected[e*16+:16]),
               $sformatf("0x%0h", element_w == 8 ? seen[e*8+:8] : seen[e*16+:16]));
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int compare_stream(string port, logic valid, logic [OUT_W-1:0] data,
                                        int valid_x, bit [511:0] data_x);
    if (valid !== 1'(valid_x)) begin
      differ($sformatf("%s_tvalid", port), $sformatf("%0d", valid_x), $sformatf("%b", valid));
      return 1;
    end
    if (valid_x != 0 && data !== data_x[OUT_W-1:0]) begin
      for (int k = 0; k < LANES; k++)
        if (data[16*k+:16] !== data_x[16*k+:16]) begin
          differ($sformatf("%s_tdata lane %0d", port, k), $sformatf("0x%04h", data_x[16*k+:16]),
                 $sformatf("0x%04h", data[16*k+:16]));
          break;
        end
      return 1;
    end
    return 0;
  endfunction

  // pready is compared in every cycle, prdata and pslverr from the end of reset on, when
  // the register block answers in every cycle
  function automatic int compare_ports();
    int count = 0;
    int x_valid, y_valid, code_x, prdata_x, pready_x, pslverr_x, irq_x;
    bit [511:0] x_data, y_data;

    lfe_fx_dpi_eval(model, x_valid, x_data, y_valid, y_data, code_x, prdata_x, pready_x,
                    pslverr_x, irq_x);
    count += compare_stream("m_axis_x", m_axis_x_tvalid, m_axis_x_tdata, x_valid, x_data);
    count += compare_stream("m_axis_y", m_axis_y_tvalid, m_axis_y_tdata, y_valid, y_data);
    if (phase_code !== 7'(code_x)) begin
      differ("phase_code", $sformatf("%0d", code_x), $sformatf("%0d", phase_code));
      count++;
    end
    if (pready !== 1'(pready_x)) begin
      differ("pready", $sformatf("%0d", pready_x), $sformatf("%b", pready));
      count++;
    end
    if (irq !== 1'(irq_x)) begin
      differ("irq", $sformatf("%0d", irq_x), $sformatf("%b", irq));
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
    return count;
  endfunction

  // The model takes its edge with the inputs of the cycle that ends there, then the
  // inputs of the new cycle once the drivers have set them.
  always @(posedge clk) begin
    int count;
    if (enabled) begin
      lfe_fx_dpi_clock(model);
      #(SAMPLE_DELAY);
      lfe_fx_dpi_set_inputs(model, int'(rst_n === 1'b1), int'(s_axis_tvalid === 1'b1),
                            2048'(s_axis_tdata), int'(psel === 1'b1), int'(penable === 1'b1),
                            int'(pwrite === 1'b1), int'(paddr), int'(pwdata), int'(pstrb),
                            int'(pprot));
      count = compare_ports();
      if (rst_n === 1'b1) count += compare_units();
      compared++;
      if (count > 0 && fail_cycle < 0) fail_cycle = cycle;
      if (fail_cycle >= 0 && cycle >= fail_cycle + longint'(CONTEXT_CYCLES)) begin
        $display("FAIL %s: DUT differs from the model from cycle %0d, %0d mismatches",
                 lfe_tb.test_name, fail_cycle, mismatches);
        $fatal(1, "model comparison failed at cycle %0d", fail_cycle);
      end
    end
  end

  // asynchronous reset reaches the model at once
  always @(negedge rst_n) begin
    if (enabled)
      lfe_fx_dpi_set_inputs(model, 0, int'(s_axis_tvalid === 1'b1), 2048'(s_axis_tdata),
                            int'(psel === 1'b1), int'(penable === 1'b1), int'(pwrite === 1'b1),
                            int'(paddr), int'(pwdata), int'(pstrb), int'(pprot));
  end

endmodule
