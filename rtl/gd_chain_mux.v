// Chain mux that gives the scan chains to the codec or to the logic BIST controller.
module gd_chain_mux #(
    parameter integer M = 9
) (
    input wire lb_chain_sel,
    input wire lb_req_sel,

    input wire [(1<<M)-2:0] codec_scan_in,
    input wire              codec_shift_en,
    input wire              codec_capture_req,
    input wire [(1<<M)-2:0] lb_scan_in,
    input wire              lb_shift_en,
    input wire              lb_capture_req,

    output wire [(1<<M)-2:0] chain_scan_in,
    output wire              chain_shift_en,
    output wire              occ_capture_req,

    input  wire [(1<<M)-2:0] chain_scan_out,
    output wire [(1<<M)-2:0] codec_scan_out,
    output wire [(1<<M)-2:0] lb_scan_out,

    input  wire occ_capture_ack,
    output wire codec_capture_ack,
    output wire lb_capture_ack
);

  // TO THE CHAINS AND THE CLOCK CONTROLLER
  assign chain_scan_in     = lb_chain_sel ? lb_scan_in : codec_scan_in;
  assign chain_shift_en    = lb_chain_sel ? lb_shift_en : codec_shift_en;
  assign occ_capture_req   = lb_req_sel ? lb_capture_req : codec_capture_req;

  // FROM THE CHAINS AND THE CLOCK CONTROLLER
  assign codec_scan_out    = chain_scan_out;
  assign lb_scan_out       = chain_scan_out;
  assign codec_capture_ack = occ_capture_ack;
  assign lb_capture_ack    = occ_capture_ack;

endmodule
