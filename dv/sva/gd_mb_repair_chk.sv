// Bound assertions of the repair registers: legal sets, the writers of the live set, staging and use.
module gd_mb_repair_chk #(
    parameter integer ADDR_W = 11
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     live_rst_n,
    input logic                     selected,
    input logic                     seq_clear,
    input logic                     seq_stage_load,
    input logic                     seq_use_staged,
    input logic                     seq_commit,
    input logic                     bira_any_fail,
    input logic                     bira_ok,
    input logic [2*(ADDR_W-2)+15:0] bira_solution,
    input logic                     reg_rep_we,
    input logic [2*(ADDR_W-2)+15:0] reg_rep_wdata,
    input logic [2*(ADDR_W-2)+15:0] rep_live,
    input logic [2*(ADDR_W-2)+15:0] rep_solution,
    input logic [              1:0] rep_outcome,
    input logic [2*(ADDR_W-2)+15:0] rep_use
);

  `include "gd_mb_params.vh"

  default clocking cb @(posedge clk);
  endclocking

  // The resets only disable the properties here, they are not flopped.
  /* verilator lint_off SYNCASYNCNET */

  function automatic logic columns_legal(input logic [MB_REP_W-1:0] set);
    columns_legal = !(set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] > MB_COL_LAST) &&
        !(set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] > MB_COL_LAST) &&
        !(set[MB_REP_COL0_V] && set[MB_REP_COL1_V] &&
          set[MB_REP_COL0+:MB_COL_W] == set[MB_REP_COL1+:MB_COL_W]);
  endfunction

  logic                solution_good;
  logic                commit;
  logic [MB_OUT_W-1:0] outcome_expected;

  assign solution_good = rep_outcome == MB_OUT_NO_FAIL || rep_outcome == MB_OUT_REPAIRED;
  assign commit = seq_commit && selected && solution_good;
  assign outcome_expected = !bira_any_fail ? MB_OUT_NO_FAIL :
      bira_ok ? MB_OUT_REPAIRED : MB_OUT_UNREPAIRABLE;

  // LIVE SET
  a_live_legal :
  assert property (disable iff (!live_rst_n) columns_legal(rep_live));

  a_write_legal :
  assert property (disable iff (!live_rst_n) reg_rep_we |-> columns_legal(reg_rep_wdata));

  a_write_outside_commit :
  assert property (disable iff (!live_rst_n) !(reg_rep_we && seq_commit));

  a_live_write :
  assert property (disable iff (!live_rst_n) reg_rep_we |=> rep_live == $past(reg_rep_wdata));

  a_live_commit :
  assert property (disable iff (!live_rst_n || !rst_n) commit && !reg_rep_we |=> rep_live == $past(
      rep_solution
  ));

  a_live_only_by_writers :
  assert property (disable iff (!live_rst_n) !reg_rep_we && !(seq_commit && selected) |=> $stable(
      rep_live
  ));

  a_live_not_by_bad_outcome :
  assert property (disable iff (!live_rst_n || !rst_n) !reg_rep_we && !commit |=> $stable(
      rep_live
  ));

  // SOLUTION AND OUTCOME
  a_solution_legal :
  assert property (disable iff (!rst_n) columns_legal(rep_solution));

  a_clear :
  assert property (disable iff (!rst_n) seq_clear |=> rep_solution == '0 &&
                   rep_outcome == MB_OUT_NONE);

  a_stage_outcome :
  assert property (disable iff (!rst_n) seq_stage_load && selected && !seq_clear |=> rep_outcome == $past(
      outcome_expected
  ));

  a_stage_solution :
  assert property (disable iff (!rst_n) seq_stage_load && selected && !seq_clear |=> rep_solution == (
      $past(
      outcome_expected
  ) == MB_OUT_UNREPAIRABLE ? '0 : $past(
      bira_solution
  )));

  a_stage_only_selected :
  assert property (disable iff (!rst_n) !seq_clear && !(seq_stage_load && selected) |=> $stable(
      rep_solution
  ) && $stable(
      rep_outcome
  ));

  a_unrepairable_empty :
  assert property (disable iff (!rst_n) rep_outcome == MB_OUT_UNREPAIRABLE |-> rep_solution == '0);

  // SET IN USE
  a_use_live :
  assert property (!(seq_use_staged && selected) |-> rep_use == rep_live);

  a_use_staged :
  assert property (seq_use_staged && selected |-> rep_use == (
      rep_outcome == MB_OUT_UNREPAIRABLE ? rep_live : rep_solution));

  // COVER POINTS
  c_commit_repaired :
  cover property (disable iff (!rst_n || !live_rst_n) commit && rep_outcome == MB_OUT_REPAIRED &&
                  rep_solution != rep_live);

  c_commit_refused :
  cover property (disable iff (!rst_n || !live_rst_n) seq_commit && selected &&
                  rep_outcome == MB_OUT_UNREPAIRABLE);

  c_use_staged :
  cover property (disable iff (!rst_n) seq_use_staged && selected && rep_use != rep_live);

  c_write :
  cover property (disable iff (!live_rst_n) reg_rep_we && reg_rep_wdata != rep_live);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_mb_repair gd_mb_repair_chk #(
    .ADDR_W(ADDR_W)
) u_mb_repair_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .live_rst_n    (live_rst_n),
    .selected      (selected),
    .seq_clear     (seq_clear),
    .seq_stage_load(seq_stage_load),
    .seq_use_staged(seq_use_staged),
    .seq_commit    (seq_commit),
    .bira_any_fail (bira_any_fail),
    .bira_ok       (bira_ok),
    .bira_solution (bira_solution),
    .reg_rep_we    (reg_rep_we),
    .reg_rep_wdata (reg_rep_wdata),
    .rep_live      (rep_live),
    .rep_solution  (rep_solution),
    .rep_outcome   (rep_outcome),
    .rep_use       (rep_use)
);
