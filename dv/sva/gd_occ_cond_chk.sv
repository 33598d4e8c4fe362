// Bound assertions of the condition chain.
module gd_occ_cond_chk #(
    parameter integer NDOM = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              shift,
    input logic              cond_si,
    input logic              cond_so,
    input logic              cfg_chain,
    input logic [NDOM*4-1:0] cfg_cond,
    input logic [NDOM*4-1:0] chain_q,
    input logic [NDOM*4-1:0] cond_bits
);

  localparam integer W = NDOM * 4;

  default clocking cb @(posedge clk);
  endclocking

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  default disable iff (!rst_n);

  // CHAIN
  a_hold :
  assert property (!shift |=> chain_q == $past(chain_q));

  a_shift :
  assert property (shift |=> chain_q == {$past(cond_si), $past(chain_q[W-1:1])});

  a_tail :
  assert property (cond_so == chain_q[0]);

  // SOURCE
  a_bits_from_chain :
  assert property (cfg_chain |-> cond_bits == chain_q);

  a_bits_from_register :
  assert property (!cfg_chain |-> cond_bits == cfg_cond);

  c_shift :
  cover property (shift ##1 shift);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_occ_cond gd_occ_cond_chk #(
    .NDOM(NDOM)
) u_cond_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .shift    (shift),
    .cond_si  (cond_si),
    .cond_so  (cond_so),
    .cfg_chain(cfg_chain),
    .cfg_cond (cfg_cond),
    .chain_q  (chain_q),
    .cond_bits(cond_bits)
);
