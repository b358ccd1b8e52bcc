// APB4 master of the looper-FE testbench
module lfe_tb_apb
  import lfe_tb_pkg::*;
(
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  localparam int WAIT_LIMIT = 64;

  // last access
  int waits;
  bit error;
  longint done_cycle;
  int unexpected_errors;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Starts at the drive point of a cycle with the setup phase and returns at the drive
  // point of the cycle after the completing edge, so calls run back to back.
  task automatic access(input bit write, input bit [11:0] address, input bit [31:0] data,
                        input bit [3:0] strobes, output bit [31:0] rdata);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strobes : 4'h0;
    pprot = 3'b010;
    @(posedge clk);
    #(DRIVE_DELAY);
    penable = 1'b1;
    waits = 0;

    forever begin
      #(SAMPLE_DELAY - DRIVE_DELAY);
      if (pready === 1'b1) break;
      waits++;
      if (waits > WAIT_LIMIT)
        $fatal(1, "cycle %0d: APB access to 0x%03h held for %0d wait states", cycle, address,
               waits);
      @(posedge clk);
      #(DRIVE_DELAY);
    end
    rdata = prdata;
    error = pslverr === 1'b1;

    @(posedge clk);
    #(DRIVE_DELAY);
    done_cycle = cycle;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write(input bit [11:0] address, input bit [31:0] data);
    bit [31:0] unused;
    access(1'b1, address, data, 4'hf, unused);
    if (error) begin
      unexpected_errors++;
      $display("ERROR cycle %0d: write of 0x%08h to 0x%03h answered with pslverr", cycle, data,
               address);
    end
  endtask

  task automatic read(input bit [11:0] address, output bit [31:0] data);
    access(1'b0, address, 32'h0, 4'h0, data);
    if (error) begin
      unexpected_errors++;
      $display("ERROR cycle %0d: read of 0x%03h answered with pslverr", cycle, address);
    end
  endtask

endmodule
