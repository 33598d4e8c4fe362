module gd_occ_tb_apb (
    input logic clk,

    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  timeunit 1ps; timeprecision 1ps;

  int errors;
  int transfers;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    errors = 0;
    transfers = 0;
  end

  // RAW PINS
  // Called right after a rising edge, so the values hold for the cycle that
  // begins there. The player drives the bus this way, row by row.
  function automatic void drive(input logic select, input logic enable, input logic write,
                                input logic [11:0] address, input logic [31:0] data,
                                input logic [3:0] strobe);
    psel    <= select;
    penable <= enable;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= strobe;
    pprot   <= 3'b000;
  endfunction

  function automatic void idle();
    drive(1'b0, 1'b0, 1'b0, 12'h0, 32'h0, 4'h0);
  endfunction

  // TRANSFERS
  // Entered right after the edge that begins the setup phase, they return
  // right after the edge that ends the access phase with the bus idle. A
  // following call in the same process overrides the idle values in order.
  task automatic transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                          input logic [3:0] strobe, output logic [31:0] read_data,
                          output bit error);
    drive(1'b1, 1'b0, write, address, write ? data : 32'h0, write ? strobe : 4'h0);
    @(posedge clk);
    drive(1'b1, 1'b1, write, address, write ? data : 32'h0, write ? strobe : 4'h0);
    @(negedge clk);
    read_data = prdata;
    error = pslverr;
    transfers++;
    if (pready !== 1'b1) begin
      errors++;
      $display("ERROR apb: pready %b in an access phase at %0t", pready, $time);
    end
    @(posedge clk);
    idle();
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    transfer(1'b1, address, data, 4'hF, unused, error);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output bit error);
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
  endtask

  // A refused transfer must also read 0.
  task automatic read_expect(input logic [11:0] address, input logic [31:0] expected,
                             input bit refused, input string what);
    logic [31:0] data;
    bit error;
    read(address, data, error);
    if (refused) expected = 32'h0;
    if (error !== refused || data !== expected) begin
      errors++;
      $display("ERROR apb: %s: read 0x%03x gave 0x%08x pslverr %0d, expected 0x%08x %0d at %0t",
               what, address, data, error, expected, refused, $time);
    end
  endtask

  task automatic write_expect(input logic [11:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, input bit refused, input string what);
    logic [31:0] unused;
    bit error;
    transfer(1'b1, address, data, strobe, unused, error);
    if (error !== refused) begin
      errors++;
      $display("ERROR apb: %s: write 0x%03x = 0x%08x pslverr %0d, expected %0d at %0t", what,
               address, data, error, refused, $time);
    end
  endtask

endmodule
