// Live repair set, staged solution and analysis outcome of one memory.
module gd_mb_repair #(
    parameter integer ADDR_W = 11
) (
    input wire clk,
    input wire rst_n,      // register domain, solution and outcome
    input wire live_rst_n, // both domains together, live set

    // RUN CONTROL
    input wire selected,
    input wire seq_clear,
    input wire seq_stage_load,
    input wire seq_use_staged,
    input wire seq_commit,

    // ANALYZER
    input wire                     bira_any_fail,
    input wire                     bira_ok,
    input wire [2*(ADDR_W-2)+15:0] bira_solution,

    // APB WRITE
    input wire                     reg_rep_we,
    input wire [2*(ADDR_W-2)+15:0] reg_rep_wdata,

    // SETS
    output wire [2*(ADDR_W-2)+15:0] rep_live,
    output wire [2*(ADDR_W-2)+15:0] rep_solution,
    output wire [              1:0] rep_outcome,
    output wire [2*(ADDR_W-2)+15:0] rep_use
);

  `include "gd_mb_params.vh"

  // OUTCOME AND SOLUTION
  reg  [MB_REP_W-1:0] solution_q;
  reg  [MB_OUT_W-1:0] outcome_q;
  wire                stage;
  wire [MB_OUT_W-1:0] outcome_next;

  assign stage = seq_stage_load & selected;
  assign outcome_next = !bira_any_fail ? MB_OUT_NO_FAIL :
      bira_ok ? MB_OUT_REPAIRED : MB_OUT_UNREPAIRABLE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solution_q <= {MB_REP_W{1'b0}};
      outcome_q  <= MB_OUT_NONE;
    end else if (seq_clear) begin
      solution_q <= {MB_REP_W{1'b0}};
      outcome_q  <= MB_OUT_NONE;
    end else if (stage) begin
      solution_q <= (outcome_next == MB_OUT_UNREPAIRABLE) ? {MB_REP_W{1'b0}} : bira_solution;
      outcome_q  <= outcome_next;
    end
  end

  // LIVE SET
  reg  [MB_REP_W-1:0] live_q;
  wire                solution_good;
  wire                commit;

  assign solution_good = (outcome_q == MB_OUT_NO_FAIL) || (outcome_q == MB_OUT_REPAIRED);
  assign commit = seq_commit & selected & solution_good;

  always @(posedge clk or negedge live_rst_n) begin
    if (!live_rst_n) live_q <= {MB_REP_W{1'b0}};
    else if (reg_rep_we) live_q <= reg_rep_wdata;
    else if (commit) live_q <= solution_q;
  end

  // SET IN USE
  // The verify pass of an unrepairable memory runs through its live set.
  assign rep_use = (seq_use_staged && selected && outcome_q != MB_OUT_UNREPAIRABLE) ?
      solution_q : live_q;

  assign rep_live = live_q;
  assign rep_solution = solution_q;
  assign rep_outcome = outcome_q;

endmodule
