// Bound assertions of the APB register file.
module gd_apb_regs_chk #(
    parameter integer M = 9
) (
    input wire        clk,
    input wire        rst_n,
    input wire        codec_rst_n,
    input wire        codec_rst_early_n,
    input wire [ 9:0] paddr_word,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [ 6:0] pwdata_err,
    input wire        pstrb_low,
    input wire        pready,
    input wire [31:0] prdata,
    input wire        pslverr,
    input wire [ 8:0] reg_chains,
    input wire [12:0] reg_length_m1,
    input wire [ 3:0] reg_channels_m1,
    input wire [ 2:0] reg_width_m2,
    input wire [ 7:0] reg_depth_m1,
    input wire [ 2:0] reg_cadence_m1,
    input wire        reg_diag_en,
    input wire [ 9:0] reg_capture_window,
    input wire        reg_log_clear,
    input wire        reg_pattern_clear,
    input wire [ 6:0] dec_err_event,
    input wire        seq_err_capture,
    input wire        dq_overflow,
    input wire        fl_head_valid,
    input wire [ 6:0] fl_count,
    input wire        fl_pop,
    input wire        irq,
    input wire [ 6:0] err_q,
    input wire [ 9:0] irq_en_q,
    input wire [31:0] overflow_q,
    input wire        log_armed_q,
    input wire        overflow_clear_q
);

  `include "gd_params.vh"

  // TRANSFER DECODE
  localparam [9:0] LAST_INDEX = ADDR_IRQ_STATUS[11:2];

  wire        access;
  wire        write_err;
  wire        read_head0;
  wire        read_head1;
  wire [ 6:0] err_event;
  wire [ 6:0] err_clear;
  wire [ 9:0] irq_pending;
  wire [50:0] mode_all;

  assign access = psel && penable;
  assign write_err = access && pwrite && !pslverr && (paddr_word == ADDR_ERR[11:2]);
  assign read_head0 = access && !pwrite && !pslverr && (paddr_word == ADDR_LOG_HEAD0[11:2]);
  assign read_head1 = access && !pwrite && !pslverr && (paddr_word == ADDR_LOG_HEAD1[11:2]);
  assign err_event = codec_rst_early_n ? (dec_err_event | {seq_err_capture, 6'd0}) : 7'd0;
  assign err_clear = write_err && pstrb_low ? pwdata_err : 7'd0;
  assign irq_pending = {|overflow_q, |fl_count, 1'b0, err_q} & irq_en_q;
  assign mode_all = {
    reg_chains,
    reg_length_m1,
    reg_channels_m1,
    reg_width_m2,
    reg_depth_m1,
    reg_cadence_m1,
    reg_diag_en,
    reg_capture_window
  };

  // APB RESPONSE
  ap_ready :
  assert property (@(posedge clk) pready);

  ap_idle_quiet :
  assert property (@(posedge clk) !access |-> !pslverr && prdata == 32'd0);

  ap_error_data :
  assert property (@(posedge clk) pslverr |-> prdata == 32'd0);

  ap_unmapped :
  assert property (@(posedge clk) access && paddr_word > LAST_INDEX |-> pslverr);

  ap_status_in_reset :
  assert property (@(posedge clk)
      access && !pwrite && paddr_word == ADDR_STATUS[11:2] && !codec_rst_n |-> pslverr);

  // MODE REGISTERS
  wire chains_legal;

  generate
    if (NCH < 511) begin : g_chains_bound
      assign chains_legal = 32'(reg_chains) >= N_MIN && 32'(reg_chains) <= NCH;
    end else begin : g_chains_full
      assign chains_legal = 32'(reg_chains) >= N_MIN;
    end
  endgenerate

  ap_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      chains_legal && reg_width_m2 != 3'd7 && 32'(reg_capture_window) >= GD_CAPW_MIN);

  // CONTROL PULSES
  ap_log_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_log_clear |=> !reg_log_clear);

  ap_pattern_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_pattern_clear |=> !reg_pattern_clear);

  ap_pattern_clear_codec_up :
  assert property (@(posedge clk) reg_pattern_clear |-> codec_rst_n);

  // A clear accepted in the last cycle before a register reset still reaches the sequencer.
  wire pattern_clear_taken;

  assign pattern_clear_taken = access && pwrite && !pslverr && (paddr_word == ADDR_CTRL[11:2]) &&
      pwdata_err[2] && pstrb_low && codec_rst_early_n;

  ap_pattern_clear_taken :
  assert property (@(posedge clk) disable iff (!codec_rst_n) pattern_clear_taken |=> reg_pattern_clear);

  // PREVIOUS CYCLE
  reg        active_prev;
  reg [ 6:0] err_prev;
  reg [ 6:0] err_event_prev;
  reg [ 6:0] err_clear_prev;
  reg [31:0] overflow_prev;
  reg        overflow_event_prev;
  reg        overflow_clear_prev;
  reg        refused_prev;
  reg [50:0] mode_prev;
  reg [ 9:0] irq_en_prev;
  reg        armed_prev;

  always @(posedge clk) begin
    active_prev         <= rst_n;
    refused_prev        <= access && pwrite && pslverr;
    mode_prev           <= mode_all;
    irq_en_prev         <= irq_en_q;
    armed_prev          <= log_armed_q;
    err_prev            <= err_q;
    err_event_prev      <= err_event;
    err_clear_prev      <= err_clear;
    overflow_prev       <= overflow_q;
    overflow_event_prev <= dq_overflow && codec_rst_early_n;
    overflow_clear_prev <= overflow_clear_q;
  end

  // REFUSED WRITES
  ap_refused_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_prev && refused_prev |-> mode_all == mode_prev && irq_en_q == irq_en_prev);

  ap_refused_write_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_prev && refused_prev |-> !reg_log_clear && !reg_pattern_clear && !overflow_clear_q);

  // STICKY ERRORS
  ap_err_event_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_prev |-> (err_q & err_event_prev) == err_event_prev);

  ap_err_only_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_prev |-> (err_prev & ~err_q & ~err_clear_prev) == 7'd0);

  // OVERFLOW COUNT
  ap_overflow_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_prev && overflow_clear_prev |-> overflow_q == {31'd0, overflow_event_prev});

  ap_overflow_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_prev && !overflow_clear_prev && overflow_event_prev && overflow_prev != 32'hFFFF_FFFF
      |-> overflow_q == overflow_prev + 32'd1);

  ap_overflow_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_prev && !overflow_clear_prev && overflow_prev == 32'hFFFF_FFFF
      |-> overflow_q == 32'hFFFF_FFFF);

  ap_overflow_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_prev && !overflow_clear_prev && !overflow_event_prev |-> overflow_q == overflow_prev);

  // FAIL-LOG POP
  reg pop_due_prev;
  reg arm_due_prev;
  reg irq_due_prev;

  always @(posedge clk) begin
    pop_due_prev <= read_head1 && log_armed_q;
    arm_due_prev <= read_head0 && fl_head_valid;
    irq_due_prev <= |irq_pending;
  end

  ap_pop_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) active_prev |-> fl_pop == pop_due_prev);

  ap_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fl_pop |-> fl_head_valid);

  ap_arm_from_head0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_prev && log_armed_q && !armed_prev |-> arm_due_prev);

  ap_armed_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) log_armed_q |-> fl_head_valid);

  ap_unarmed_head1_zero :
  assert property (@(posedge clk) disable iff (!rst_n) read_head1 && !log_armed_q |-> prdata == 32'd0);

  // INTERRUPT
  ap_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) active_prev |-> irq == irq_due_prev);

endmodule

bind gd_apb_regs gd_apb_regs_chk #(
    .M(M)
) u_gd_apb_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .codec_rst_n       (codec_rst_n),
    .codec_rst_early_n (codec_rst_early_n),
    .paddr_word        (paddr[11:2]),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata_err        (pwdata[6:0]),
    .pstrb_low         (pstrb[0]),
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
    .dec_err_event     (dec_err_event),
    .seq_err_capture   (seq_err_capture),
    .dq_overflow       (dq_overflow),
    .fl_head_valid     (fl_head_valid),
    .fl_count          (fl_count),
    .fl_pop            (fl_pop),
    .irq               (irq),
    .err_q             (err_q),
    .irq_en_q          (irq_en_q),
    .overflow_q        (overflow_q),
    .log_armed_q       (log_armed_q),
    .overflow_clear_q  (overflow_clear_q)
);
