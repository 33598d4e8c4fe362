// Bound checker of gd_lb_prpg: PRPG steps and chain inputs against a plain reading of the tap table.
module gd_lb_prpg_chk #(
    parameter integer M = 9
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [        (1<<M)-2:0] seq_active,
    input logic [              63:0] prog_seed,
    input logic [(3*((1<<M)-1))-1:0] prog_weights,
    input logic                      prog_seed_load,
    input logic                      seq_shift,
    input logic                      seq_flush,
    input logic [        (1<<M)-2:0] lb_scan_in,
    input logic                      lb_shift_en,
    input logic [              63:0] prpg_q
);

  `include "gd_lb_params.vh"
  `include "gd_lb_tables.vh"

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  function automatic logic [LB_SIG_W-1:0] lfsr_step(input logic [LB_SIG_W-1:0] state);
    lfsr_step = {state[LB_SIG_W-2:0], 1'b0} ^ (state[LB_SIG_W-1] ? LB_POLY_LOW : '0);
  endfunction

  // REFERENCE CHAIN INPUTS
  logic [LB_NCH-1:0] reference;

  always_comb begin
    for (int j = 0; j < LB_NCH; j++) begin
      logic [3:0] phase;
      for (int i = 0; i < LB_PS_OUTPUTS; i++) begin
        phase[i] = 1'b0;
        for (int t = 0; t < 3; t++) phase[i] ^= prpg_q[LB_PS_TAPS[72*j+18*i+6*t+:6]];
      end
      case (prog_weights[3*j+:3])
        3'd1: reference[j] = phase[0] & phase[1];
        3'd2: reference[j] = phase[0] | phase[1];
        3'd3: reference[j] = phase[0] & phase[1] & phase[2];
        3'd4: reference[j] = phase[0] | phase[1] | phase[2];
        3'd5: reference[j] = &phase;
        3'd6: reference[j] = |phase;
        default: reference[j] = phase[0];
      endcase
    end
  end

  // A PRPG that has held a seed since the last reset
  logic loaded_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (prog_seed_load) loaded_q <= 1'b1;
  end

  // CHAIN INPUTS
  a_shift_en :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> lb_shift_en == $past(seq_shift));

  a_scan_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_shift |=> $stable(lb_scan_in));

  a_flush_zero :
  assert property (@(posedge clk) disable iff (!rst_n) seq_shift && seq_flush |=> lb_scan_in == '0);

  a_inactive_zero :
  assert property (@(posedge clk) disable iff (!rst_n) seq_shift |=> (lb_scan_in & ~$past(
      seq_active
  )) == '0);

  a_weighted_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_shift && !seq_flush |=> lb_scan_in == $past(
      reference & seq_active
  ));

  // PRPG
  a_seed_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) prog_seed_load |-> prog_seed != '0);

  a_never_zero :
  assert property (@(posedge clk) disable iff (!rst_n) loaded_q |-> prpg_q != '0);

  a_load :
  assert property (@(posedge clk) disable iff (!rst_n) prog_seed_load |=> prpg_q == $past(
      prog_seed
  ));

  a_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prog_seed_load && seq_shift && !seq_flush |=> prpg_q == lfsr_step(
      $past(prpg_q)
  ));

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prog_seed_load && !(seq_shift && !seq_flush) |=> $stable(
      prpg_q
  ));

  // COVER POINTS
  c_load_shift :
  cover property (@(posedge clk) disable iff (!rst_n) loaded_q && seq_shift && !seq_flush);

  c_flush_shift :
  cover property (@(posedge clk) disable iff (!rst_n) seq_shift && seq_flush);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) seq_shift ##1 seq_shift);

  c_all_active :
  cover property (@(posedge clk) disable iff (!rst_n) seq_shift && (&seq_active));

  c_reload :
  cover property (@(posedge clk) disable iff (!rst_n) loaded_q && prog_seed_load);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_lb_prpg gd_lb_prpg_chk #(
    .M(M)
) u_lb_prpg_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .seq_active    (seq_active),
    .prog_seed     (prog_seed),
    .prog_weights  (prog_weights),
    .prog_seed_load(prog_seed_load),
    .seq_shift     (seq_shift),
    .seq_flush     (seq_flush),
    .lb_scan_in    (lb_scan_in),
    .lb_shift_en   (lb_shift_en),
    .prpg_q        (prpg_q)
);
