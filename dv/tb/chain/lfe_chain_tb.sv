// Chain testbench of looper-FE feeding looper-CR, closed through the channel model
module lfe_chain_tb;
  import lfe_chain_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic s_axis_tvalid = 1'b0;
  logic [ADC_W-1:0] s_axis_tdata = '0;
  logic m_axis_x_tvalid;
  logic [BEAT_W-1:0] m_axis_x_tdata;
  logic m_axis_y_tvalid;
  logic [BEAT_W-1:0] m_axis_y_tdata;
  logic [6:0] phase_code;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // Front end and its register port

  lfe_top #(
      .LANES(LANES)
  ) u_fe (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tdata   (s_axis_tdata),
      .m_axis_x_tvalid(m_axis_x_tvalid),
      .m_axis_x_tdata (m_axis_x_tdata),
      .m_axis_y_tvalid(m_axis_y_tvalid),
      .m_axis_y_tdata (m_axis_y_tdata),
      .phase_code     (phase_code),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq)
  );

  lfe_chain_apb #(
      .NAME("looper-FE")
  ) fe_apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // Carrier recovery on each output

  lfe_chain_cr #(
      .NAME("looper-CR X")
  ) cr_x (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(m_axis_x_tvalid),
      .s_axis_tdata (m_axis_x_tdata)
  );

`ifdef LFE_CHAIN_DUAL
  localparam bit DUAL = 1'b1;

  lfe_chain_cr #(
      .NAME("looper-CR Y")
  ) cr_y (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(m_axis_y_tvalid),
      .s_axis_tdata (m_axis_y_tdata)
  );
`else
  localparam bit DUAL = 1'b0;
`endif

  // The code read just after the edge is the one the front end presents in this clock, and
  // the channel applies it to the beat of a later clock. An unknown code is taken as 0 and
  // counted, because no synthesizer could follow it.

  int unknown_codes;

  initial foreach (adc_clock[k]) adc_clock[k] = -1;

  always @(posedge clk) begin
    bit [ADC_W-1:0] data;
    int code;
    longint clock;
    #(DRIVE_DELAY);
    adc_clock[cycle%RING] = -1;
    if (stream == null) begin
      s_axis_tvalid = 1'b0;
      s_axis_tdata = '0;
    end else begin
      code = 0;
      if ($isunknown(phase_code)) begin
        if (!in_reset) unknown_codes++;
      end else begin
        code = int'(phase_code);
      end
      clock = lfe_chain_clock(stream, code, data);
      s_axis_tvalid = lfe_chain_valid(stream) != 0;
      s_axis_tdata = data;
      if (s_axis_tvalid) adc_clock[cycle%RING] = clock;
    end
  end

  // Cycle count and reset as the blocks see it

  int release_edges;
  longint y_beats;

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge rst_n) begin
    in_reset = 1'b1;
    release_edges = 0;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      release_edges = 0;
    end else if (in_reset) begin
      release_edges++;
      if (release_edges == 2) in_reset = 1'b0;
    end
  end

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    if (!in_reset && m_axis_y_tvalid === 1'b1) y_beats++;
  end

  // Plusargs

  string test_name = "acquire";
  int seed = 1;
  real df_mhz;
  real esn0_db;
  real ppm = 100.0;
  real blt = 0.0005;
  longint nsym;
  int synth_latency = 8;
  int tlock_sh;
  bit df_given, esn0_given, nsym_given, tlock_sh_given;

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    df_given = $value$plusargs("DF_MHZ=%f", df_mhz);
    esn0_given = $value$plusargs("ESN0_DB=%f", esn0_db);
    nsym_given = $value$plusargs("NSYM=%d", nsym);
    void'($value$plusargs("PPM=%f", ppm));
    void'($value$plusargs("BLT=%f", blt));
    void'($value$plusargs("SYNTH_LAT=%d", synth_latency));
    tlock_sh_given = $value$plusargs("TLOCK_SH=%d", tlock_sh);
  end

  // Watchdog and results

  longint watchdog = 400000;
  int failures;
  string figures;

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("FAIL %s: watchdog expired at cycle %0d", test_name, cycle);
      $fatal(1, "test %s hung", test_name);
    end
  end

  function automatic void check(bit condition, string what);
    if (!condition) begin
      failures++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic finish_test();
    tick(16);
    failures += fe_apb.errors + cr_x.apb.errors + cr_x.scoreboard_errors + cr_x.failures;
`ifdef LFE_CHAIN_DUAL
    failures += cr_y.apb.errors + cr_y.scoreboard_errors + cr_y.failures;
`endif
    check(unknown_codes == 0, $sformatf("%0d unknown phase codes out of reset", unknown_codes));
    if (failures == 0) begin
      $display("PASS %s: %s", test_name, figures);
      $finish;
    end else begin
      $display("FAIL %s: %0d failed checks; %s", test_name, failures, figures);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // Common steps

  task automatic tick(input longint n = 1);
    if (n <= 0) return;
    repeat (n) @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  // rst_n is asserted and released away from the clock edges
  task automatic power_on_reset();
    #(CLK_PERIOD / 4);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #(CLK_PERIOD * 0.43);
    rst_n = 1'b1;
    wait (!in_reset);
    tick();
  endtask

  task automatic fe_write(input string name, input bit [31:0] value);
    fe_apb.write(reg_of(FE, name), value);
  endtask

  task automatic fe_read(input string name, output bit [31:0] value);
    fe_apb.read(reg_of(FE, name), value);
  endtask

  task automatic fe_commit();
    bit [31:0] status;
    fe_write("CMD", reg_of(FE, "CMD_COMMIT"));
    do fe_read("STATUS", status); while (field_get(FE, status, "STATUS_COMMIT_BUSY") != 0);
  endtask

  `include "lfe_chain_tests.svh"

  initial begin
    #0;
    $display("chain test %s, seed %0d, %0d lanes%s", test_name, seed, LANES,
             DUAL ? ", two looper-CR" : "");
    case (test_name)
      "acquire": test_acquire(1'b0);
      "lowsnr": test_lowsnr(1'b0);
      "dual": begin
        if (!DUAL) begin
          $display("FAIL dual: built without the second looper-CR (LFE_CHAIN_DUAL)");
          $fatal(1, "dual test in a single build");
        end
        if (esn0_given && esn0_db <= -4.5) test_lowsnr(1'b1);
        else test_acquire(1'b1);
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1, "unknown test %s", test_name);
      end
    endcase
    finish_test();
  end

endmodule
