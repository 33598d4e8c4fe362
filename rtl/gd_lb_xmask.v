// Unload mask of the logic BIST controller: inactive chains, the phase mask and masked cells.
module gd_lb_xmask #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    input wire [(1<<M)-2:0] seq_active,
    input wire [(1<<M)-2:0] prog_mask,
    input wire [     183:0] prog_cells,
    input wire              seq_unload,
    input wire [      12:0] seq_unload_cycle,
    input wire [(1<<M)-2:0] lb_scan_out,

    output wire [(1<<M)-2:0] xm_bits,
    output wire              xm_valid
);

  `include "gd_lb_params.vh"

  // UNLOAD TAG, STAGE S + 1
  reg                unload_q;
  reg [LB_LEN_W-1:0] cycle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unload_q <= 1'b0;
      cycle_q  <= {LB_LEN_W{1'b0}};
    end else begin
      unload_q <= seq_unload;
      if (seq_unload) cycle_q <= seq_unload_cycle;
    end
  end

  // CELL DECODE
  wire [LB_CELLS-1:0] cell_hit;
  wire [  LB_NCH-1:0] cell_mask;

  genvar entry;
  genvar chain;
  generate
    for (entry = 0; entry < LB_CELLS; entry = entry + 1) begin : g_entry
      assign cell_hit[entry] = prog_cells[LB_CELL_W*entry+CELL_VALID] &&
          (prog_cells[LB_CELL_W*entry+CELL_CYCLE_LSB+:LB_LEN_W] == cycle_q);
    end

    for (chain = 0; chain < LB_NCH; chain = chain + 1) begin : g_chain
      localparam [LB_CHAIN_W-1:0] INDEX = chain;
      wire [LB_CELLS-1:0] chain_hit;

      for (entry = 0; entry < LB_CELLS; entry = entry + 1) begin : g_entry
        assign chain_hit[entry] = cell_hit[entry] &&
            (prog_cells[LB_CELL_W*entry+CELL_CHAIN_LSB+:LB_CHAIN_W] == INDEX);
      end

      assign cell_mask[chain] = |chain_hit;
    end
  endgenerate

  // MASK AND TAILS, STAGE S + 2
  // The whole mask is registered with the tails, so the tail path is one gate
  // deep. It is all ones between unloads, which keeps xm_bits at 0 then.
  reg              valid_q;
  reg [LB_NCH-1:0] block_q;
  reg [LB_NCH-1:0] tail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      block_q <= {LB_NCH{1'b1}};
    end else begin
      valid_q <= unload_q;
      if (unload_q) block_q <= cell_mask | ~seq_active | prog_mask;
      else block_q <= {LB_NCH{1'b1}};
    end
  end

  always @(posedge clk) begin
    if (unload_q) tail_q <= lb_scan_out;
  end

  // MASKED TAILS
  assign xm_bits  = tail_q & ~block_q;
  assign xm_valid = valid_q;

endmodule
