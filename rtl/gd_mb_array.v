// Flop array with the ports and timing of the line-buffer macro, for the reduced build.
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

  `include "gd_mb_params.vh"

  // STORAGE
  reg [MB_MACRO_W-1:0] mem      [0:MB_WORDS-1];
  reg [MB_MACRO_W-1:0] rd_out_q;

  // ACCESS
  // The output register loads on a read only. After a write or an idle cycle it holds a stale
  // word, which the macro leaves undefined, so no user may rely on it.
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out_q <= mem[addr_in];
  end

  assign rd_out = rd_out_q;

endmodule
