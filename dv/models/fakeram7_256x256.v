// Behavioural model of the ASAP7 fakeram7_256x256 single-port macro.
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam integer BITS = 256;
  localparam integer WORDS = 256;

  reg [BITS-1:0] mem[0:WORDS-1];

  // UNDEFINED OUTPUT
  // An X becomes a constant under Verilator, so that simulator gets fresh random bits instead.
  // A read on the wrong clock then shows up as a data mismatch, not as a plausible zero word.
  function automatic [BITS-1:0] undefined_word(input integer unused);
    integer k;
    begin
`ifdef VERILATOR
      for (k = 0; k < BITS / 32; k = k + 1) undefined_word[k*32+:32] = $urandom;
`else
      undefined_word = {BITS{1'bx}};
`endif
    end
  endfunction

  // ACCESS
  // The output is defined only on the clock after a read.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= undefined_word(0);
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= undefined_word(0);
    end
  end

endmodule
