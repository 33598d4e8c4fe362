// Storage of the reduced build for the start from X on Icarus, in place of the netlist's black box.
module gd_mb_array #(
    parameter integer ADDR_W = 5
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [      38:0] wd_in,
    output wire [      38:0] rd_out
);

  localparam integer WORDS = 1 << ADDR_W;

  // STORAGE
  // Words start unknown, as the macro's do at power-up.
  reg     [38:0] mem      [0:WORDS-1];
  reg     [38:0] rd_out_q;
  integer        word;

  // ACCESS
  // The read data is known only on the clock after a read, so a stale word is never mistaken for data.
  // An access that may be a write with an unknown enable or address could have hit any word, so every
  // word is made unknown.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) rd_out_q <= mem[addr_in];
    else rd_out_q <= 39'bx;
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && (^addr_in) !== 1'bx) mem[addr_in] <= wd_in;
      else for (word = 0; word < WORDS; word = word + 1) mem[word] <= 39'bx;
    end
  end

  assign rd_out = rd_out_q;

endmodule
