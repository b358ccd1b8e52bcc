// Formal harness for lcr_csr: APB handshake, commit window, interrupts and counters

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
    input logic        ing_missing,
    input logic        dec_drop,
    input logic        dec_slip,
    input logic        dec_slip_neg,
    input logic        dec_lock_gained,
    input logic        dec_lock_lost,
    input logic [47:0] ing_blkcnt,
    input logic [47:0] ing_pps_capture,
    input logic        ing_pps_event,
    input logic [31:0] nco_freq,
    input logic [47:0] pll_nu,
    input logic [15:0] agc_gain,
    input logic [31:0] nco_phase
);

  localparam int COMMIT_CLOCKS = 8;
  localparam int CNT_NUM = 5;
  localparam logic [9:0] INT_USED = 10'b11_1011_0011;

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  logic        csr_commit_req;
  logic        csr_reacquire;
  logic        csr_ovf_clear;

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
      .pll_state(pll_state),
      .dec_locked(dec_locked),
      .pll_gear_trk(pll_gear_trk),
      .agc_settled(agc_settled),
      .ing_running(ing_running),
      .dec_overflow(dec_overflow),
      .ing_missing(ing_missing),
      .dec_drop(dec_drop),
      .dec_slip(dec_slip),
      .dec_slip_neg(dec_slip_neg),
      .dec_lock_gained(dec_lock_gained),
      .dec_lock_lost(dec_lock_lost),
      .ing_blkcnt(ing_blkcnt),
      .ing_pps_capture(ing_pps_capture),
      .ing_pps_event(ing_pps_event),
      .nco_freq(nco_freq),
      .pll_nu(pll_nu),
      .agc_gain(agc_gain),
      .nco_phase(nco_phase)
  );

  // address decode
  wire [11:0] word = {paddr[11:2], 2'b00};
  wire is_cmd = word == 12'h008;
  wire is_status = word == 12'h00C;
  wire is_int_status = word == 12'h010;
  wire is_int_enable = word == 12'h014;
  wire is_shadow = word >= 12'h020 && word <= 12'h050;
  wire is_counter = word >= 12'h0C0 && word <= 12'h0D0;
  wire is_read_only = word == 12'h000 || is_status || is_counter ||
                      (word >= 12'h0E0 && word <= 12'h0EC) ||
                      word == 12'h100 || word == 12'h104 || word == 12'h110 || word == 12'h114;
  wire is_mapped = is_read_only || word == 12'h004 || is_cmd || is_int_status ||
                   is_int_enable || is_shadow;
  wire [2:0] counter_index = 3'(word[4:2]);

  wire [31:0] byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire [31:0] written = pwdata & byte_mask;

  wire access = psel && penable;
  wire read_access = access && !pwrite;
  wire done = access && pready;
  wire write_done = done && pwrite;
  wire cmd_done = write_done && is_cmd;

  // commit window
  logic [3:0] busy_left;
  wire busy = busy_left != 0;
  wire held = access && pwrite && (is_shadow || is_cmd) && busy;
  wire commit_done = busy_left == 1;
  logic commit_req_ref;
  logic reacquire_ref;
  logic ovf_clear_ref;
  logic [3:0] wait_states;

  // interrupts and counters
  logic [9:0] int_status_ref;
  logic [9:0] int_enable_ref;
  logic [31:0] count_ref[CNT_NUM];

  wire [9:0] int_event = {dec_slip, commit_done, ing_pps_event, 1'b0, dec_drop, ing_missing,
                          2'b00, dec_lock_lost, dec_lock_gained};
  wire [CNT_NUM-1:0] count_event = {dec_lock_lost, dec_slip && dec_slip_neg,
                                    dec_slip && !dec_slip_neg, dec_drop, ing_missing};
  wire count_clear = cmd_done && written[6];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_left <= '0;
      commit_req_ref <= 1'b0;
      reacquire_ref <= 1'b0;
      ovf_clear_ref <= 1'b0;
      wait_states <= '0;
      int_status_ref <= '0;
      int_enable_ref <= '0;
      for (int k = 0; k < CNT_NUM; k++) count_ref[k] <= '0;
    end else begin
      if (cmd_done && written[0]) busy_left <= 4'(COMMIT_CLOCKS);
      else if (busy) busy_left <= busy_left - 1'b1;
      commit_req_ref <= cmd_done && written[0];
      reacquire_ref <= cmd_done && written[1];
      ovf_clear_ref <= cmd_done && written[4];
      wait_states <= access && !pready ? wait_states + 1'b1 : '0;

      int_status_ref <= int_event | (int_status_ref &
                        ~(write_done && is_int_status ? written[9:0] : 10'd0));
      if (write_done && is_int_enable)
        int_enable_ref <= ((int_enable_ref & ~byte_mask[9:0]) | written[9:0]) & INT_USED;

      for (int k = 0; k < CNT_NUM; k++) begin
        if (count_clear) count_ref[k] <= '0;
        else if (count_event[k] && count_ref[k] != '1) count_ref[k] <= count_ref[k] + 1'b1;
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

      // commit: one request per completed COMMIT, busy for exactly eight clocks
      assert (dut.csr_commit_busy == busy);
      assert (csr_commit_req == commit_req_ref);
      assert (!(cmd_done && busy));
      if (read_access && is_status) assert (prdata[6] == busy);

      // command pulses
      assert (csr_reacquire == reacquire_ref);
      assert (csr_ovf_clear == ovf_clear_ref);

      // errors
      assert (pslverr == (done && (!is_mapped || (pwrite && is_read_only))));
      if (read_access && !is_mapped) assert (prdata == 32'd0);
      if (!read_access) assert (prdata == 32'd0);

      // interrupts, set winning over W1C
      assert (dut.csr_int_status == int_status_ref);
      assert (dut.csr_int_enable == int_enable_ref);
      assert (irq == |(int_status_ref & int_enable_ref));
      if (read_access && is_int_status) assert (prdata == {22'd0, int_status_ref});
      if (read_access && is_int_enable) assert (prdata == {22'd0, int_enable_ref});

      // counters saturate
      for (int k = 0; k < CNT_NUM; k++) assert (dut.csr_cnt[32*k+:32] == count_ref[k]);
      if (read_access && is_counter) assert (prdata == count_ref[counter_index]);
    end
  end
`endif

endmodule
