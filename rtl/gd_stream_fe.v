// Stream front end: stream open and stop, mode capture and the 64-bit bit funnel.
module gd_stream_fe #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    // TESTER CHANNELS
    input  wire        tst_en,
    input  wire [15:0] tst_in,
    output wire        tst_ready,

    // MODE REGISTERS
    input wire [8:0] reg_chains,
    input wire [12:0] reg_length_m1,
    input wire [3:0] reg_channels_m1,
    input wire [2:0] reg_width_m2,
    input wire [7:0] reg_depth_m1,
    input wire [2:0] reg_cadence_m1,
    input wire reg_diag_en,
    input wire [9:0] reg_capture_window,
    input wire codec_idle,

    // STREAM MODE
    output reg              fe_open,
    output reg              fe_start,
    output reg              fe_stop,
    output reg [       8:0] fe_chains,
    output reg [(1<<M)-2:0] fe_active,
    output reg [      12:0] fe_length_m1,
    output reg [       7:0] fe_depth_m1,
    output reg [       2:0] fe_cadence_m1,
    output reg              fe_diag_en,
    output reg [       9:0] fe_capture_window,
    output reg [       2:0] fe_width_m2,

    // FUNNEL
    output wire [47:0] fe_window,
    output reg  [ 6:0] fe_occ,
    input  wire [ 5:0] dec_take,
    input  wire [ 6:0] dec_rest,
    input  wire        dec_close,
    input  wire        dec_format_valid,
    input  wire [ 3:0] dec_format_channels_m1,
    input  wire [ 2:0] dec_format_width_m2
);

  `include "gd_params.vh"

  localparam [GD_CHAN_W-1:0] RESET_CHAINS = NCH[GD_CHAN_W-1:0];
  localparam [GD_CAPW_W-1:0] RESET_CAPTURE_WINDOW = 10'd64;
  localparam [GD_OCC_W:0] FUNNEL_LIMIT = GD_FUNNEL_W[GD_OCC_W:0];

  reg                    armed_q;
  reg  [            3:0] fe_channels_m1;  // channel count in force
  reg  [GD_FUNNEL_W-1:0] funnel_q;

  wire                   open_now;
  wire                   sample;
  wire [   GD_OCC_W-1:0] channels;
  wire [     GD_OCC_W:0] occ_after_sample;
  wire [   GD_IN_CH-1:0] channel_mask;
  wire [   GD_IN_CH-1:0] masked_in;
  wire [   GD_IN_CH-1:0] sample_bits;  // tst_in[0] at the top
  wire [GD_FUNNEL_W-1:0] insert_bits;
  wire [GD_FUNNEL_W-1:0] funnel_next;
  wire [   GD_OCC_W-1:0] occ_next;
  wire [        NCH-1:0] active_next;

  // STREAM OPEN AND STOP
  assign open_now = !fe_open && armed_q && tst_en && codec_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q  <= 1'b1;
      fe_open  <= 1'b0;
      fe_start <= 1'b0;
      fe_stop  <= 1'b0;
    end else begin
      if (open_now) armed_q <= 1'b0;
      else if (!fe_open && !tst_en) armed_q <= 1'b1;
      fe_open  <= open_now || (fe_open && !dec_close);
      fe_start <= open_now;
      fe_stop  <= fe_open && !dec_close && (fe_stop || !tst_en);
    end
  end

  // MODE CAPTURE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_chains         <= RESET_CHAINS;
      fe_length_m1      <= {GD_LEN_W{1'b0}};
      fe_depth_m1       <= {GD_IDX_W{1'b1}};
      fe_cadence_m1     <= 3'd0;
      fe_diag_en        <= 1'b0;
      fe_capture_window <= RESET_CAPTURE_WINDOW;
      fe_channels_m1    <= 4'd15;
      fe_width_m2       <= 3'd6;
    end else if (open_now) begin
      fe_chains         <= reg_chains;
      fe_length_m1      <= reg_length_m1;
      fe_depth_m1       <= reg_depth_m1;
      fe_cadence_m1     <= reg_cadence_m1;
      fe_diag_en        <= reg_diag_en;
      fe_capture_window <= reg_capture_window;
      fe_channels_m1    <= reg_channels_m1;
      fe_width_m2       <= reg_width_m2;
    end else if (dec_format_valid) begin
      fe_channels_m1 <= dec_format_channels_m1;
      fe_width_m2    <= dec_format_width_m2;
    end
  end

  // ACTIVE CHAINS
  // Decoded once per stream and shared by the dictionary store and the X-mask.
  genvar chain;
  generate
    for (chain = 0; chain < NCH; chain = chain + 1) begin : g_active
      localparam [GD_CHAN_W-1:0] CHAIN_NUMBER = chain;
      assign active_next[chain] = (reg_chains > CHAIN_NUMBER);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_active <= {NCH{1'b1}};
    end else if (open_now) begin
      fe_active <= active_next;
    end
  end

  // SAMPLING
  assign channels = {3'd0, fe_channels_m1} + 7'd1;
  assign occ_after_sample = {1'b0, fe_occ} + {1'b0, channels};
  assign tst_ready = fe_open && !fe_stop && (occ_after_sample <= FUNNEL_LIMIT);
  assign sample = tst_ready && tst_en;

  assign channel_mask = ~(16'hfffe << fe_channels_m1);
  assign masked_in = tst_in & channel_mask;

  genvar channel;
  generate
    for (channel = 0; channel < GD_IN_CH; channel = channel + 1) begin : g_order
      assign sample_bits[GD_IN_CH-1-channel] = masked_in[channel];
    end
  endgenerate

  // FUNNEL
  // The decoder supplies the occupancy left after its take, so no subtract
  // sits between the window decode and the insert shift.
  assign insert_bits = {sample_bits, {(GD_FUNNEL_W - GD_IN_CH) {1'b0}}} >> dec_rest;
  assign funnel_next = (funnel_q << dec_take) | (sample ? insert_bits : {GD_FUNNEL_W{1'b0}});
  assign occ_next = sample ? dec_rest + channels : dec_rest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      funnel_q <= {GD_FUNNEL_W{1'b0}};
      fe_occ   <= {GD_OCC_W{1'b0}};
    end else if (dec_close) begin
      funnel_q <= {GD_FUNNEL_W{1'b0}};
      fe_occ   <= {GD_OCC_W{1'b0}};
    end else begin
      funnel_q <= funnel_next;
      fe_occ   <= occ_next;
    end
  end

  assign fe_window = funnel_q[GD_FUNNEL_W-1-:GD_WINDOW_W];

endmodule
