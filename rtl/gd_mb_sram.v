// Single-port line-buffer SRAM of 39-bit words: the macro in the full build, a flop array otherwise.
module gd_mb_sram #(
    parameter integer ADDR_W = 11
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [      38:0] wdata,
    output wire [      38:0] rdata
);

  `include "gd_mb_params.vh"

  generate
    if (ADDR_W == MB_FULL_ADDR_W) begin : g_macro
      fakeram7_2048x39 u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_array
      gd_mb_array #(
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endgenerate

endmodule
