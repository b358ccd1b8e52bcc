// Formal harness for lcr_csr: APB handshake, commit window, commands, interrupts and counters

module lcr_csr_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [ 2:0] pprot,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,

    input logic [ 2:0] pll_state,
    input logic        dec_locked,
    input logic        pll_gear_trk,
    input logic        agc_settled,
    input logic        ing_running,
    input logic        dec_overflow,
    input logic        pll_hold,
    input logic        agc_fade,
    input logic        pll_stale,
    input logic        dop_full,
    input logic        dop_empty,
    input logic [ 3:0] dop_count,
    input logic        ing_missing,
    input logic        dec_drop,
    input logic        dec_slip,
    input logic        dec_slip_neg,
    input logic        dec_lock_gained,
    input logic        dec_lock_lost,
    input logic        agc_fade_start,
    input logic        agc_fade_end,
    input logic        dop_late,
    input logic        dop_applied,
    input logic [47:0] ing_blkcnt,
    input logic [47:0] ing_pps_capture,
    input logic        ing_pps_event,
    input logic [31:0] nco_freq,
    input logic [47:0] pll_nu,
    input logic [31:0] fll_f_fll,
    input logic [31:0] dop_f_eph,
    input logic [15:0] agc_gain,
    input logic [31:0] nco_phase
);

  localparam int COMMIT_CLOCKS = 8;
  localparam int CNT_NUM = 7;
  localparam int SHADOW_NUM = 6;
  localparam logic [9:0] INT_USED = 10'h3FF;

  // FADE_CFG, FADE_EXIT, HOLD_CFG, FLL_CFG, FLL_THRESH and FREQ_CLAMP from 0x054 on
  localparam logic [31:0] SHADOW_MASK[SHADOW_NUM] = '{
      32'h00FF_FFFF, 32'hFFFF_FFFF, 32'h00FF_FFFF, 32'h00FF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF
  };
  localparam logic [31:0] SHADOW_RESET[SHADOW_NUM] = '{
      32'h00F3_1555, 32'h0100_0010, 32'h0010_0000, 32'h0040_21EC, 32'h0015_5555, 32'h2155_5555
  };

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  logic        csr_commit_req;
  logic        csr_reacquire;
  logic        csr_ovf_clear;
  logic        csr_dq_push;
  logic        csr_dq_flush;
  logic [47:0] csr_dq_start;
  logic [31:0] csr_dq_freq;
  logic [31:0] csr_dq_rate;
  logic [ 7:0] csr_fade_depth;
  logic [ 7:0] csr_fade_hyst;
  logic [ 3:0] csr_fade_avg_sh;
  logic [ 3:0] csr_fade_ref_sh;
  logic [15:0] csr_fade_exit_n;
  logic [15:0] csr_grace;
  logic [23:0] csr_hold_limit;
  logic [ 3:0] csr_fll_win_first;
  logic [ 3:0] csr_fll_win;
  logic [ 3:0] csr_fll_gain_sh;
  logic [ 3:0] csr_fll_handoff_n;
  logic [ 7:0] csr_fll_gate;
  logic [31:0] csr_fll_thresh;
  logic [31:0] csr_freq_clamp;

  lcr_csr dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pprot(pprot),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .csr_enable(),
      .csr_commit_req(csr_commit_req),
      .csr_reacquire(csr_reacquire),
      .csr_ovf_clear(csr_ovf_clear),
      .csr_dq_push(csr_dq_push),
      .csr_dq_flush(csr_dq_flush),
      .csr_dq_start(csr_dq_start),
      .csr_dq_freq(csr_dq_freq),
      .csr_dq_rate(csr_dq_rate),
      .csr_det_linear(),
      .csr_fll_disable(),
      .csr_gear(),
      .csr_kp_acq_mant(),
      .csr_kp_acq_exp(),
      .csr_ki_acq_mant(),
      .csr_ki_acq_exp(),
      .csr_kp_trk_mant(),
      .csr_kp_trk_exp(),
      .csr_ki_trk_mant(),
      .csr_ki_trk_exp(),
      .csr_comp_m(),
      .csr_gear_dwell(),
      .csr_acq_timeout(),
      .csr_unlock_n(),
      .csr_agc_target(),
      .csr_agc_mu_acq(),
      .csr_agc_mu_trk(),
      .csr_agc_tol(),
      .csr_agc_settle_n(),
      .csr_lock_sh(),
      .csr_slip_sh(),
      .csr_lock_on(),
      .csr_lock_off(),
      .csr_soft_scale(),
      .csr_erase_thr(),
      .csr_fade_depth(csr_fade_depth),
      .csr_fade_hyst(csr_fade_hyst),
      .csr_fade_avg_sh(csr_fade_avg_sh),
      .csr_fade_ref_sh(csr_fade_ref_sh),
      .csr_fade_exit_n(csr_fade_exit_n),
      .csr_grace(csr_grace),
      .csr_hold_limit(csr_hold_limit),
      .csr_fll_win_first(csr_fll_win_first),
      .csr_fll_win(csr_fll_win),
      .csr_fll_gain_sh(csr_fll_gain_sh),
      .csr_fll_handoff_n(csr_fll_handoff_n),
      .csr_fll_gate(csr_fll_gate),
      .csr_fll_thresh(csr_fll_thresh),
      .csr_freq_clamp(csr_freq_clamp),
      .pll_state(pll_state),
      .dec_locked(dec_locked),
      .pll_gear_trk(pll_gear_trk),
      .agc_settled(agc_settled),
      .ing_running(ing_running),
      .dec_overflow(dec_overflow),
      .pll_hold(pll_hold),
      .agc_fade(agc_fade),
      .pll_stale(pll_stale),
      .dop_full(dop_full),
      .dop_empty(dop_empty),
      .dop_count(dop_count),
      .ing_missing(ing_missing),
      .dec_drop(dec_drop),
      .dec_slip(dec_slip),
      .dec_slip_neg(dec_slip_neg),
      .dec_lock_gained(dec_lock_gained),
      .dec_lock_lost(dec_lock_lost),
      .agc_fade_start(agc_fade_start),
      .agc_fade_end(agc_fade_end),
      .dop_late(dop_late),
      .dop_applied(dop_applied),
      .ing_blkcnt(ing_blkcnt),
      .ing_pps_capture(ing_pps_capture),
      .ing_pps_event(ing_pps_event),
      .nco_freq(nco_freq),
      .pll_nu(pll_nu),
      .fll_f_fll(fll_f_fll),
      .dop_f_eph(dop_f_eph),
      .agc_gain(agc_gain),
      .nco_phase(nco_phase)
  );

  // address decode
  wire [11:0] word = {paddr[11:2], 2'b00};
  wire is_cmd = word == 12'h008;
  wire is_status = word == 12'h00C;
  wire is_int_status = word == 12'h010;
  wire is_int_enable = word == 12'h014;
  wire is_shadow = word >= 12'h020 && word <= 12'h068;
  wire is_new_shadow = word >= 12'h054 && word <= 12'h068;
  wire is_staging = word >= 12'h080 && word <= 12'h08C;
  wire is_counter = word >= 12'h0C0 && word <= 12'h0D8;
  wire is_observed = word >= 12'h100 && word <= 12'h114;
  wire is_read_only = word == 12'h000 || is_status || is_counter ||
                      (word >= 12'h0E0 && word <= 12'h0EC) || is_observed;
  wire is_mapped = is_read_only || word == 12'h004 || is_cmd || is_int_status ||
                   is_int_enable || is_shadow || is_staging;
  wire [2:0] counter_index = 3'(word[4:2]);
  wire [2:0] shadow_index = 3'((word - 12'h054) >> 2);

  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] written = pwdata & byte_mask;

  wire access = psel && penable;
  wire read_access = access && !pwrite;
  wire done = access && pready;
  wire write_done = done && pwrite;
  wire cmd_done = write_done && is_cmd;

  // A push to a full queue cancels the whole CMD write, unless the write also flushes.
  wire refused = cmd_done && written[2] && !written[3] && dop_full;
  wire cmd_accept = cmd_done && !refused;

  // 48-bit snapshots, loaded by the completed read of the low half
  logic [15:0] blk_snapshot_ref;
  logic [15:0] pps_snapshot_ref;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_snapshot_ref <= 16'd0;
      pps_snapshot_ref <= 16'd0;
    end else begin
      if (done && !pwrite && word == 12'h0E0) blk_snapshot_ref <= ing_blkcnt[47:32];
      if (done && !pwrite && word == 12'h0E8) pps_snapshot_ref <= ing_pps_capture[47:32];
    end
  end

  // commit window
  logic [3:0] busy_left;
  wire busy = busy_left != 0;
  wire held = access && pwrite && (is_shadow || is_cmd) && busy;
  wire commit_done = busy_left == 1;
  logic commit_req_ref;
  logic reacquire_ref;
  logic ovf_clear_ref;
  logic push_ref;
  logic flush_ref;
  logic dq_error_ref;
  logic [3:0] wait_states;

  // registers written through the bus
  logic [31:0] shadow_ref[SHADOW_NUM];
  logic [47:0] start_ref;
  logic [31:0] freq_ref;
  logic [31:0] rate_ref;

  // interrupts and counters
  logic [9:0] int_status_ref;
  logic [9:0] int_enable_ref;
  logic [31:0] count_ref[CNT_NUM];

  wire [9:0] int_event = {dec_slip, commit_done, ing_pps_event, dop_late || refused, dec_drop,
                          ing_missing, agc_fade_end, agc_fade_start, dec_lock_lost,
                          dec_lock_gained};
  wire [CNT_NUM-1:0] count_event = {dop_late, agc_fade_start, dec_lock_lost,
                                    dec_slip && dec_slip_neg, dec_slip && !dec_slip_neg,
                                    dec_drop, ing_missing};
  wire count_clear = cmd_accept && written[6];

  wire [31:0] status_word = {13'd0, dq_error_ref, dop_count, dop_empty, dop_full, pll_stale,
                             agc_fade, pll_hold, dec_overflow, ing_running, busy, agc_settled,
                             pll_gear_trk, dec_locked, pll_state};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_left <= '0;
      commit_req_ref <= 1'b0;
      reacquire_ref <= 1'b0;
      ovf_clear_ref <= 1'b0;
      push_ref <= 1'b0;
      flush_ref <= 1'b0;
      dq_error_ref <= 1'b0;
      wait_states <= '0;
      int_status_ref <= '0;
      int_enable_ref <= '0;
      for (int k = 0; k < CNT_NUM; k++) count_ref[k] <= '0;
      for (int k = 0; k < SHADOW_NUM; k++) shadow_ref[k] <= SHADOW_RESET[k];
      start_ref <= '0;
      freq_ref <= '0;
      rate_ref <= '0;
    end else begin
      if (cmd_accept && written[0]) busy_left <= 4'(COMMIT_CLOCKS);
      else if (busy) busy_left <= busy_left - 1'b1;
      commit_req_ref <= cmd_accept && written[0];
      reacquire_ref <= cmd_accept && written[1];
      push_ref <= cmd_accept && written[2];
      flush_ref <= cmd_accept && written[3];
      ovf_clear_ref <= cmd_accept && written[4];
      if (refused) dq_error_ref <= 1'b1;
      else if (cmd_accept && written[5]) dq_error_ref <= 1'b0;
      wait_states <= access && !pready ? wait_states + 1'b1 : '0;

      int_status_ref <= int_event | (int_status_ref &
                        ~(write_done && is_int_status ? written[9:0] : 10'd0));
      if (write_done && is_int_enable)
        int_enable_ref <= ((int_enable_ref & ~byte_mask[9:0]) | written[9:0]) & INT_USED;

      for (int k = 0; k < CNT_NUM; k++) begin
        if (count_clear) count_ref[k] <= '0;
        else if (count_event[k] && count_ref[k] != '1) count_ref[k] <= count_ref[k] + 1'b1;
      end

      if (write_done && is_new_shadow)
        shadow_ref[shadow_index] <= ((shadow_ref[shadow_index] & ~byte_mask) | written) &
                                    SHADOW_MASK[shadow_index];
      if (write_done && word == 12'h080)
        start_ref[31:0] <= (start_ref[31:0] & ~byte_mask) | written;
      if (write_done && word == 12'h084)
        start_ref[47:32] <= (start_ref[47:32] & ~byte_mask[15:0]) | written[15:0];
      if (write_done && word == 12'h088) freq_ref <= (freq_ref & ~byte_mask) | written;
      if (write_done && word == 12'h08C) rate_ref <= (rate_ref & ~byte_mask) | written;
    end
  end

  wire [31:0] staging_read = word == 12'h080 ? start_ref[31:0] :
                             word == 12'h084 ? {16'd0, start_ref[47:32]} :
                             word == 12'h088 ? freq_ref : rate_ref;

`ifdef FORMAL
  logic started = 1'b0;
  logic was_reset = 1'b1;
  logic last_setup = 1'b0;
  logic last_wait = 1'b0;
  logic last_write;
  logic [11:0] last_addr;
  logic [31:0] last_data;
  logic [3:0] last_strb;

  always @(posedge clk) begin
    started <= 1'b1;
    was_reset <= !rst_n;
    last_setup <= rst_n && psel && !penable;
    last_wait <= rst_n && access && !pready;
    last_write <= pwrite;
    last_addr <= paddr;
    last_data <= pwdata;
    last_strb <= pstrb;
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

    // reset
    if (!rst_n) begin
      assert (!pready);
      assert (!irq);
    end
    if (rst_n && was_reset) assert (!pready);

    if (rst_n) begin
      // wait states only for writes held by a commit, at most eight of them
      if (access) assert (pready == !held);
      assert (wait_states <= COMMIT_CLOCKS);

      // commit: one request per accepted COMMIT, busy for exactly eight clocks
      assert (dut.csr_commit_busy == busy);
      assert (csr_commit_req == commit_req_ref);
      assert (!(cmd_done && busy));

      // command pulses
      assert (csr_reacquire == reacquire_ref);
      assert (csr_ovf_clear == ovf_clear_ref);
      assert (csr_dq_push == push_ref);
      assert (csr_dq_flush == flush_ref);

      // errors, including a refused push
      assert (pslverr == (done && (!is_mapped || (pwrite && is_read_only) || refused)));
      if (read_access && !is_mapped) assert (prdata == 32'd0);
      if (!read_access) assert (prdata == 32'd0);
      assert (dut.csr_dq_error == dq_error_ref);

      // status and observation reads
      if (read_access && is_status) assert (prdata == status_word);
      if (read_access && is_cmd) assert (prdata == 32'd0);
      assert (dut.csr_blk_hi == blk_snapshot_ref);
      assert (dut.csr_pps_hi == pps_snapshot_ref);
      if (read_access && word == 12'h0E0) assert (prdata == ing_blkcnt[31:0]);
      if (read_access && word == 12'h0E4) assert (prdata == {16'd0, blk_snapshot_ref});
      if (read_access && word == 12'h0E8) assert (prdata == ing_pps_capture[31:0]);
      if (read_access && word == 12'h0EC) assert (prdata == {16'd0, pps_snapshot_ref});
      if (read_access && word == 12'h108) assert (prdata == fll_f_fll);
      if (read_access && word == 12'h10C) assert (prdata == dop_f_eph);

      // interrupts, set winning over W1C
      assert (dut.csr_int_status == int_status_ref);
      assert (dut.csr_int_enable == int_enable_ref);
      assert (irq == |(int_status_ref & int_enable_ref));
      if (read_access && is_int_status) assert (prdata == {22'd0, int_status_ref});
      if (read_access && is_int_enable) assert (prdata == {22'd0, int_enable_ref});

      // counters saturate
      for (int k = 0; k < CNT_NUM; k++) assert (dut.csr_cnt[32*k+:32] == count_ref[k]);
      if (read_access && is_counter) assert (prdata == count_ref[counter_index]);

      // new shadow registers and the Doppler staging registers
      assert ({csr_fade_ref_sh, csr_fade_avg_sh, csr_fade_hyst, csr_fade_depth} ==
              shadow_ref[0][23:0]);
      assert ({csr_grace, csr_fade_exit_n} == shadow_ref[1]);
      assert (csr_hold_limit == shadow_ref[2][23:0]);
      assert ({csr_fll_gate, csr_fll_handoff_n, csr_fll_gain_sh, csr_fll_win, csr_fll_win_first}
              == shadow_ref[3][23:0]);
      assert (csr_fll_thresh == shadow_ref[4]);
      assert (csr_freq_clamp == shadow_ref[5]);
      for (int k = 0; k < SHADOW_NUM; k++) assert ((shadow_ref[k] & ~SHADOW_MASK[k]) == 0);
      if (read_access && is_new_shadow) assert (prdata == shadow_ref[shadow_index]);
      assert (csr_dq_start == start_ref && csr_dq_freq == freq_ref && csr_dq_rate == rate_ref);
      if (read_access && is_staging) assert (prdata == staging_read);
    end
  end
`endif

endmodule
