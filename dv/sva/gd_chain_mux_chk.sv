// Checker of gd_chain_mux and of the ownership rules between the codec and the logic BIST controller.
// The mux has no clock and is not bound. The system testbench places one
// instance next to the mux, on the chain clock and the testbench reset, and
// connects every mux port by name.
module gd_chain_mux_chk #(
    parameter integer M = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic              lb_chain_sel,
    input logic              lb_req_sel,
    input logic [(1<<M)-2:0] codec_scan_in,
    input logic              codec_shift_en,
    input logic              codec_capture_req,
    input logic [(1<<M)-2:0] lb_scan_in,
    input logic              lb_shift_en,
    input logic              lb_capture_req,
    input logic [(1<<M)-2:0] chain_scan_in,
    input logic              chain_shift_en,
    input logic              occ_capture_req,
    input logic [(1<<M)-2:0] chain_scan_out,
    input logic [(1<<M)-2:0] codec_scan_out,
    input logic [(1<<M)-2:0] lb_scan_out,
    input logic              occ_capture_ack,
    input logic              codec_capture_ack,
    input logic              lb_capture_ack
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SELECTION
  a_chain_inputs :
  assert property (chain_scan_in == (lb_chain_sel ? lb_scan_in : codec_scan_in));

  a_chain_shift_en :
  assert property (chain_shift_en == (lb_chain_sel ? lb_shift_en : codec_shift_en));

  a_capture_req :
  assert property (occ_capture_req == (lb_req_sel ? lb_capture_req : codec_capture_req));

  a_tails_to_both :
  assert property (codec_scan_out == chain_scan_out && lb_scan_out == chain_scan_out);

  a_ack_to_both :
  assert property (codec_capture_ack == occ_capture_ack && lb_capture_ack == occ_capture_ack);

  // OWNERSHIP RULES
  a_codec_quiet_while_chains_owned :
  assert property (lb_chain_sel |-> !codec_shift_en);

  a_codec_quiet_while_request_owned :
  assert property (lb_req_sel |-> !codec_capture_req);

  a_request_owned :
  assert property (lb_capture_req |-> lb_req_sel);

  a_chains_owned_for_shift :
  assert property (lb_shift_en |-> lb_chain_sel);

  a_request_not_withdrawn :
  assert property ($changed(lb_req_sel) && $past(occ_capture_req) |-> occ_capture_req);

  c_owner_change_to_controller :
  cover property ($rose(lb_chain_sel));

  c_owner_change_to_codec :
  cover property ($fell(lb_req_sel));

  c_request_outlives_chains :
  cover property ($fell(lb_chain_sel) && lb_req_sel);

endmodule
