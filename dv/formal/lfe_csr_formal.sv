// Formal harness for lfe_csr: APB handshake, commit window, commands, shadows and tap
// shadows, interrupts, counters and snapshots, against a register model of its own

module lfe_csr_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [ 2:0] pprot,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,

    input logic        ing_running,
    input logic        ing_missing,
    input logic [15:0] ing_clip_count,
    input logic [31:0] ing_dc,
    input logic        lvl_settled,
    input logic        lvl_fade,
    input logic [11:0] lvl_log,
    input logic [ 6:0] tim_code,
    input logic [31:0] tim_nu,
    input logic        tim_locked,
    input logic        tim_gear_trk,
    input logic        tim_lock_gained,
    input logic        tim_lock_lost,
    input logic [ 2:0] seq_state,
    input logic        seq_stale,
    input logic        seq_fade_start,
    input logic        seq_fade_end,
    input logic        seq_hold_limit,
    input logic        pol_valid_s5,
    input logic [ 3:0] pol_sat_x,
    input logic [ 3:0] pol_sat_y,
    input logic [95:0] cma_taps,
    input logic [ 1:0] cma_mode,
    input logic        cma_converged,
    input logic        cma_converged_rise,
    input logic        cma_gate_open,
    input logic        cma_singular
);

  // reset values come from the register map
  /* verilator lint_off UNUSEDPARAM */
  `include "lfe_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // four lanes, so the clip and saturation counts are 4 bits
  localparam int LANES = 4;
  localparam int COMMIT_CLOCKS = 8;
  localparam int CONFIG_NUM = 15;
  localparam int CNT_NUM = 10;

  localparam logic [31:0] CONFIG_MASK[CONFIG_NUM] = '{
      32'h0000_0337,
      32'h001F_0FFF,
      32'h001F_0FFF,
      32'h001F_0FFF,
      32'h001F_0FFF,
      32'h00FF_FF0F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'h0000_7777,
      32'h0000_010F,
      32'h000F_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_00FF
  };
  localparam logic [31:0] CONFIG_RESET[CONFIG_NUM] = '{
      LFE_RST_MODE_CFG,
      LFE_RST_TKP_ACQ,
      LFE_RST_TKI_ACQ,
      LFE_RST_TKP_TRK,
      LFE_RST_TKI_TRK,
      LFE_RST_TLOCK_CFG,
      LFE_RST_TDWELL,
      LFE_RST_LEVEL_CFG,
      LFE_RST_FADE_CFG,
      LFE_RST_HOLD_CFG,
      LFE_RST_DESKEW,
      LFE_RST_DC_CFG,
      LFE_RST_CMA_CFG,
      LFE_RST_CONV_CFG,
      LFE_RST_SING_CFG
  };

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  logic        csr_enable;
  logic        csr_commit_req;
  logic        csr_reacquire;
  logic [31:0] csr_config     [CONFIG_NUM];
  logic [95:0] csr_taps;

  lfe_csr #(
      .LANES(LANES)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pprot             (pprot),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .csr_enable        (csr_enable),
      .csr_commit_req    (csr_commit_req),
      .csr_reacquire     (csr_reacquire),
      .csr_mode_cfg      (csr_config[0]),
      .csr_tkp_acq       (csr_config[1]),
      .csr_tki_acq       (csr_config[2]),
      .csr_tkp_trk       (csr_config[3]),
      .csr_tki_trk       (csr_config[4]),
      .csr_tlock_cfg     (csr_config[5]),
      .csr_tdwell        (csr_config[6]),
      .csr_level_cfg     (csr_config[7]),
      .csr_fade_cfg      (csr_config[8]),
      .csr_hold_cfg      (csr_config[9]),
      .csr_deskew        (csr_config[10]),
      .csr_dc_cfg        (csr_config[11]),
      .csr_cma_cfg       (csr_config[12]),
      .csr_conv_cfg      (csr_config[13]),
      .csr_sing_cfg      (csr_config[14]),
      .csr_taps          (csr_taps),
      .ing_running       (ing_running),
      .ing_missing       (ing_missing),
      .ing_clip_count    (ing_clip_count),
      .ing_dc            (ing_dc),
      .lvl_settled       (lvl_settled),
      .lvl_fade          (lvl_fade),
      .lvl_log           (lvl_log),
      .tim_code          (tim_code),
      .tim_nu            (tim_nu),
      .tim_locked        (tim_locked),
      .tim_gear_trk      (tim_gear_trk),
      .tim_lock_gained   (tim_lock_gained),
      .tim_lock_lost     (tim_lock_lost),
      .seq_state         (seq_state),
      .seq_stale         (seq_stale),
      .seq_fade_start    (seq_fade_start),
      .seq_fade_end      (seq_fade_end),
      .seq_hold_limit    (seq_hold_limit),
      .pol_valid_s5      (pol_valid_s5),
      .pol_sat_x         (pol_sat_x),
      .pol_sat_y         (pol_sat_y),
      .cma_taps          (cma_taps),
      .cma_mode          (cma_mode),
      .cma_converged     (cma_converged),
      .cma_converged_rise(cma_converged_rise),
      .cma_gate_open     (cma_gate_open),
      .cma_singular      (cma_singular)
  );

  // address decode
  wire [11:0] word = {paddr[11:2], 2'b00};
  wire is_ctrl = word == 12'h004;
  wire is_cmd = word == 12'h008;
  wire is_status = word == 12'h00C;
  wire is_int_status = word == 12'h010;
  wire is_int_enable = word == 12'h014;
  wire is_config = word >= 12'h020 && word <= 12'h058;
  wire is_tap = word >= 12'h060 && word <= 12'h06C;
  wire is_counter = word >= 12'h0C0 && word <= 12'h0E4;
  wire is_snap = word >= 12'h100 && word <= 12'h114;
  wire is_obs = word >= 12'h120 && word <= 12'h128;
  wire is_read_only = word == 12'h000 || is_status || is_counter || is_snap || is_obs;
  wire is_mapped = is_read_only || is_ctrl || is_cmd || is_int_status || is_int_enable ||
                   is_config || is_tap;
  wire [3:0] config_index = 4'((word - 12'h020) >> 2);
  wire [1:0] tap_index = 2'((word - 12'h060) >> 2);
  wire [3:0] counter_index = 4'((word - 12'h0C0) >> 2);

  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] written = pwdata & byte_mask;

  wire access = psel && penable;
  wire read_access = access && !pwrite;
  wire done = access && pready;
  wire write_done = done && pwrite;
  wire cmd_done = write_done && is_cmd;

  // register model
  logic [3:0] busy_left;
  logic [3:0] wait_states;
  logic commit_req_ref;
  logic reacquire_ref;
  logic enable_ref;
  logic [31:0] config_ref[CONFIG_NUM];
  logic [23:0] tap_ref[4];
  logic [23:0] snap_tap_ref[4];
  logic [6:0] snap_code_ref;
  logic [31:0] snap_nu_ref;
  logic [8:0] int_status_ref;
  logic [8:0] int_enable_ref;
  logic [31:0] count_ref[CNT_NUM];

  wire busy = busy_left != 0;
  wire held = access && pwrite && (is_config || is_tap || is_cmd) && busy;
  wire commit_done = busy_left == 1;
  wire frozen = config_ref[0][1:0] >= 2'd2;
  wire tap_error = pwrite && is_tap && !frozen;

  wire [8:0] int_event = {
    seq_hold_limit,
    commit_done,
    cma_converged_rise,
    cma_singular,
    ing_missing,
    seq_fade_end,
    seq_fade_start,
    tim_lock_lost,
    tim_lock_gained
  };

  logic [3:0] count_step[CNT_NUM];

  always_comb begin
    count_step[0] = {3'd0, ing_missing};
    count_step[1] = {3'd0, tim_lock_lost};
    count_step[2] = {3'd0, seq_fade_start};
    count_step[3] = {3'd0, cma_singular};
    for (int k = 0; k < 4; k++) count_step[4+k] = ing_clip_count[4*k+:4];
    count_step[8] = pol_valid_s5 ? pol_sat_x : 4'd0;
    count_step[9] = pol_valid_s5 ? pol_sat_y : 4'd0;
  end

  wire [31:0] status_word = {
    18'd0,
    seq_stale,
    ing_running,
    tim_gear_trk,
    cma_mode,
    busy,
    lvl_fade,
    lvl_settled,
    cma_gate_open,
    cma_converged,
    tim_locked,
    seq_state
  };

  function automatic logic [31:0] tap_word(logic [23:0] tap);
    return {4'd0, tap[23:12], 4'd0, tap[11:0]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_left <= '0;
      wait_states <= '0;
      commit_req_ref <= 1'b0;
      reacquire_ref <= 1'b0;
      enable_ref <= 1'b0;
      for (int k = 0; k < CONFIG_NUM; k++) config_ref[k] <= CONFIG_RESET[k] & CONFIG_MASK[k];
      for (int k = 0; k < 4; k++) begin
        tap_ref[k] <= '0;
        snap_tap_ref[k] <= '0;
      end
      snap_code_ref <= '0;
      snap_nu_ref <= '0;
      int_status_ref <= '0;
      int_enable_ref <= '0;
      for (int k = 0; k < CNT_NUM; k++) count_ref[k] <= '0;
    end else begin
      if (cmd_done && written[0]) busy_left <= 4'(COMMIT_CLOCKS);
      else if (busy) busy_left <= busy_left - 1'b1;
      wait_states <= access && !pready ? wait_states + 1'b1 : '0;
      commit_req_ref <= cmd_done && written[0];
      reacquire_ref <= cmd_done && written[1];
      if (write_done && is_ctrl && pstrb[0]) enable_ref <= pwdata[0];

      if (write_done && is_config)
        config_ref[config_index] <= ((config_ref[config_index] & ~byte_mask) | written) &
            CONFIG_MASK[config_index];

      for (int k = 0; k < 4; k++) begin
        if (!frozen) tap_ref[k] <= cma_taps[24*k+:24];
        else if (write_done && is_tap && tap_index == 2'(k)) begin
          tap_ref[k][11:0]  <= (tap_ref[k][11:0] & ~byte_mask[11:0]) | written[11:0];
          tap_ref[k][23:12] <= (tap_ref[k][23:12] & ~byte_mask[27:16]) | written[27:16];
        end
      end

      if (cmd_done && written[3]) begin
        for (int k = 0; k < 4; k++) snap_tap_ref[k] <= cma_taps[24*k+:24];
        snap_code_ref <= tim_code;
        snap_nu_ref   <= tim_nu;
      end

      int_status_ref <= int_event |
          (int_status_ref & ~(write_done && is_int_status ? written[8:0] : 9'd0));
      if (write_done && is_int_enable)
        int_enable_ref <= (int_enable_ref & ~byte_mask[8:0]) | written[8:0];

      for (int k = 0; k < CNT_NUM; k++) begin
        if (cmd_done && written[2]) count_ref[k] <= '0;
        else if ({1'b0, count_ref[k]} + count_step[k] > 33'hFFFF_FFFF) count_ref[k] <= '1;
        else count_ref[k] <= count_ref[k] + count_step[k];
      end
    end
  end

`ifdef FORMAL
  logic started = 1'b0;
  logic was_reset = 1'b1;
  logic last_setup = 1'b0;
  logic last_wait = 1'b0;
  logic last_write;
  logic [11:0] last_addr;
  logic [31:0] last_data;
  logic [3:0] last_strb;
  logic [31:0] config_before[CONFIG_NUM];
  logic busy_before = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    was_reset <= !rst_n;
    last_setup <= rst_n && psel && !penable;
    last_wait <= rst_n && access && !pready;
    last_write <= pwrite;
    last_addr <= paddr;
    last_data <= pwdata;
    last_strb <= pstrb;
    busy_before <= rst_n && busy;
    for (int k = 0; k < CONFIG_NUM; k++) config_before[k] <= csr_config[k];
  end

  always @(posedge clk) begin
    // APB master
    if (!started) assume (!rst_n);
    if (!rst_n) assume (!psel);
    if (penable) assume (psel && (last_setup || last_wait));
    if (last_setup || last_wait) begin
      assume (psel && penable);
      assume (pwrite == last_write && paddr == last_addr);
      assume (pwdata == last_data && pstrb == last_strb);
    end

    // reset and the first cycle after it
    if (!rst_n) begin
      assert (!pready);
      assert (!irq);
    end
    if (rst_n && was_reset) assert (!pready);

    if (rst_n) begin
      // wait states only for held writes, and never more than the commit lasts
      if (access && !was_reset) assert (pready == !held);
      assert (wait_states <= COMMIT_CLOCKS);

      // commit: one request per accepted COMMIT, busy for exactly eight clocks
      assert (dut.commit_busy == busy);
      assert (!busy || dut.commit_count == 3'(COMMIT_CLOCKS - busy_left));
      assert (!dut.commit_busy || busy_left != 0);
      assert (csr_commit_req == commit_req_ref);
      assert (!(cmd_done && busy));
      assert (csr_reacquire == reacquire_ref);

      // shadows stay put while the marker travels
      if (busy_before) begin
        for (int k = 0; k < CONFIG_NUM; k++) assert (csr_config[k] == config_before[k]);
      end

      // errors
      assert (pslverr == (done && (!is_mapped || (pwrite && is_read_only) || tap_error)));
      if (!read_access) assert (prdata == 32'd0);
      if (read_access && !is_mapped) assert (prdata == 32'd0);
      if (read_access && is_cmd) assert (prdata == 32'd0);

      // registers written through the bus
      assert (csr_enable == enable_ref);
      for (int k = 0; k < CONFIG_NUM; k++) assert (csr_config[k] == config_ref[k]);
      for (int k = 0; k < 4; k++) assert (csr_taps[24*k+:24] == tap_ref[k]);
      if (read_access && is_ctrl) assert (prdata == {31'd0, enable_ref});
      if (read_access && is_config) assert (prdata == config_ref[config_index]);
      if (read_access && is_tap) assert (prdata == tap_word(tap_ref[tap_index]));

      // interrupts, a new event winning over W1C
      assert (dut.int_status == int_status_ref);
      assert (dut.int_enable == int_enable_ref);
      assert (irq == |(int_status_ref & int_enable_ref));
      if (read_access && is_int_status) assert (prdata == {23'd0, int_status_ref});
      if (read_access && is_int_enable) assert (prdata == {23'd0, int_enable_ref});

      // counters saturate, and CNT_CLEAR wins over an increment
      for (int k = 0; k < CNT_NUM; k++) assert (dut.count[32*k+:32] == count_ref[k]);
      if (read_access && is_counter) assert (prdata == count_ref[counter_index]);

      // status, snapshots and observation
      for (int k = 0; k < 4; k++) assert (dut.snap_taps[24*k+:24] == snap_tap_ref[k]);
      assert (dut.snap_code == snap_code_ref);
      assert (dut.snap_nu == snap_nu_ref);
      if (read_access && word == 12'h000) assert (prdata == LFE_ID_VALUE);
      if (read_access && is_status) assert (prdata == status_word);
      if (read_access && is_snap && word <= 12'h10C)
        assert (prdata == tap_word(snap_tap_ref[2'((word-12'h100)>>2)]));
      if (read_access && word == 12'h110) assert (prdata == {25'd0, snap_code_ref});
      if (read_access && word == 12'h114) assert (prdata == snap_nu_ref);
      if (read_access && word == 12'h120) assert (prdata == {20'd0, lvl_log});
      if (read_access && word == 12'h124) assert (prdata == ing_dc);
      if (read_access && word == 12'h128) assert (prdata == {25'd0, tim_code});
    end
  end
`endif

endmodule
