// Single-port 256-word SRAM built from fakeram7_256x256 macros.
module gd_sram_sp #(
    parameter integer WIDTH = 511
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [      7:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

  localparam integer MACRO_BITS = 256;
  localparam integer MACROS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam integer PAD_BITS = MACROS * MACRO_BITS;

  wire [PAD_BITS-1:0] wdata_pad;
  // The padding bits of the last macro are written as 0 and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_BITS-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (PAD_BITS > WIDTH) begin : g_pad
      assign wdata_pad = {{(PAD_BITS - WIDTH) {1'b0}}, wdata};
    end else begin : g_nopad
      assign wdata_pad = wdata;
    end
  endgenerate

  // MACRO ARRAY
  genvar i;
  generate
    for (i = 0; i < MACROS; i = i + 1) begin : g_macro
      fakeram7_256x256 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata_pad[i*MACRO_BITS+:MACRO_BITS]),
          .rd_out (macro_rdata[i*MACRO_BITS+:MACRO_BITS])
      );
    end
  endgenerate

  // READ DATA
  // The word is valid only on the clock after a read. After a write or an idle clock the macro
  // output is undefined, and no flop holds the previous word.
  assign rdata = macro_rdata[WIDTH-1:0];

endmodule
