// APB4 master for one block of the chain
module lfe_chain_apb
  import lfe_chain_pkg::*;
#(
    parameter string NAME = "apb"
) (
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

  // Writes held by a commit wait at most 9 clocks, so 64 means the block hung.
  localparam int WAIT_LIMIT = 64;

  int errors;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Starts at a drive point and returns at the drive point after the completing edge.
  task automatic access(input bit write, input bit [11:0] address, input bit [31:0] data,
                        output bit [31:0] rdata);
    int waits = 0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : 32'h0;
    pstrb = write ? 4'hf : 4'h0;
    pprot = 3'b010;
    @(posedge clk);
    #(DRIVE_DELAY);
    penable = 1'b1;

    forever begin
      #(SAMPLE_DELAY - DRIVE_DELAY);
      if (pready === 1'b1) break;
      if (++waits > WAIT_LIMIT)
        $fatal(1, "%s: access to 0x%03h held for %0d wait states", NAME, address, waits);
      @(posedge clk);
      #(DRIVE_DELAY);
    end
    rdata = prdata;
    if (pslverr !== 1'b0) begin
      errors++;
      $display("ERROR cycle %0d: %s %s of 0x%03h answered with pslverr", cycle, NAME,
               write ? "write" : "read", address);
    end

    @(posedge clk);
    #(DRIVE_DELAY);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write(input bit [11:0] address, input bit [31:0] data);
    bit [31:0] unused;
    access(1'b1, address, data, unused);
  endtask

  task automatic read(input bit [11:0] address, output bit [31:0] data);
    access(1'b0, address, 32'h0, data);
  endtask

endmodule
