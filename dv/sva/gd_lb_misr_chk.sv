// Bound checker of gd_lb_misr: MISR steps against a plain column sum, clear, hold and compare.
module gd_lb_misr_chk #(
    parameter integer M = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic [(1<<M)-2:0] xm_bits,
    input logic              xm_valid,
    input logic              seq_misr_clear,
    input logic [      63:0] prog_golden,
    input logic [      63:0] misr_signature,
    input logic              misr_equal
);

  `include "gd_lb_params.vh"
  `include "gd_lb_tables.vh"

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  function automatic logic [LB_SIG_W-1:0] lfsr_step(input logic [LB_SIG_W-1:0] state);
    lfsr_step = {state[LB_SIG_W-2:0], 1'b0} ^ (state[LB_SIG_W-1] ? LB_POLY_LOW : '0);
  endfunction

  // REFERENCE WORD
  logic [LB_SIG_W-1:0] columns[LB_NCH];
  logic [LB_SIG_W-1:0] reference;

  initial begin
    for (int j = 0; j < LB_NCH; j++) begin
      columns[j] = '0;
      for (int t = 0; t < 3; t++) columns[j][LB_COL_TAPS[18*j+6*t+:6]] = 1'b1;
    end
  end

  always_comb begin
    reference = '0;
    for (int j = 0; j < LB_NCH; j++) if (xm_bits[j]) reference ^= columns[j];
  end

  // MISR
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) seq_misr_clear |=> misr_signature == '0);

  a_hold_without_word :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      xm_valid
  ) && !seq_misr_clear |=> $stable(
      misr_signature
  ));

  a_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      xm_valid
  ) && !seq_misr_clear |=> misr_signature == (lfsr_step(
      $past(misr_signature)
  ) ^ $past(
      reference, 2
  )));

  // GOLDEN COMPARE
  a_equal :
  assert property (@(posedge clk) disable iff (!rst_n) misr_equal == (misr_signature == prog_golden));

  // COVER POINTS
  c_word :
  cover property (@(posedge clk) disable iff (!rst_n) xm_valid && xm_bits != '0);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) xm_valid ##1 xm_valid);

  c_gap :
  cover property (@(posedge clk) disable iff (!rst_n) xm_valid ##1 !xm_valid ##1 xm_valid);

  c_equal :
  cover property (@(posedge clk) disable iff (!rst_n) misr_equal && misr_signature != '0);

  c_clear :
  cover property (@(posedge clk) disable iff (!rst_n) seq_misr_clear && misr_signature != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_lb_misr gd_lb_misr_chk #(
    .M(M)
) u_lb_misr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .xm_bits       (xm_bits),
    .xm_valid      (xm_valid),
    .seq_misr_clear(seq_misr_clear),
    .prog_golden   (prog_golden),
    .misr_signature(misr_signature),
    .misr_equal    (misr_equal)
);
