// Bound checker of gd_dict_store: one queue write per command, in order, with the right data.
module gd_dict_store_chk #(
    parameter integer M = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic              codec_rst_early_n,
    input logic [(1<<M)-2:0] fe_active,
    input logic              dec_cmd_valid,
    input logic [       3:0] dec_cmd_op,
    input logic [       7:0] dec_cmd_index,
    input logic [       1:0] dec_cmd_inv_valid,
    input logic [     M-1:0] dec_cmd_inv_pos0,
    input logic [     M-1:0] dec_cmd_inv_pos1,
    input logic [(1<<M)-2:0] dec_cmd_data,
    input logic [       7:0] dec_cmd_count,
    input logic              dec_cmd_compare,
    input logic [   2*M-1:0] dec_cmd_expected,
    input logic              dec_cmd_close,
    input logic              dec_cmd_flush,
    input logic              dec_cmd_abort,
    input logic              ds_q_valid,
    input logic [       2:0] ds_q_kind,
    input logic [(1<<M)-2:0] ds_q_data,
    input logic [       7:0] ds_q_count,
    input logic              ds_q_compare,
    input logic [   2*M-1:0] ds_q_expected,
    input logic              ds_q_close,
    input logic              ds_q_flush,
    input logic              ds_q_abort,
    input logic              ram_en,
    input logic              ram_we,
    input logic              valid_s1,
    input logic              use_ram_s1
);

  `include "gd_params.vh"

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  // REFERENCE COMMAND MAPPING
  function automatic logic queued(input logic [CMD_W-1:0] op);
    queued = (op >= CMD_HIT) && (op <= CMD_END) && (op != CMD_WRITE);
  endfunction

  function automatic logic [KIND_W-1:0] kind_of(input logic [CMD_W-1:0] op);
    case (op)
      CMD_HIT, CMD_LIT, CMD_ZERO: kind_of = KIND_SLICE;
      CMD_REPEAT: kind_of = KIND_REPEAT;
      CMD_PAT_START: kind_of = KIND_PAT_START;
      CMD_CAPTURE: kind_of = KIND_CAPTURE;
      CMD_END: kind_of = KIND_END;
      default: kind_of = KIND_MASK;
    endcase
  endfunction

  // SHADOW DICTIONARY
  // The contents survive a codec reset, so the shadow is never cleared.
  logic [NCH-1:0] shadow_word [GD_DICT_DEPTH];
  logic           shadow_known[GD_DICT_DEPTH];

  initial begin
    for (int i = 0; i < GD_DICT_DEPTH; i++) shadow_known[i] = 1'b0;
  end

  always @(posedge clk) begin
    if (ram_en && dec_cmd_op == CMD_WRITE) begin
      shadow_word[dec_cmd_index]  <= dec_cmd_data & fe_active;
      shadow_known[dec_cmd_index] <= 1'b1;
    end
  end

  // EXPECTED SLICE
  logic [NCH-1:0] expect_data;
  logic           expect_known;
  logic [NCH-1:0] flip;

  always_comb begin
    flip = '0;
    if (dec_cmd_inv_valid[0] && int'(dec_cmd_inv_pos0) < NCH) flip[dec_cmd_inv_pos0] = 1'b1;
    if (dec_cmd_inv_valid[1] && int'(dec_cmd_inv_pos1) < NCH) flip[dec_cmd_inv_pos1] ^= 1'b1;
    expect_known = 1'b1;
    case (dec_cmd_op)
      CMD_HIT: begin
        expect_data  = (shadow_word[dec_cmd_index] ^ flip) & fe_active;
        expect_known = shadow_known[dec_cmd_index];
      end
      CMD_LIT: expect_data = dec_cmd_data & fe_active;
      CMD_MASK_ALL: expect_data = '1;
      CMD_MASK_OBSERVE: begin
        expect_data = '1;
        if (int'(dec_cmd_inv_pos0) < NCH) expect_data[dec_cmd_inv_pos0] = 1'b0;
      end
      CMD_MASK_DICT: begin
        expect_data  = shadow_word[dec_cmd_index];
        expect_known = shadow_known[dec_cmd_index];
      end
      default: expect_data = '0;
    endcase
  end

  logic [  NCH-1:0] expect_data_d1;
  logic [  NCH-1:0] expect_data_d2;
  logic             expect_known_d1;
  logic             expect_known_d2;
  logic [CMD_W-1:0] op_d1;
  logic [CMD_W-1:0] op_d2;

  always @(posedge clk) begin
    expect_data_d1  <= expect_data;
    expect_data_d2  <= expect_data_d1;
    expect_known_d1 <= expect_known;
    expect_known_d2 <= expect_known_d1;
    op_d1           <= dec_cmd_op;
    op_d2           <= op_d1;
  end

  // ONE WRITE PER COMMAND
  a_write_follows :
  assert property (@(posedge clk) disable iff (!rst_n) dec_cmd_valid && queued(
      dec_cmd_op
  ) |-> ##2 ds_q_valid);

  a_write_has_command :
  assert property (@(posedge clk) disable iff (!rst_n) ds_q_valid |-> $past(
      dec_cmd_valid && queued(dec_cmd_op), 2
  ));

  a_no_write_for_dict_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_cmd_valid && dec_cmd_op == CMD_WRITE |-> ##2 !ds_q_valid);

  // ENTRY CONTENTS
  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ds_q_valid |-> ds_q_kind == kind_of(op_d2));

  a_tags :
  assert property (@(posedge clk) disable iff (!rst_n) ds_q_valid |-> ds_q_count == $past(
      dec_cmd_count, 2
  ) && ds_q_compare == $past(
      dec_cmd_compare, 2
  ) && ds_q_expected == $past(
      dec_cmd_expected, 2
  ) && ds_q_close == $past(
      dec_cmd_close, 2
  ) && ds_q_flush == $past(
      dec_cmd_flush, 2
  ) && ds_q_abort == $past(
      dec_cmd_abort, 2
  ));

  a_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      ds_q_valid && expect_known_d2 && (ds_q_kind == KIND_SLICE || ds_q_kind == KIND_MASK)
          |-> ds_q_data == expect_data_d2);

  a_slice_inactive_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      ds_q_valid && ds_q_kind == KIND_SLICE |-> (ds_q_data & ~fe_active) == '0);

  // SRAM READ TIMING
  // The macro output is undefined after a write or an idle clock, and the wrapper holds no copy.
  a_ram_word_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s1 && use_ram_s1 |-> $past(
      ram_en && !ram_we
  ));

  // RESET GATING
  a_no_access_before_reset :
  assert property (@(posedge clk) !codec_rst_early_n |-> !ram_en);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_dict_store gd_dict_store_chk #(
    .M(M)
) u_dict_store_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .codec_rst_early_n(codec_rst_early_n),
    .fe_active        (fe_active),
    .dec_cmd_valid    (dec_cmd_valid),
    .dec_cmd_op       (dec_cmd_op),
    .dec_cmd_index    (dec_cmd_index),
    .dec_cmd_inv_valid(dec_cmd_inv_valid),
    .dec_cmd_inv_pos0 (dec_cmd_inv_pos0),
    .dec_cmd_inv_pos1 (dec_cmd_inv_pos1),
    .dec_cmd_data     (dec_cmd_data),
    .dec_cmd_count    (dec_cmd_count),
    .dec_cmd_compare  (dec_cmd_compare),
    .dec_cmd_expected (dec_cmd_expected),
    .dec_cmd_close    (dec_cmd_close),
    .dec_cmd_flush    (dec_cmd_flush),
    .dec_cmd_abort    (dec_cmd_abort),
    .ds_q_valid       (ds_q_valid),
    .ds_q_kind        (ds_q_kind),
    .ds_q_data        (ds_q_data),
    .ds_q_count       (ds_q_count),
    .ds_q_compare     (ds_q_compare),
    .ds_q_expected    (ds_q_expected),
    .ds_q_close       (ds_q_close),
    .ds_q_flush       (ds_q_flush),
    .ds_q_abort       (ds_q_abort),
    .ram_en           (ram_en),
    .ram_we           (ram_we),
    .valid_s1         (valid_s1),
    .use_ram_s1       (use_ram_s1)
);
