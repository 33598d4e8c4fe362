module gd_mb_tb_apb (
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

  import gd_mb_tb_pkg::*;

  localparam int PHASE_IDLE = 0;
  localparam int PHASE_SETUP = 1;
  localparam int PHASE_ACCESS = 2;

  // REQUEST
  // A caller posts one transfer and waits for it. when is the access cycle,
  // 0 for the first free one.
  bit          owned;
  bit          requested;
  bit          completed;
  int          request_when;
  bit          request_write;
  logic [11:0] request_address;
  logic [31:0] request_data;
  logic [ 3:0] request_strobe;

  // LAST TRANSFER
  int          phase;
  int          transfers;
  int          last_access;
  bit          last_write;
  logic [11:0] last_address;
  logic [31:0] last_data;
  logic [31:0] last_read;
  bit          last_error;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    owned = 1'b0;
    requested = 1'b0;
    completed = 1'b0;
    phase = PHASE_IDLE;
    transfers = 0;
    last_access = -1;
  end

  // BUS
  // The only driver of the bus. It runs at the edge that begins cycle + 1.
  always @(posedge clk) begin
    case (phase)
      PHASE_SETUP: begin
        penable <= 1'b1;
        phase   <= PHASE_ACCESS;
      end
      default: begin
        if (requested && !completed && (request_when == 0 || request_when == cycle + 2)) begin
          paddr   <= request_address;
          psel    <= 1'b1;
          penable <= 1'b0;
          pwrite  <= request_write;
          pwdata  <= request_write ? request_data : 32'h0;
          pstrb   <= request_write ? request_strobe : 4'h0;
          phase   <= PHASE_SETUP;
          if (request_when == 0) request_when = cycle + 2;
        end else begin
          psel    <= 1'b0;
          penable <= 1'b0;
          pwrite  <= 1'b0;
          pwdata  <= '0;
          pstrb   <= '0;
          phase   <= PHASE_IDLE;
        end
      end
    endcase
  end

  always @(negedge clk)
    if (phase == PHASE_ACCESS && requested && !completed) begin
      if (pready !== 1'b1) fail($sformatf("pready %b in an access phase", pready));
      last_access = cycle;
      last_write = request_write;
      last_address = request_address;
      last_data = request_data;
      last_read = prdata;
      last_error = pslverr;
      transfers++;
      completed = 1'b1;
    end

  task automatic transfer(input int when, input bit write, input logic [11:0] address,
                          input logic [31:0] data, input logic [3:0] strobe,
                          output logic [31:0] read_data, output bit error, output int access);
    while (owned) @(negedge clk);
    owned = 1'b1;
    if (clk !== 1'b0) @(negedge clk);
    if (when != 0 && when < cycle + 2) begin
      fail($sformatf("APB access in cycle %0d cannot be placed from cycle %0d", when, cycle));
      when = 0;
    end
    request_when = when;
    request_write = write;
    request_address = address;
    request_data = data;
    request_strobe = strobe;
    completed = 1'b0;
    requested = 1'b1;
    wait (completed);
    read_data = last_read;
    error = last_error;
    access = last_access;
    requested = 1'b0;
    owned = 1'b0;
  endtask

  // CHECKED TRANSFERS
  task automatic write(input logic [11:0] address, input logic [31:0] data, input bit refused,
                       input string what);
    logic [31:0] unused;
    bit error;
    int access;
    transfer(0, 1'b1, address, data, 4'hF, unused, error, access);
    if (error !== refused)
      fail($sformatf(
           "%s: write 0x%03x = 0x%08x in cycle %0d, pslverr %0d, expected %0d",
           what,
           address,
           data,
           access,
           error,
           refused
           ));
  endtask

  task automatic write_at(input int when, input logic [11:0] address, input logic [31:0] data,
                          input bit refused, input string what);
    logic [31:0] unused;
    bit error;
    int access;
    transfer(when, 1'b1, address, data, 4'hF, unused, error, access);
    if (error !== refused)
      fail($sformatf(
           "%s: write 0x%03x = 0x%08x in cycle %0d, pslverr %0d, expected %0d",
           what,
           address,
           data,
           access,
           error,
           refused
           ));
  endtask

  task automatic write_strobe(input logic [11:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, input bit refused, input string what);
    logic [31:0] unused;
    bit error;
    int access;
    transfer(0, 1'b1, address, data, strobe, unused, error, access);
    if (error !== refused)
      fail($sformatf(
           "%s: write 0x%03x = 0x%08x strobe %b, pslverr %0d, expected %0d",
           what,
           address,
           data,
           strobe,
           error,
           refused
           ));
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, input string what);
    bit error;
    int access;
    transfer(0, 1'b0, address, 32'h0, 4'h0, data, error, access);
    if (error !== 1'b0)
      fail($sformatf("%s: read 0x%03x in cycle %0d refused", what, address, access));
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] expected,
                            input bit refused, input string what);
    logic [31:0] data;
    bit error;
    int access;
    transfer(0, 1'b0, address, 32'h0, 4'h0, data, error, access);
    if (error !== refused || data !== expected)
      fail($sformatf(
           "%s: read 0x%03x in cycle %0d gave 0x%08x pslverr %0d, expected 0x%08x %0d",
           what,
           address,
           access,
           data,
           error,
           expected,
           refused
           ));
  endtask

  task automatic expect_at(input int when, input logic [11:0] address, input logic [31:0] expected,
                           input bit refused, input string what);
    logic [31:0] data;
    bit error;
    int access;
    transfer(when, 1'b0, address, 32'h0, 4'h0, data, error, access);
    if (error !== refused || data !== expected)
      fail($sformatf(
           "%s: read 0x%03x in cycle %0d gave 0x%08x pslverr %0d, expected 0x%08x %0d",
           what,
           address,
           access,
           data,
           error,
           expected,
           refused
           ));
  endtask

endmodule
