// Bound assertions of the logic BIST sequencer and of chain ownership at the controller pins.
module gd_lb_seq_chk #(
    parameter integer M = 9,
    parameter integer RUN_CONFIG_W = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        hs_rst_n,
    input logic        reg_rst_n,
    input logic [12:0] reg_length_m1,
    input logic [ 2:0] reg_cadence_m1,
    input logic [ 9:0] reg_window,
    input logic        reg_stop_on_fail,
    input logic        reg_start,
    input logic        reg_abort,
    input logic        seq_fetch_first,
    input logic        seq_fetch_next,
    input logic        prog_fetch_done,
    input logic        seq_shift,
    input logic        seq_flush,
    input logic        seq_unload,
    input logic [12:0] seq_unload_cycle,
    input logic        seq_misr_clear,
    input logic        hs_start,
    input logic        hs_busy,
    input logic        hs_done,
    input logic        lb_chain_sel,
    input logic        lb_req_sel,
    input logic        seq_busy,
    input logic [ 2:0] seq_state,
    input logic [ 3:0] seq_err_event,
    input logic        seq_cmp_valid,
    input logic        seq_cmp_fail,
    input logic        seq_run_end,
    input logic        seq_run_complete,
    input logic [RUN_CONFIG_W-1:0] run_config
);

  `include "gd_lb_params.vh"

  localparam integer GAP_W = 4;
  localparam integer SHIFTS_W = LB_LEN_W + 1;  // 0 to L
  localparam integer AGE_W = 12;
  localparam [GAP_W-1:0] GAP_MAX = LB_SINCE_MAX[GAP_W-1:0];
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [LB_LIMIT_W:0] ABORT_BOUND = LB_LIMIT[LB_LIMIT_W:0];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The resets only disable the properties here, they are not flopped.
  /* verilator lint_off SYNCASYNCNET */

  // RUN CONFIGURATION COPY
  logic [LB_LEN_W-1:0] length_m1_ref;
  logic [LB_CAD_W-1:0] cadence_m1_ref;
  logic [LB_WIN_W-1:0] window_ref;
  logic                start_ok;

  assign start_ok = reg_start && !seq_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_m1_ref  <= '0;
      cadence_m1_ref <= '0;
      window_ref     <= '0;
    end else if (start_ok) begin
      length_m1_ref  <= reg_length_m1;
      cadence_m1_ref <= reg_cadence_m1;
      window_ref     <= reg_window;
    end
  end

  // RESET STATE OF THE RUN CONFIGURATION
  // Until the first start after a reset the captured configuration must read as reset, so the
  // idle controller leaves reset in one known state.
  logic started_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else if (start_ok) started_q <= 1'b1;
  end

  a_run_config_reset :
  assert property (!started_q |-> run_config == '0);

  // REFERENCE SCHEDULE STATE
  logic [   GAP_W-1:0] gap_q;  // cycles since the last shift decision, saturating
  logic                idle_seen_q;
  logic                abort_q;
  logic                abort_pending;
  logic                open_q;
  logic                capture_open_q;  // a capture of this run has not completed
  logic                fetching_q;
  logic [SHIFTS_W-1:0] shifts_q;  // shifts since the last capture or fetch
  logic                unload_ref_q;
  logic                after_capture_q;
  logic                flush_seen_q;
  logic [   AGE_W-1:0] capture_age_q;
  logic                done_in_window_q;
  logic [LB_LIMIT_W:0] abort_age_q;
  logic [         3:0] compare_pipe_q;
  logic                last_flush;
  logic                gap_ready;

  assign abort_pending = seq_busy && (abort_q || !reg_rst_n);
  assign gap_ready = (gap_q == {1'b0, cadence_m1_ref} + 4'd1);
  assign last_flush = seq_shift && seq_flush && (shifts_q == {1'b0, length_m1_ref});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q            <= GAP_MAX;
      idle_seen_q      <= 1'b0;
      abort_q          <= 1'b0;
      fetching_q       <= 1'b0;
      shifts_q         <= '0;
      unload_ref_q     <= 1'b0;
      after_capture_q  <= 1'b0;
      flush_seen_q     <= 1'b0;
      capture_age_q    <= AGE_MAX;
      done_in_window_q <= 1'b0;
      abort_age_q      <= '0;
      compare_pipe_q   <= '0;
      capture_open_q   <= 1'b0;
    end else begin
      if (start_ok) gap_q <= GAP_MAX;
      else if (seq_shift) gap_q <= 4'd1;
      else if (gap_q != GAP_MAX) gap_q <= gap_q + 4'd1;

      if (start_ok) idle_seen_q <= 1'b0;
      else if (seq_busy && !hs_busy) idle_seen_q <= 1'b1;

      if (!seq_busy || seq_run_end) abort_q <= 1'b0;
      else if (reg_abort || !reg_rst_n) abort_q <= 1'b1;

      if (seq_fetch_first || seq_fetch_next) fetching_q <= 1'b1;
      else if (prog_fetch_done || seq_run_end) fetching_q <= 1'b0;

      if (hs_start || seq_misr_clear || start_ok) shifts_q <= '0;
      else if (seq_shift) shifts_q <= shifts_q + 1'b1;

      if (seq_misr_clear || start_ok) unload_ref_q <= 1'b0;
      else if (hs_start) unload_ref_q <= 1'b1;

      if (hs_start) after_capture_q <= 1'b1;
      else if (seq_shift || start_ok) after_capture_q <= 1'b0;

      if (seq_misr_clear || start_ok || hs_start) flush_seen_q <= 1'b0;
      else if (seq_flush) flush_seen_q <= 1'b1;

      if (hs_start) capture_age_q <= {{(AGE_W - 1) {1'b0}}, 1'b1};
      else if (capture_age_q != AGE_MAX) capture_age_q <= capture_age_q + 1'b1;

      if (hs_start) done_in_window_q <= 1'b0;
      else if (hs_done && capture_age_q <= {2'b0, window_ref}) done_in_window_q <= 1'b1;

      if (!abort_pending) abort_age_q <= '0;
      else if (abort_age_q <= ABORT_BOUND) abort_age_q <= abort_age_q + 1'b1;

      compare_pipe_q <= seq_run_end ? 4'd0 : {compare_pipe_q[2:0], last_flush};

      if (hs_start) capture_open_q <= 1'b1;
      else if (hs_done || start_ok) capture_open_q <= 1'b0;
    end
  end

  // The open handshake lives in the reset domain of the handshake itself.
  always @(posedge clk or negedge hs_rst_n) begin
    if (!hs_rst_n) open_q <= 1'b0;
    else if (hs_start && !hs_busy) open_q <= 1'b1;
    else if (hs_done) open_q <= 1'b0;
  end

  // HANDSHAKE BEFORE SHIFTS AND REQUESTS
  a_shift_handshake_idle :
  assert property (seq_shift |-> !hs_busy);

  a_start_handshake_idle :
  assert property (hs_start |-> !hs_busy);

  a_fetch_first_handshake_idle :
  assert property (seq_fetch_first |-> !hs_busy);

  a_idle_since_start :
  assert property (seq_shift || hs_start |-> idle_seen_q);

  // CADENCE AND SCHEDULE
  a_shift_cadence :
  assert property (seq_shift |-> gap_q > {1'b0, cadence_m1_ref});

  a_capture_cadence :
  assert property (hs_start |-> gap_q > {1'b0, cadence_m1_ref});

  a_shift_first_allowed :
  assert property (seq_busy && !abort_pending && !fetching_q && !after_capture_q && gap_ready &&
                   shifts_q != '0 && shifts_q <= {1'b0, length_m1_ref} |-> seq_shift);

  a_capture_at_point :
  assert property (seq_busy && !abort_pending && !flush_seen_q && gap_ready && !hs_busy &&
                   !seq_err_event[LB_ERR_CLOCK] && shifts_q == {1'b0, length_m1_ref} + 1'b1 |-> hs_start);

  a_capture_after_load :
  assert property (hs_start |-> shifts_q == {1'b0, length_m1_ref} + 1'b1 && !flush_seen_q);

  a_no_shift_in_window :
  assert property (seq_shift && after_capture_q |-> capture_age_q > {2'b0, window_ref});

  a_shift_after_window :
  assert property (seq_busy && !abort_pending && after_capture_q && done_in_window_q &&
                   capture_age_q == {2'b0, window_ref} + 1'b1 |-> seq_shift);

  a_timeout_event :
  assert property (seq_err_event[LB_ERR_TIMEOUT] == (seq_busy && after_capture_q && !done_in_window_q &&
                                                     capture_age_q == {2'b0, window_ref} + 1'b1));

  // FETCH
  a_no_shift_while_fetching :
  assert property (fetching_q |-> !seq_shift && !hs_start);

  a_fetch_one_kind :
  assert property (!(seq_fetch_first && seq_fetch_next));

  a_fetch_next_at_compare :
  assert property (seq_fetch_next |-> seq_cmp_valid);

  a_misr_clear_on_done :
  assert property (seq_misr_clear |-> prog_fetch_done && fetching_q && !seq_shift);

  // UNLOAD TAGS
  a_flush_is_unload :
  assert property (seq_flush |-> seq_shift && seq_unload);

  a_unload_is_shift :
  assert property (seq_unload |-> seq_shift);

  a_unload_after_capture :
  assert property (seq_shift |-> seq_unload == unload_ref_q);

  a_unload_cycle :
  assert property (seq_unload |-> {1'b0, seq_unload_cycle} == shifts_q);

  a_compare_after_flush :
  assert property (seq_cmp_valid == compare_pipe_q[3]);

  a_compare_fail_valid :
  assert property (seq_cmp_fail |-> seq_cmp_valid);

  // OWNERSHIP
  a_chain_sel_is_busy :
  assert property (lb_chain_sel == seq_busy);

  a_chain_sel_after_shift :
  assert property (seq_shift |=> lb_chain_sel);

  a_req_sel_after_start :
  assert property (hs_start |=> lb_req_sel);

  a_req_sel_while_open :
  assert property (lb_req_sel == (seq_busy || open_q));

  // ABORT
  a_abort_ends_now :
  assert property (abort_pending && !open_q |-> seq_run_end);

  a_abort_ends_at_done :
  assert property (abort_pending && hs_done |-> seq_run_end);

  a_capture_completes_first :
  assert property (seq_run_end && capture_open_q && !hs_done |-> seq_err_event[LB_ERR_CLOCK]);

  a_abort_bound :
  assert property (abort_age_q < ABORT_BOUND);

  // BUSY AND RUN END
  a_start_when_idle :
  assert property (reg_start |-> !seq_busy);

  a_busy_from_start :
  assert property ($rose(seq_busy) |-> $past(reg_start));

  a_end_while_busy :
  assert property (seq_run_end |-> seq_busy);

  a_end_clears_busy :
  assert property (seq_run_end |=> !seq_busy);

  a_busy_until_end :
  assert property ($fell(seq_busy) |-> $past(seq_run_end));

  a_state_idle :
  assert property ((seq_state == LB_ST_IDLE) == !seq_busy);

  // STATE FIELD ALONG THE SCHEDULE
  a_state_fetch :
  assert property ((seq_fetch_first || seq_fetch_next) && !seq_run_end |=> seq_state == LB_ST_FETCH);

  a_state_first_load :
  assert property (seq_misr_clear && !seq_run_end |=> seq_state == LB_ST_SHIFT);

  a_state_at_shift :
  assert property (seq_shift |-> seq_state == (seq_flush ? LB_ST_FLUSH : LB_ST_SHIFT));

  a_state_after_load :
  assert property (seq_shift && !seq_flush && shifts_q == {1'b0, length_m1_ref} |=>
                   seq_state == LB_ST_CAPTURE);

  a_state_capture_begin :
  assert property (hs_start |-> seq_state == LB_ST_CAPTURE);

  a_state_in_capture :
  assert property (seq_busy && after_capture_q &&
                   (capture_age_q <= {2'b0, window_ref} || capture_open_q) |->
                   seq_state == (abort_q ? LB_ST_STOP : LB_ST_CAPTURE));

  a_state_drain :
  assert property (seq_busy && (compare_pipe_q != '0 || seq_cmp_valid) |->
                   seq_state == LB_ST_COMPARE);

  a_complete_at_end :
  assert property (seq_run_complete |-> seq_run_end && seq_cmp_valid && !abort_pending);

  a_events_while_busy :
  assert property (seq_err_event != '0 |-> seq_busy);

  a_fatal_events_end :
  assert property (seq_err_event[LB_ERR_PROGRAM] || seq_err_event[LB_ERR_CLOCK] ||
                   seq_err_event[LB_ERR_ABORTED] |-> seq_run_end);

  a_no_program_event_on_abort :
  assert property (seq_err_event[LB_ERR_PROGRAM] |-> !abort_pending);

  a_aborted_event :
  assert property (seq_err_event[LB_ERR_ABORTED] == (seq_run_end && abort_pending));

  a_no_action_at_end :
  assert property (seq_run_end && abort_pending |-> !seq_shift && !hs_start && !seq_fetch_first &&
                   !seq_fetch_next);

  // END CAUSES
  c_end_complete :
  cover property (seq_run_end && seq_run_complete);

  c_end_stop_on_fail :
  cover property (seq_run_end && seq_cmp_fail && reg_stop_on_fail && !seq_run_complete &&
                  !abort_pending);

  c_end_program :
  cover property (seq_run_end && seq_err_event[LB_ERR_PROGRAM]);

  c_end_clock :
  cover property (seq_run_end && seq_err_event[LB_ERR_CLOCK]);

  c_end_aborted :
  cover property (seq_run_end && seq_err_event[LB_ERR_ABORTED] && !open_q);

  c_end_aborted_at_done :
  cover property (seq_run_end && seq_err_event[LB_ERR_ABORTED] && hs_done);

  c_end_register_reset :
  cover property (seq_run_end && !reg_rst_n);

  c_capture_timeout :
  cover property (seq_err_event[LB_ERR_TIMEOUT]);

  c_ending_state :
  cover property (seq_state == LB_ST_STOP);

  /* verilator lint_on SYNCASYNCNET */

endmodule

// Ownership as seen at the pins of the controller.
// This second module is bound into the top, where the request and the shift
// enable of the other units are visible. Its name differs from the file name.
/* verilator lint_off DECLFILENAME */
module gd_lb_own_chk (
    input logic clk,
    input logic hs_rst_n,
    input logic lb_shift_en,
    input logic lb_chain_sel,
    input logic lb_capture_req,
    input logic lb_req_sel
);

  default clocking cb @(posedge clk);
  endclocking

  // The handshake is cleared only while both domains are in reset, and the rules
  // must also hold while one domain alone is in reset. The synchronized reset is
  // used because the pins lead it by three clocks.
  default disable iff (!hs_rst_n);

  // REQUEST AND SHIFT OWNERSHIP
  a_req_sel_covers_req :
  assert property (lb_capture_req |-> lb_req_sel);

  a_chain_sel_covers_shift :
  assert property (lb_shift_en |-> lb_chain_sel);

  a_req_sel_covers_chain_sel :
  assert property (lb_chain_sel |-> lb_req_sel);

  a_req_kept_with_owner :
  assert property (lb_capture_req && lb_req_sel |=> lb_req_sel);

endmodule
/* verilator lint_on DECLFILENAME */

bind gd_lb_seq gd_lb_seq_chk #(
    .M(M),
    .RUN_CONFIG_W(LB_NCH + LB_ADDR_W + LB_LEN_W + 1 + LB_CAD_W + LB_WIN_W)
) u_lb_seq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .hs_rst_n        (hs_rst_n),
    .reg_rst_n       (reg_rst_n),
    .reg_length_m1   (reg_length_m1),
    .reg_cadence_m1  (reg_cadence_m1),
    .reg_window      (reg_window),
    .reg_stop_on_fail(reg_stop_on_fail),
    .reg_start       (reg_start),
    .reg_abort       (reg_abort),
    .seq_fetch_first (seq_fetch_first),
    .seq_fetch_next  (seq_fetch_next),
    .prog_fetch_done (prog_fetch_done),
    .seq_shift       (seq_shift),
    .seq_flush       (seq_flush),
    .seq_unload      (seq_unload),
    .seq_unload_cycle(seq_unload_cycle),
    .seq_misr_clear  (seq_misr_clear),
    .hs_start        (hs_start),
    .hs_busy         (hs_busy),
    .hs_done         (hs_done),
    .lb_chain_sel    (lb_chain_sel),
    .lb_req_sel      (lb_req_sel),
    .seq_busy        (seq_busy),
    .seq_state       (seq_state),
    .seq_err_event   (seq_err_event),
    .seq_cmp_valid   (seq_cmp_valid),
    .seq_cmp_fail    (seq_cmp_fail),
    .seq_run_end     (seq_run_end),
    .seq_run_complete(seq_run_complete),
    .run_config      ({active_q, start_addr_q, length_m2_q, length_one_q, cadence_m1_q, window_m1_q})
);

bind gd_lbist gd_lb_own_chk u_lb_own_chk (
    .clk           (clk),
    .hs_rst_n      (hs_rst_n),
    .lb_shift_en   (lb_shift_en),
    .lb_chain_sel  (lb_chain_sel),
    .lb_capture_req(lb_capture_req),
    .lb_req_sel    (lb_req_sel)
);
