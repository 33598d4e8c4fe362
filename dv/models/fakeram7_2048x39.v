// Behavioural model of the ASAP7 fakeram7_2048x39 single-port macro.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  localparam integer BITS = 39;
  localparam integer WORDS = 2048;

  reg [BITS-1:0] mem[0:WORDS-1];

  // UNDEFINED OUTPUT
  // Under Verilator an X settles to a constant, so the model draws fresh random bits there.
  // A read on the wrong clock then shows up as a data mismatch, not as a plausible word.
  function automatic [BITS-1:0] undefined_word(input integer unused);
    reg [31:0] draw;
    begin
`ifdef VERILATOR
      draw = $urandom;
      undefined_word[31:0] = draw;
      draw = $urandom;
      undefined_word[BITS-1:32] = draw[BITS-33:0];
`else
      undefined_word = {BITS{1'bx}};
`endif
    end
  endfunction

  // ACCESS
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
