// Bus-level properties of lcr_csr, the twins of its formal proof

module lcr_csr_props (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    // registers are decoded from paddr[11:2], and no register has bits above 9
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         irq,
    input logic         csr_commit_req,
    input logic         csr_reacquire,
    input logic         csr_ovf_clear,
    input logic         csr_dq_push,
    input logic         csr_dq_flush,
    input logic         dop_full,
    input logic         ing_missing,
    input logic         dec_drop,
    input logic         dec_slip,
    input logic         dec_slip_neg,
    input logic         dec_lock_gained,
    input logic         dec_lock_lost,
    input logic         agc_fade_start,
    input logic         agc_fade_end,
    input logic         dop_late,
    input logic         ing_pps_event,
    input logic         csr_commit_busy,
    input logic         csr_dq_error,
    input logic [  9:0] csr_int_status,
    input logic [  9:0] csr_int_enable,
    input logic [223:0] csr_cnt
);

  // disable iff reads rst_n as a plain signal next to the design's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  localparam logic [3:0] COMMIT_CLOCKS = 4'd8;
  localparam int CNT_NUM = 7;

  // address decode
  wire [11:0] word = {paddr[11:2], 2'b00};
  wire is_cmd = word == 12'h008;
  wire is_status = word == 12'h00C;
  wire is_int_status = word == 12'h010;
  wire is_int_enable = word == 12'h014;
  wire is_shadow = word >= 12'h020 && word <= 12'h068;
  wire is_staging = word >= 12'h080 && word <= 12'h08C;
  wire is_counter = word >= 12'h0C0 && word <= 12'h0D8;
  wire is_read_only = word == 12'h000 || is_status || is_counter ||
                      (word >= 12'h0E0 && word <= 12'h0EC) || (word >= 12'h100 && word <= 12'h114);
  wire is_mapped = is_read_only || word == 12'h004 || is_cmd || is_int_status ||
                   is_int_enable || is_shadow || is_staging;
  wire [2:0] counter_index = 3'(word[4:2]);

  wire [9:0] byte_mask = {{2{pstrb[1]}}, {8{pstrb[0]}}};
  wire [9:0] written = pwdata[9:0] & byte_mask;

  wire access = psel && penable;
  wire read_access = access && !pwrite;
  wire done = access && pready;
  wire write_done = done && pwrite;
  wire cmd_done = write_done && is_cmd;

  // A push to a full queue cancels the whole CMD write, unless the write also flushes.
  wire refused = cmd_done && written[2] && !written[3] && dop_full;
  wire cmd_accept = cmd_done && !refused;
  wire commit_write = cmd_accept && written[0];

  // reference commit window, refused-push flag, interrupts and counters
  logic [3:0] busy_left;
  wire busy = busy_left != 0;
  wire held = access && pwrite && (is_shadow || is_cmd) && busy;
  wire commit_done = busy_left == 1;
  logic [3:0] wait_states;
  logic dq_error_ref;
  logic [9:0] int_status_ref;
  logic [9:0] int_enable_ref;
  logic [31:0] count_ref[CNT_NUM];
  logic [223:0] counts_ref;

  wire [9:0] int_event = {dec_slip, commit_done, ing_pps_event, dop_late || refused, dec_drop,
                          ing_missing, agc_fade_end, agc_fade_start, dec_lock_lost,
                          dec_lock_gained};
  wire [CNT_NUM-1:0] count_event = {dop_late, agc_fade_start, dec_lock_lost,
                                    dec_slip && dec_slip_neg, dec_slip && !dec_slip_neg,
                                    dec_drop, ing_missing};
  wire count_clear = cmd_accept && written[6];

  // A property that looks back or ahead is held off until the second edge after a reset,
  // because a reset pulse that falls between two edges is seen by no edge.
  logic armed;

  always_comb
    for (int k = 0; k < CNT_NUM; k++) counts_ref[32*k+:32] = count_ref[k];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_left <= '0;
      wait_states <= '0;
      dq_error_ref <= 1'b0;
      int_status_ref <= '0;
      int_enable_ref <= '0;
      for (int k = 0; k < CNT_NUM; k++) count_ref[k] <= '0;
      armed <= 1'b0;
    end else begin
      armed <= 1'b1;
      if (commit_write) busy_left <= COMMIT_CLOCKS;
      else if (busy) busy_left <= busy_left - 1'b1;
      wait_states <= access && !pready ? wait_states + 1'b1 : '0;
      if (refused) dq_error_ref <= 1'b1;
      else if (cmd_accept && written[5]) dq_error_ref <= 1'b0;

      int_status_ref <= int_event | (int_status_ref &
                        ~(write_done && is_int_status ? written : 10'd0));
      if (write_done && is_int_enable)
        int_enable_ref <= (int_enable_ref & ~byte_mask) | written;

      for (int k = 0; k < CNT_NUM; k++) begin
        if (count_clear) count_ref[k] <= '0;
        else if (count_event[k] && count_ref[k] != '1) count_ref[k] <= count_ref[k] + 1'b1;
      end
    end
  end

  // verilog_format: off

  // wait states only for writes held by a commit, at most eight of them
  a_held_waits :
  assert property (@(posedge clk) disable iff (!rst_n) access && held |-> !pready);

  a_unheld_ready :
  assert property (@(posedge clk) disable iff (!rst_n) armed && access && !held |-> pready);

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_states <= COMMIT_CLOCKS);

  // commit from the bus
  a_commit_req :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write ##1 armed |-> csr_commit_req);

  a_commit_req_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && csr_commit_req |-> $past(commit_write));

  a_commit_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n) csr_commit_busy == busy);

  a_no_second_commit :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> !busy);

  a_status_busy :
  assert property (@(posedge clk) disable iff (!rst_n) read_access && is_status |-> prdata[6] == busy);

  // command pulses, none after a refused push
  a_reacquire :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> csr_reacquire == $past(cmd_accept && written[1]));

  a_ovf_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> csr_ovf_clear == $past(cmd_accept && written[4]));

  a_dq_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> csr_dq_push == $past(cmd_accept && written[2]));

  a_dq_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed |-> csr_dq_flush == $past(cmd_accept && written[3]));

  // errors, including a refused push
  a_slverr_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      pslverr == (done && (!is_mapped || (pwrite && is_read_only) || refused)));

  a_unmapped_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) read_access && !is_mapped |-> prdata == 32'd0);

  a_dq_error :
  assert property (@(posedge clk) disable iff (!rst_n) csr_dq_error == dq_error_ref);

  a_status_dq_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_access && is_status |-> prdata[18] == dq_error_ref);

  // interrupts, an event winning over its W1C
  a_int_status :
  assert property (@(posedge clk) disable iff (!rst_n) csr_int_status == int_status_ref);

  a_int_enable :
  assert property (@(posedge clk) disable iff (!rst_n) csr_int_enable == int_enable_ref);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(int_status_ref & int_enable_ref));

  a_int_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_access && is_int_status |-> prdata == {22'd0, int_status_ref});

  // saturating counters
  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n) csr_cnt == counts_ref);

  a_counter_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_access && is_counter |-> prdata == count_ref[counter_index]);

  // verilog_format: on

endmodule
