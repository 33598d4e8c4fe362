// X-mask and observe select between the chain tails and the compactor.
module gd_xmask #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    input wire [(1<<M)-2:0] fe_active,

    // MASK CONTROL
    input wire              seq_mask_clear,
    input wire              seq_mask_load,
    input wire [(1<<M)-2:0] seq_mask_data,
    input wire              seq_mask_commit,

    // UNLOAD TAGS
    input wire           chain_shift_en,
    input wire           seq_unl_valid,
    input wire [   19:0] seq_unl_pattern,
    input wire [   12:0] seq_unl_cycle,
    input wire           seq_unl_compare,
    input wire [2*M-1:0] seq_unl_expected,

    input wire [(1<<M)-2:0] scan_out,

    // TO COMPACTOR
    output reg              xm_shift,
    output reg              xm_valid,
    output reg [(1<<M)-2:0] xm_data,
    output reg [      19:0] xm_pattern,
    output reg [      12:0] xm_cycle,
    output reg              xm_compare,
    output reg [   2*M-1:0] xm_expected
);

  `include "gd_params.vh"

  // NEXT AND UNLOADING MASKS
  reg [NCH-1:0] next_mask_q;
  reg [NCH-1:0] unload_mask_q;

  // Every chain is masked from reset until the first capture commits a mask.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_mask_q   <= {NCH{1'b0}};
      unload_mask_q <= {NCH{1'b1}};
    end else begin
      if (seq_mask_load) next_mask_q <= seq_mask_data;
      else if (seq_mask_clear) next_mask_q <= {NCH{1'b0}};
      if (seq_mask_commit) unload_mask_q <= next_mask_q;
    end
  end

  // MASKED RESPONSE AND TAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xm_shift    <= 1'b0;
      xm_valid    <= 1'b0;
      xm_pattern  <= {GD_PAT_W{1'b0}};
      xm_cycle    <= {GD_LEN_W{1'b0}};
      xm_compare  <= 1'b0;
      xm_expected <= {OUTW{1'b0}};
    end else begin
      xm_shift    <= chain_shift_en;
      xm_valid    <= seq_unl_valid;
      xm_pattern  <= seq_unl_pattern;
      xm_cycle    <= seq_unl_cycle;
      xm_compare  <= seq_unl_compare;
      xm_expected <= seq_unl_expected;
    end
  end

  always @(posedge clk) begin
    xm_data <= scan_out & ~unload_mask_q & fe_active;
  end

endmodule
