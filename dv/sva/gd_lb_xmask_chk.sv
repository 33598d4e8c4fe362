// Bound checker of gd_lb_xmask: masked tails never reach the MISR and the rest pass unchanged.
module gd_lb_xmask_chk #(
    parameter integer M = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic [(1<<M)-2:0] seq_active,
    input logic [(1<<M)-2:0] prog_mask,
    input logic [     183:0] prog_cells,
    input logic              seq_unload,
    input logic [      12:0] seq_unload_cycle,
    input logic [(1<<M)-2:0] lb_scan_out,
    input logic [(1<<M)-2:0] xm_bits,
    input logic              xm_valid
);

  `include "gd_lb_params.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  // REFERENCE PIPELINE
  logic                valid_s1;
  logic                valid_s2;
  logic [LB_LEN_W-1:0] cycle_s1;
  logic [  LB_NCH-1:0] tails_s2;
  logic [  LB_NCH-1:0] cells_s2;
  logic [  LB_NCH-1:0] cells_now;
  logic [  LB_NCH-1:0] expected;

  // Cells are matched chain by chain here, the design decodes entry by entry.
  always_comb begin
    cells_now = '0;
    for (int j = 0; j < LB_NCH; j++) begin
      for (int e = 0; e < LB_CELLS; e++) begin
        if (prog_cells[LB_CELL_W*e+CELL_VALID] &&
            int'(prog_cells[LB_CELL_W*e+CELL_CHAIN_LSB+:LB_CHAIN_W]) == j &&
            prog_cells[LB_CELL_W*e+CELL_CYCLE_LSB+:LB_LEN_W] == cycle_s1) begin
          cells_now[j] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      cycle_s1 <= '0;
      tails_s2 <= '0;
      cells_s2 <= '0;
    end else begin
      valid_s1 <= seq_unload;
      valid_s2 <= valid_s1;
      cycle_s1 <= seq_unload_cycle;
      tails_s2 <= lb_scan_out;
      cells_s2 <= cells_now;
    end
  end

  assign expected = tails_s2 & seq_active & ~prog_mask & ~cells_s2;

  // TIMING
  a_valid_two_after_unload :
  assert property (xm_valid == valid_s2);

  // MASKED BITS
  a_bits :
  assert property (xm_valid |-> xm_bits == expected);

  a_inactive_zero :
  assert property (xm_valid |-> (xm_bits & ~seq_active) == '0);

  a_quiet_between_unloads :
  assert property (!xm_valid |-> xm_bits == '0);

  c_cell_masked :
  cover property (xm_valid && (cells_s2 & tails_s2 & seq_active & ~prog_mask) != '0);

  c_phase_masked :
  cover property (xm_valid && (prog_mask & tails_s2 & seq_active) != '0);

  c_all_chains_pass :
  cover property (xm_valid && xm_bits == seq_active);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_lb_xmask gd_lb_xmask_chk #(
    .M(M)
) u_lb_xmask_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_active      (seq_active),
    .prog_mask       (prog_mask),
    .prog_cells      (prog_cells),
    .seq_unload      (seq_unload),
    .seq_unload_cycle(seq_unload_cycle),
    .lb_scan_out     (lb_scan_out),
    .xm_bits         (xm_bits),
    .xm_valid        (xm_valid)
);
