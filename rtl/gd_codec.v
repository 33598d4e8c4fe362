// GD scan codec top: stream decompressor, chain sequencer, BCH compactor and diagnosis.
module gd_codec #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,

    // TESTER CHANNELS
    input  wire           tst_en,
    input  wire [   15:0] tst_in,
    output wire           tst_ready,
    output wire [2*M-1:0] tst_out,
    output wire           tst_out_valid,

    // SCAN CHAINS
    output wire [(1<<M)-2:0] scan_in,
    input  wire [(1<<M)-2:0] scan_out,
    output wire              chain_shift_en,

    // CLOCK CONTROLLER
    output wire occ_capture_req,
    input  wire occ_capture_ack,

    // APB4 SLAVE
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,

    output wire irq
);

  `include "gd_params.vh"

  // RESETS
  wire codec_rst_n;
  wire codec_rst_early_n;
  wire apb_rst_n;
  wire apb_rst_early_n;
  wire hs_rst_n;
  wire hs_rst_in_n;

  assign hs_rst_in_n = rst_n | presetn;

  gd_rst_sync u_codec_rst (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .rst_early_n(codec_rst_early_n),
      .rst_out_n  (codec_rst_n)
  );

  gd_rst_sync u_apb_rst (
      .clk        (clk),
      .rst_in_n   (presetn),
      .rst_early_n(apb_rst_early_n),
      .rst_out_n  (apb_rst_n)
  );

  // The handshake survives a reset of one domain alone.
  gd_rst_sync u_hs_rst (
      .clk        (clk),
      .rst_in_n   (hs_rst_in_n),
      .rst_early_n(),
      .rst_out_n  (hs_rst_n)
  );

  // MODE REGISTERS
  wire [   GD_CHAN_W-1:0] reg_chains;
  wire [    GD_LEN_W-1:0] reg_length_m1;
  wire [             3:0] reg_channels_m1;
  wire [             2:0] reg_width_m2;
  wire [    GD_IDX_W-1:0] reg_depth_m1;
  wire [             2:0] reg_cadence_m1;
  wire                    reg_diag_en;
  wire [   GD_CAPW_W-1:0] reg_capture_window;
  wire                    reg_log_clear;
  wire                    reg_pattern_clear;

  // STREAM MODE, CAPTURED AT STREAM OPEN
  wire                    fe_open;
  wire                    fe_start;
  wire                    fe_stop;
  wire [   GD_CHAN_W-1:0] fe_chains;
  wire [         NCH-1:0] fe_active;
  wire [    GD_LEN_W-1:0] fe_length_m1;
  wire [    GD_IDX_W-1:0] fe_depth_m1;
  wire [             2:0] fe_cadence_m1;
  wire                    fe_diag_en;
  wire [   GD_CAPW_W-1:0] fe_capture_window;
  wire [             2:0] fe_width_m2;

  // FUNNEL TO DECODER
  wire [ GD_WINDOW_W-1:0] fe_window;
  wire [    GD_OCC_W-1:0] fe_occ;
  wire [   GD_TAKE_W-1:0] dec_take;
  wire [    GD_OCC_W-1:0] dec_rest;
  wire                    dec_close;
  wire                    dec_format_valid;
  wire [             3:0] dec_format_channels_m1;
  wire [             2:0] dec_format_width_m2;

  // DECODER COMMANDS
  wire                    dec_cmd_valid;
  wire [       CMD_W-1:0] dec_cmd_op;
  wire [    GD_IDX_W-1:0] dec_cmd_index;
  wire [             1:0] dec_cmd_inv_valid;
  wire [           M-1:0] dec_cmd_inv_pos0;
  wire [           M-1:0] dec_cmd_inv_pos1;
  wire [         NCH-1:0] dec_cmd_data;
  wire [    GD_RUN_W-1:0] dec_cmd_count;
  wire                    dec_cmd_compare;
  wire [        OUTW-1:0] dec_cmd_expected;
  wire                    dec_cmd_close;
  wire                    dec_cmd_flush;
  wire                    dec_cmd_abort;
  wire [       ERR_W-1:0] dec_err_event;
  wire                    dec_pattern_open;
  wire                    dec_unload_pending;

  // SLICE QUEUE WRITE
  wire                    ds_q_valid;
  wire [      KIND_W-1:0] ds_q_kind;
  wire [         NCH-1:0] ds_q_data;
  wire [    GD_RUN_W-1:0] ds_q_count;
  wire                    ds_q_compare;
  wire [        OUTW-1:0] ds_q_expected;
  wire                    ds_q_close;
  wire                    ds_q_flush;
  wire                    ds_q_abort;

  // SEQUENCER
  wire                    seq_credit_return;
  wire                    hs_start;
  wire                    hs_busy;
  wire                    hs_done;
  wire                    seq_mask_clear;
  wire                    seq_mask_load;
  wire [         NCH-1:0] seq_mask_data;
  wire                    seq_mask_commit;
  wire                    seq_unl_valid;
  wire [    GD_PAT_W-1:0] seq_unl_pattern;
  wire [    GD_LEN_W-1:0] seq_unl_cycle;
  wire                    seq_unl_compare;
  wire [        OUTW-1:0] seq_unl_expected;
  wire                    seq_busy;
  wire [             1:0] seq_state;
  wire [    GD_PAT_W-1:0] seq_pattern_count;
  wire                    seq_err_capture;

  // MASK AND COMPACTOR
  wire                    xm_shift;
  wire                    xm_valid;
  wire [         NCH-1:0] xm_data;
  wire [    GD_PAT_W-1:0] xm_pattern;
  wire [    GD_LEN_W-1:0] xm_cycle;
  wire                    xm_compare;
  wire [        OUTW-1:0] xm_expected;
  wire                    cmp_busy;
  wire                    cmp_syn_valid;
  wire [           M-1:0] cmp_syn_s1;
  wire [           M-1:0] cmp_syn_s3;
  wire [    GD_PAT_W-1:0] cmp_syn_pattern;
  wire [    GD_LEN_W-1:0] cmp_syn_cycle;

  // DIAGNOSIS
  wire                    dq_valid;
  wire [    GD_PAT_W-1:0] dq_pattern;
  wire [    GD_LEN_W-1:0] dq_cycle;
  wire [           M-1:0] dq_s1;
  wire [           M-1:0] dq_s3;
  wire [   GD_CHAN_W-1:0] dq_chains;
  wire                    dq_overflow;
  wire                    dd_pop;
  wire                    dd_busy;
  wire                    dd_rec_valid;
  wire [             1:0] dd_rec_kind;
  wire [    GD_PAT_W-1:0] dd_rec_pattern;
  wire [    GD_LEN_W-1:0] dd_rec_cycle;
  wire [   GD_CHAN_W-1:0] dd_rec_chain_a;
  wire [   GD_CHAN_W-1:0] dd_rec_chain_b;
  wire                    fl_ready;
  wire                    fl_pop;
  wire                    fl_head_valid;
  wire [             1:0] fl_head_kind;
  wire [    GD_PAT_W-1:0] fl_head_pattern;
  wire [    GD_LEN_W-1:0] fl_head_cycle;
  wire [   GD_CHAN_W-1:0] fl_head_chain_a;
  wire [   GD_CHAN_W-1:0] fl_head_chain_b;
  wire [GD_LOG_CNT_W-1:0] fl_count;
  wire                    fl_full;

  // CODEC IDLE
  // A new stream waits until the last shift has left the compactor.
  wire                    codec_idle;
  assign codec_idle = !seq_busy && !chain_shift_en && !xm_shift && !cmp_busy;

  // STREAM FRONT END
  gd_stream_fe #(
      .M(M)
  ) u_stream_fe (
      .clk                   (clk),
      .rst_n                 (codec_rst_n),
      .tst_en                (tst_en),
      .tst_in                (tst_in),
      .tst_ready             (tst_ready),
      .reg_chains            (reg_chains),
      .reg_length_m1         (reg_length_m1),
      .reg_channels_m1       (reg_channels_m1),
      .reg_width_m2          (reg_width_m2),
      .reg_depth_m1          (reg_depth_m1),
      .reg_cadence_m1        (reg_cadence_m1),
      .reg_diag_en           (reg_diag_en),
      .reg_capture_window    (reg_capture_window),
      .codec_idle            (codec_idle),
      .fe_open               (fe_open),
      .fe_start              (fe_start),
      .fe_stop               (fe_stop),
      .fe_chains             (fe_chains),
      .fe_active             (fe_active),
      .fe_length_m1          (fe_length_m1),
      .fe_depth_m1           (fe_depth_m1),
      .fe_cadence_m1         (fe_cadence_m1),
      .fe_diag_en            (fe_diag_en),
      .fe_capture_window     (fe_capture_window),
      .fe_width_m2           (fe_width_m2),
      .fe_window             (fe_window),
      .fe_occ                (fe_occ),
      .dec_take              (dec_take),
      .dec_rest              (dec_rest),
      .dec_close             (dec_close),
      .dec_format_valid      (dec_format_valid),
      .dec_format_channels_m1(dec_format_channels_m1),
      .dec_format_width_m2   (dec_format_width_m2)
  );

  // INDEX DECODER
  gd_index_dec #(
      .M(M)
  ) u_index_dec (
      .clk                   (clk),
      .rst_n                 (codec_rst_n),
      .fe_open               (fe_open),
      .fe_start              (fe_start),
      .fe_stop               (fe_stop),
      .fe_chains             (fe_chains),
      .fe_length_m1          (fe_length_m1),
      .fe_depth_m1           (fe_depth_m1),
      .fe_diag_en            (fe_diag_en),
      .fe_width_m2           (fe_width_m2),
      .fe_window             (fe_window),
      .fe_occ                (fe_occ),
      .dec_take              (dec_take),
      .dec_rest              (dec_rest),
      .dec_close             (dec_close),
      .dec_format_valid      (dec_format_valid),
      .dec_format_channels_m1(dec_format_channels_m1),
      .dec_format_width_m2   (dec_format_width_m2),
      .seq_credit_return     (seq_credit_return),
      .dec_cmd_valid         (dec_cmd_valid),
      .dec_cmd_op            (dec_cmd_op),
      .dec_cmd_index         (dec_cmd_index),
      .dec_cmd_inv_valid     (dec_cmd_inv_valid),
      .dec_cmd_inv_pos0      (dec_cmd_inv_pos0),
      .dec_cmd_inv_pos1      (dec_cmd_inv_pos1),
      .dec_cmd_data          (dec_cmd_data),
      .dec_cmd_count         (dec_cmd_count),
      .dec_cmd_compare       (dec_cmd_compare),
      .dec_cmd_expected      (dec_cmd_expected),
      .dec_cmd_close         (dec_cmd_close),
      .dec_cmd_flush         (dec_cmd_flush),
      .dec_cmd_abort         (dec_cmd_abort),
      .dec_err_event         (dec_err_event),
      .dec_pattern_open      (dec_pattern_open),
      .dec_unload_pending    (dec_unload_pending)
  );

  // DICTIONARY STORE
  gd_dict_store #(
      .M(M)
  ) u_dict_store (
      .clk              (clk),
      .rst_n            (codec_rst_n),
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
      .ds_q_abort       (ds_q_abort)
  );

  // SHIFT AND PATTERN SEQUENCER
  gd_shift_seq #(
      .M(M)
  ) u_shift_seq (
      .clk              (clk),
      .rst_n            (codec_rst_n),
      .fe_start         (fe_start),
      .fe_length_m1     (fe_length_m1),
      .fe_cadence_m1    (fe_cadence_m1),
      .fe_capture_window(fe_capture_window),
      .reg_pattern_clear(reg_pattern_clear),
      .ds_q_valid       (ds_q_valid),
      .ds_q_kind        (ds_q_kind),
      .ds_q_data        (ds_q_data),
      .ds_q_count       (ds_q_count),
      .ds_q_compare     (ds_q_compare),
      .ds_q_expected    (ds_q_expected),
      .ds_q_close       (ds_q_close),
      .ds_q_flush       (ds_q_flush),
      .ds_q_abort       (ds_q_abort),
      .seq_credit_return(seq_credit_return),
      .scan_in          (scan_in),
      .chain_shift_en   (chain_shift_en),
      .hs_start         (hs_start),
      .hs_busy          (hs_busy),
      .hs_done          (hs_done),
      .seq_mask_clear   (seq_mask_clear),
      .seq_mask_load    (seq_mask_load),
      .seq_mask_data    (seq_mask_data),
      .seq_mask_commit  (seq_mask_commit),
      .seq_unl_valid    (seq_unl_valid),
      .seq_unl_pattern  (seq_unl_pattern),
      .seq_unl_cycle    (seq_unl_cycle),
      .seq_unl_compare  (seq_unl_compare),
      .seq_unl_expected (seq_unl_expected),
      .seq_busy         (seq_busy),
      .seq_state        (seq_state),
      .seq_pattern_count(seq_pattern_count),
      .seq_err_capture  (seq_err_capture)
  );

  // CAPTURE HANDSHAKE
  gd_capture_hs u_capture_hs (
      .clk            (clk),
      .rst_n          (hs_rst_n),
      .hs_start       (hs_start),
      .hs_busy        (hs_busy),
      .hs_done        (hs_done),
      .occ_capture_req(occ_capture_req),
      .occ_capture_ack(occ_capture_ack)
  );

  // X-MASK AND OBSERVE SELECT
  gd_xmask #(
      .M(M)
  ) u_xmask (
      .clk             (clk),
      .rst_n           (codec_rst_n),
      .fe_active       (fe_active),
      .seq_mask_clear  (seq_mask_clear),
      .seq_mask_load   (seq_mask_load),
      .seq_mask_data   (seq_mask_data),
      .seq_mask_commit (seq_mask_commit),
      .chain_shift_en  (chain_shift_en),
      .seq_unl_valid   (seq_unl_valid),
      .seq_unl_pattern (seq_unl_pattern),
      .seq_unl_cycle   (seq_unl_cycle),
      .seq_unl_compare (seq_unl_compare),
      .seq_unl_expected(seq_unl_expected),
      .scan_out        (scan_out),
      .xm_shift        (xm_shift),
      .xm_valid        (xm_valid),
      .xm_data         (xm_data),
      .xm_pattern      (xm_pattern),
      .xm_cycle        (xm_cycle),
      .xm_compare      (xm_compare),
      .xm_expected     (xm_expected)
  );

  // BCH COMPACTOR
  gd_bch_compactor #(
      .M(M)
  ) u_bch_compactor (
      .clk            (clk),
      .rst_n          (codec_rst_n),
      .xm_shift       (xm_shift),
      .xm_valid       (xm_valid),
      .xm_data        (xm_data),
      .xm_pattern     (xm_pattern),
      .xm_cycle       (xm_cycle),
      .xm_compare     (xm_compare),
      .xm_expected    (xm_expected),
      .tst_out        (tst_out),
      .tst_out_valid  (tst_out_valid),
      .cmp_busy       (cmp_busy),
      .cmp_syn_valid  (cmp_syn_valid),
      .cmp_syn_s1     (cmp_syn_s1),
      .cmp_syn_s3     (cmp_syn_s3),
      .cmp_syn_pattern(cmp_syn_pattern),
      .cmp_syn_cycle  (cmp_syn_cycle)
  );

  // SYNDROME QUEUE
  gd_diag_queue #(
      .M(M)
  ) u_diag_queue (
      .clk            (clk),
      .rst_n          (codec_rst_n),
      .fe_chains      (fe_chains),
      .cmp_syn_valid  (cmp_syn_valid),
      .cmp_syn_s1     (cmp_syn_s1),
      .cmp_syn_s3     (cmp_syn_s3),
      .cmp_syn_pattern(cmp_syn_pattern),
      .cmp_syn_cycle  (cmp_syn_cycle),
      .dq_valid       (dq_valid),
      .dq_pattern     (dq_pattern),
      .dq_cycle       (dq_cycle),
      .dq_s1          (dq_s1),
      .dq_s3          (dq_s3),
      .dq_chains      (dq_chains),
      .dd_pop         (dd_pop),
      .dq_overflow    (dq_overflow)
  );

  // FAILING-CHAIN DECODER
  gd_diag_decoder #(
      .M(M)
  ) u_diag_decoder (
      .clk           (clk),
      .rst_n         (codec_rst_n),
      .dq_valid      (dq_valid),
      .dq_pattern    (dq_pattern),
      .dq_cycle      (dq_cycle),
      .dq_s1         (dq_s1),
      .dq_s3         (dq_s3),
      .dq_chains     (dq_chains),
      .dd_pop        (dd_pop),
      .fl_ready      (fl_ready),
      .dd_rec_valid  (dd_rec_valid),
      .dd_rec_kind   (dd_rec_kind),
      .dd_rec_pattern(dd_rec_pattern),
      .dd_rec_cycle  (dd_rec_cycle),
      .dd_rec_chain_a(dd_rec_chain_a),
      .dd_rec_chain_b(dd_rec_chain_b),
      .dd_busy       (dd_busy)
  );

  // FAIL LOG
  gd_fail_log u_fail_log (
      .clk              (clk),
      .rst_n            (apb_rst_n),
      .rst_early_n      (apb_rst_early_n),
      .codec_rst_early_n(codec_rst_early_n),
      .dd_rec_valid     (dd_rec_valid),
      .dd_rec_kind      (dd_rec_kind),
      .dd_rec_pattern   (dd_rec_pattern),
      .dd_rec_cycle     (dd_rec_cycle),
      .dd_rec_chain_a   (dd_rec_chain_a),
      .dd_rec_chain_b   (dd_rec_chain_b),
      .fl_ready         (fl_ready),
      .fl_pop           (fl_pop),
      .fl_clear         (reg_log_clear),
      .fl_head_valid    (fl_head_valid),
      .fl_head_kind     (fl_head_kind),
      .fl_head_pattern  (fl_head_pattern),
      .fl_head_cycle    (fl_head_cycle),
      .fl_head_chain_a  (fl_head_chain_a),
      .fl_head_chain_b  (fl_head_chain_b),
      .fl_count         (fl_count),
      .fl_full          (fl_full)
  );

  // APB REGISTERS
  gd_apb_regs #(
      .M(M)
  ) u_apb_regs (
      .clk               (clk),
      .rst_n             (apb_rst_n),
      .codec_rst_n       (codec_rst_n),
      .codec_rst_early_n (codec_rst_early_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .reg_chains        (reg_chains),
      .reg_length_m1     (reg_length_m1),
      .reg_channels_m1   (reg_channels_m1),
      .reg_width_m2      (reg_width_m2),
      .reg_depth_m1      (reg_depth_m1),
      .reg_cadence_m1    (reg_cadence_m1),
      .reg_diag_en       (reg_diag_en),
      .reg_capture_window(reg_capture_window),
      .reg_log_clear     (reg_log_clear),
      .reg_pattern_clear (reg_pattern_clear),
      .fe_open           (fe_open),
      .dec_pattern_open  (dec_pattern_open),
      .dec_unload_pending(dec_unload_pending),
      .seq_state         (seq_state),
      .seq_pattern_count (seq_pattern_count),
      .dd_busy           (dd_busy || dq_valid),
      .dec_err_event     (dec_err_event),
      .seq_err_capture   (seq_err_capture),
      .dq_overflow       (dq_overflow),
      .fl_head_valid     (fl_head_valid),
      .fl_head_kind      (fl_head_kind),
      .fl_head_pattern   (fl_head_pattern),
      .fl_head_cycle     (fl_head_cycle),
      .fl_head_chain_a   (fl_head_chain_a),
      .fl_head_chain_b   (fl_head_chain_b),
      .fl_count          (fl_count),
      .fl_full           (fl_full),
      .fl_pop            (fl_pop),
      .irq               (irq)
  );

endmodule
