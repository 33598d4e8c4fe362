// Bound checker of gd_xmask: masked chains never reach the compactor.
module gd_xmask_chk #(
    parameter integer M = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic [(1<<M)-2:0] fe_active,
    input logic              seq_mask_clear,
    input logic              seq_mask_load,
    input logic [(1<<M)-2:0] seq_mask_data,
    input logic              seq_mask_commit,
    input logic              chain_shift_en,
    input logic              seq_unl_valid,
    input logic [      19:0] seq_unl_pattern,
    input logic [      12:0] seq_unl_cycle,
    input logic              seq_unl_compare,
    input logic [   2*M-1:0] seq_unl_expected,
    input logic [(1<<M)-2:0] scan_out,
    input logic              xm_shift,
    input logic              xm_valid,
    input logic [(1<<M)-2:0] xm_data,
    input logic [      19:0] xm_pattern,
    input logic [      12:0] xm_cycle,
    input logic              xm_compare,
    input logic [   2*M-1:0] xm_expected
);

  `include "gd_params.vh"

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  // REFERENCE MASKS
  logic [NCH-1:0] ref_next;
  logic [NCH-1:0] ref_unload;
  logic [NCH-1:0] ref_blocked;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_next   <= '0;
      ref_unload <= '1;
    end else begin
      if (seq_mask_commit) ref_unload <= ref_next;
      if (seq_mask_load) ref_next <= seq_mask_data;
      else if (seq_mask_clear) ref_next <= '0;
    end
  end

  assign ref_blocked = ref_unload | ~fe_active;

  // MASKED DATA
  a_masked_zero :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (xm_data & $past(
      ref_blocked
  )) == '0);

  a_unmasked_pass :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> xm_data == $past(
      scan_out & ~ref_blocked
  ));

  // TAGS
  a_valid_is_shift :
  assert property (@(posedge clk) disable iff (!rst_n) xm_valid |-> xm_shift);

  a_tags :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> xm_shift == $past(
      chain_shift_en
  ) && xm_valid == $past(
      seq_unl_valid
  ) && xm_pattern == $past(
      seq_unl_pattern
  ) && xm_cycle == $past(
      seq_unl_cycle
  ) && xm_compare == $past(
      seq_unl_compare
  ) && xm_expected == $past(
      seq_unl_expected
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_xmask gd_xmask_chk #(
    .M(M)
) u_xmask_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .fe_active       (fe_active),
    .seq_mask_clear  (seq_mask_clear),
    .seq_mask_load   (seq_mask_load),
    .seq_mask_data   (seq_mask_data),
    .seq_mask_commit (seq_mask_commit),
    .chain_shift_en  (chain_shift_en),
    .seq_unl_valid   (seq_unl_valid),
    .seq_unl_pattern (seq_unl_pattern),
    .seq_unl_cycle   (seq_unl_cycle),
    .seq_unl_compare (seq_unl_compare),
    .seq_unl_expected(seq_unl_expected),
    .scan_out        (scan_out),
    .xm_shift        (xm_shift),
    .xm_valid        (xm_valid),
    .xm_data         (xm_data),
    .xm_pattern      (xm_pattern),
    .xm_cycle        (xm_cycle),
    .xm_compare      (xm_compare),
    .xm_expected     (xm_expected)
);
