// Bound checker of the stream front end.
module gd_stream_fe_chk #(
    parameter integer M = 9
) (
    input wire              clk,
    input wire              rst_n,
    input wire              tst_en,
    input wire              tst_ready,
    input wire              armed_q,
    input wire              fe_open,
    input wire              fe_start,
    input wire              fe_stop,
    input wire [       8:0] fe_chains,
    input wire [(1<<M)-2:0] fe_active,
    input wire [      12:0] fe_length_m1,
    input wire [       7:0] fe_depth_m1,
    input wire [       2:0] fe_cadence_m1,
    input wire              fe_diag_en,
    input wire [       9:0] fe_capture_window,
    input wire [       3:0] fe_channels_m1,
    input wire [       2:0] fe_width_m2,
    input wire [      63:0] funnel_q,
    input wire [       6:0] fe_occ,
    input wire [       5:0] dec_take,
    input wire [       6:0] dec_rest,
    input wire              dec_close,
    input wire              dec_format_valid,
    input wire [       2:0] dec_format_width_m2
);

  `include "gd_params.vh"

  wire [7:0] channels;
  wire       sample;

  assign channels = {4'd0, fe_channels_m1} + 8'd1;
  assign sample   = tst_ready && tst_en;

  // FUNNEL BOUNDS
  a_occ_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fe_occ <= 7'(GD_FUNNEL_W));

  a_take_bound :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, dec_take} <= fe_occ);

  a_rest_sum :
  assert property (@(posedge clk) disable iff (!rst_n) dec_rest + {1'b0, dec_take} == fe_occ);

  a_take_open :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_open |-> dec_take == 6'd0);

  a_funnel_clean :
  assert property (@(posedge clk) disable iff (!rst_n) (funnel_q << fe_occ) == 64'd0);

  a_occ_step :
  assert property (@(posedge clk) disable iff (!rst_n) !dec_close |=> fe_occ == $past(
      dec_rest
  ) + ($past(
      sample
  ) ? $past(
      channels[6:0]
  ) : 7'd0));

  a_close_empty :
  assert property (@(posedge clk) disable iff (!rst_n) dec_close |=> fe_occ == 7'd0 && !fe_open);

  // SAMPLING
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    tst_ready == (fe_open && !fe_stop && ({1'b0, fe_occ} + channels <= 8'd64)));

  a_stop_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_open && (fe_stop || !tst_en) && !dec_close |=> fe_stop);

  // STREAM OPEN AND CLOSE
  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n) dec_close |-> fe_open);

  a_start_edge :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_open ##1 fe_open |-> fe_start);

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fe_start |-> fe_open ##1 !fe_start);

  a_start_armed :
  assert property (@(posedge clk) disable iff (!rst_n) fe_start |-> $past(armed_q && tst_en));

  a_rearm :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_open && !tst_en |=> armed_q);

  // MODE
  a_mode_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fe_open |=> $stable(
      {fe_chains, fe_length_m1, fe_depth_m1, fe_cadence_m1, fe_diag_en, fe_capture_window}
  ));

  a_format_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fe_open && !dec_format_valid |=> $stable(
      {fe_channels_m1, fe_width_m2}
  ));

  a_format_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_format_valid |-> fe_open && dec_format_width_m2 != 3'd7);

  // ACTIVE CHAINS
  function automatic logic [NCH-1:0] active_of(input logic [GD_CHAN_W-1:0] chains);
    for (int i = 0; i < NCH; i++) active_of[i] = (i < int'(chains));
  endfunction

  a_active_decode :
  assert property (@(posedge clk) disable iff (!rst_n) fe_active == active_of(fe_chains));

  a_active_at_open :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(fe_active) |-> fe_start);

endmodule

bind gd_stream_fe gd_stream_fe_chk #(
    .M(M)
) u_gd_stream_fe_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .tst_en             (tst_en),
    .tst_ready          (tst_ready),
    .armed_q            (armed_q),
    .fe_open            (fe_open),
    .fe_start           (fe_start),
    .fe_stop            (fe_stop),
    .fe_chains          (fe_chains),
    .fe_active          (fe_active),
    .fe_length_m1       (fe_length_m1),
    .fe_depth_m1        (fe_depth_m1),
    .fe_cadence_m1      (fe_cadence_m1),
    .fe_diag_en         (fe_diag_en),
    .fe_capture_window  (fe_capture_window),
    .fe_channels_m1     (fe_channels_m1),
    .fe_width_m2        (fe_width_m2),
    .funnel_q           (funnel_q),
    .fe_occ             (fe_occ),
    .dec_take           (dec_take),
    .dec_rest           (dec_rest),
    .dec_close          (dec_close),
    .dec_format_valid   (dec_format_valid),
    .dec_format_width_m2(dec_format_width_m2)
);
