// Space compactor, MISR and golden compare of the logic BIST controller.
module gd_lb_misr #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    input wire [(1<<M)-2:0] xm_bits,
    input wire              xm_valid,
    input wire              seq_misr_clear,
    input wire [      63:0] prog_golden,

    output wire [63:0] misr_signature,
    output wire        misr_equal
);

  `include "gd_lb_params.vh"
  `include "gd_lb_tables.vh"

  localparam integer TAPS = 3;
  localparam integer TAP_W = 6;
  localparam integer COLUMN_BITS = TAPS * TAP_W;
  localparam integer GROUP_INPUTS = 8;  // chains per first-stage XOR

  localparam integer FIELD_W = 32;  // integer fields of the constant tables

  // COLUMN RANKS
  // Tap t of chain j gets the rank of chain j among the chains that drive the same compactor bit.
  // Consecutive ranks of one bit form its first-stage groups.
  function [LB_NCH*TAPS*FIELD_W-1:0] tap_ranks;
    input integer unused;
    integer j;
    integer t;
    integer count[0:LB_SIG_W-1];
    reg [TAP_W-1:0] tap;
    begin
      for (t = 0; t < LB_SIG_W; t = t + 1) count[t] = 0;
      for (j = 0; j < LB_NCH; j = j + 1) begin
        for (t = 0; t < TAPS; t = t + 1) begin
          tap = LB_COL_TAPS[j*COLUMN_BITS+t*TAP_W+:TAP_W];
          tap_ranks[(j*TAPS+t)*FIELD_W+:FIELD_W] = count[tap];
          count[tap] = count[tap] + 1;
        end
      end
    end
  endfunction

  function [LB_SIG_W*FIELD_W-1:0] bit_counts;
    input integer unused;
    integer j;
    integer t;
    integer b;
    integer count[0:LB_SIG_W-1];
    reg [TAP_W-1:0] tap;
    begin
      for (b = 0; b < LB_SIG_W; b = b + 1) count[b] = 0;
      for (j = 0; j < LB_NCH; j = j + 1) begin
        for (t = 0; t < TAPS; t = t + 1) begin
          tap = LB_COL_TAPS[j*COLUMN_BITS+t*TAP_W+:TAP_W];
          count[tap] = count[tap] + 1;
        end
      end
      for (b = 0; b < LB_SIG_W; b = b + 1) bit_counts[b*FIELD_W+:FIELD_W] = count[b];
    end
  endfunction

  // Entry b is the first group of compactor bit b, entry 64 the number of groups.
  function [(LB_SIG_W+1)*FIELD_W-1:0] group_bases;
    input [LB_SIG_W*FIELD_W-1:0] counts;
    integer b;
    integer base;
    begin
      base = 0;
      for (b = 0; b < LB_SIG_W; b = b + 1) begin
        group_bases[b*FIELD_W+:FIELD_W] = base;
        base = base + (counts[b*FIELD_W+:FIELD_W] + GROUP_INPUTS - 1) / GROUP_INPUTS;
      end
      group_bases[LB_SIG_W*FIELD_W+:FIELD_W] = base;
    end
  endfunction

  localparam [LB_NCH*TAPS*FIELD_W-1:0] RANKS = tap_ranks(0);
  localparam [LB_SIG_W*FIELD_W-1:0] COUNTS = bit_counts(0);
  localparam [(LB_SIG_W+1)*FIELD_W-1:0] BASES = group_bases(COUNTS);
  localparam integer GROUPS = BASES[LB_SIG_W*FIELD_W+:FIELD_W];

  // COMPACTOR INPUTS
  // Every group has eight slots, and a slot past the last chain of its bit is tied to 0.
  wire [GROUPS*GROUP_INPUTS-1:0] slot;

  genvar j;
  genvar t;
  generate
    for (j = 0; j < LB_NCH; j = j + 1) begin : g_chain
      for (t = 0; t < TAPS; t = t + 1) begin : g_tap
        localparam [TAP_W-1:0] BIT = LB_COL_TAPS[j*COLUMN_BITS+t*TAP_W+:TAP_W];
        localparam integer RANK = RANKS[(j*TAPS+t)*FIELD_W+:FIELD_W];
        localparam integer BASE = BASES[BIT*FIELD_W+:FIELD_W];

        assign slot[BASE*GROUP_INPUTS+RANK] = xm_bits[j];
      end
    end
  endgenerate

  genvar b;
  genvar r;
  generate
    for (b = 0; b < LB_SIG_W; b = b + 1) begin : g_bit
      localparam integer COUNT = COUNTS[b*FIELD_W+:FIELD_W];
      localparam integer BASE = BASES[b*FIELD_W+:FIELD_W];
      localparam integer NEXT = BASES[(b+1)*FIELD_W+:FIELD_W];

      for (r = COUNT; r < (NEXT - BASE) * GROUP_INPUTS; r = r + 1) begin : g_pad
        assign slot[BASE*GROUP_INPUTS+r] = 1'b0;
      end
    end
  endgenerate

  // STAGE 1 PARTIAL SUMS
  wire [GROUPS-1:0] partial_next;
  reg  [GROUPS-1:0] partial_s1;
  reg               valid_s1;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      assign partial_next[g] = ^slot[g*GROUP_INPUTS+:GROUP_INPUTS];
    end
  endgenerate

  always @(posedge clk) begin
    partial_s1 <= partial_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= xm_valid;
  end

  // STAGE 2 WORD AND MISR
  wire [LB_SIG_W-1:0] word_s1;
  wire [LB_SIG_W-1:0] misr_step;
  reg  [LB_SIG_W-1:0] misr_q;

  generate
    for (b = 0; b < LB_SIG_W; b = b + 1) begin : g_word_bit
      localparam integer BASE = BASES[b*FIELD_W+:FIELD_W];
      localparam integer NEXT = BASES[(b+1)*FIELD_W+:FIELD_W];

      if (NEXT > BASE) begin : g_used
        assign word_s1[b] = ^partial_s1[NEXT-1:BASE];
      end else begin : g_unused
        assign word_s1[b] = 1'b0;
      end
    end
  endgenerate

  assign misr_step = {misr_q[LB_SIG_W-2:0], 1'b0} ^ (misr_q[LB_SIG_W-1] ? LB_POLY_LOW : {LB_SIG_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) misr_q <= {LB_SIG_W{1'b0}};
    else if (seq_misr_clear) misr_q <= {LB_SIG_W{1'b0}};
    else if (valid_s1) misr_q <= misr_step ^ word_s1;
  end

  // GOLDEN COMPARE
  assign misr_signature = misr_q;
  assign misr_equal = (misr_q == prog_golden);

endmodule
