// Phase, pattern and shift sequencer of the logic BIST controller, with capture handshake and chain ownership.
module gd_lb_seq #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,     // controller domain
    input wire hs_rst_n,  // both resets together
    input wire reg_rst_n, // register domain, seen as an abort

    // CONFIGURATION AND CONTROL
    input wire [ 8:0] reg_chains,
    input wire [12:0] reg_length_m1,
    input wire [ 2:0] reg_cadence_m1,
    input wire [ 9:0] reg_window,
    input wire [ 7:0] reg_start_addr,
    input wire        reg_stop_on_fail,
    input wire        reg_start,
    input wire        reg_abort,

    // RUN CONFIGURATION
    output wire [(1<<M)-2:0] seq_active,
    output wire [       7:0] seq_start_addr,

    // FETCH
    output wire        seq_fetch_first,
    output wire        seq_fetch_next,
    output wire        seq_abort_pending,
    input  wire        prog_fetch_done,
    input  wire        prog_fetch_error,
    input  wire        prog_phase_last,
    input  wire [23:0] prog_count_m1,

    // CHAIN INPUTS AND UNLOAD
    output wire        seq_shift,
    output wire        seq_flush,
    output wire        seq_unload,
    output wire [12:0] seq_unload_cycle,
    output wire        seq_misr_clear,
    input  wire        misr_equal,

    // CAPTURE HANDSHAKE
    output wire hs_start,
    input  wire hs_busy,
    input  wire hs_done,

    // OWNERSHIP
    output wire lb_chain_sel,
    output wire lb_req_sel,

    // STATUS AND EVENTS
    output wire        seq_busy,
    output wire [ 2:0] seq_state,
    output wire [ 7:0] seq_phase,
    output wire [23:0] seq_pattern,
    output wire [ 3:0] seq_err_event,
    output wire        seq_cmp_valid,
    output wire        seq_cmp_fail,
    output wire        seq_run_end,
    output wire        seq_run_complete
);

  `include "gd_lb_params.vh"

  // SEQUENCER STATES
  localparam integer SEQ_W = 4;
  localparam [SEQ_W-1:0] S_IDLE = 4'd0;
  localparam [SEQ_W-1:0] S_WAIT = 4'd1;
  localparam [SEQ_W-1:0] S_FETCH = 4'd2;
  localparam [SEQ_W-1:0] S_SHIFT = 4'd3;
  localparam [SEQ_W-1:0] S_CAPTURE_WAIT = 4'd4;  // load done, capture not begun
  localparam [SEQ_W-1:0] S_CAPTURE = 4'd5;  // capture begun, window running
  localparam [SEQ_W-1:0] S_FLUSH = 4'd6;
  localparam [SEQ_W-1:0] S_DRAIN = 4'd7;
  localparam [SEQ_W-1:0] S_COMPARE = 4'd8;

  // COUNTER SIZES AND CONSTANTS
  localparam integer SINCE_W = 4;
  localparam integer DRAIN_W = 2;
  localparam [SINCE_W-1:0] SINCE_MAX = LB_SINCE_MAX[SINCE_W-1:0];
  localparam [SINCE_W-1:0] SINCE_ONE = 1;
  localparam [LB_LEN_W-1:0] LEN_ONE = 1;
  localparam [LB_WIN_W-1:0] WIN_ONE = 1;
  localparam [LB_LIMIT_W-1:0] LIMIT_ONE = 1;
  localparam [LB_LIMIT_W-1:0] LIMIT_END = LB_LIMIT[LB_LIMIT_W-1:0];
  localparam [DRAIN_W-1:0] DRAIN_ONE = 1;
  localparam [DRAIN_W-1:0] DRAIN_LAST = 2;  // compare follows the third drain cycle
  localparam [LB_COUNT_W-1:0] PATTERN_ONE = 1;
  localparam [LB_PHASE_W-1:0] PHASE_ONE = 1;

  // RUN CONFIGURATION
  reg  [    LB_NCH-1:0] active_q;
  reg  [ LB_ADDR_W-1:0] start_addr_q;
  reg  [  LB_LEN_W-1:0] length_m2_q;  // L - 2, so the last shift is flagged from a register
  reg                   length_one_q;
  reg  [  LB_CAD_W-1:0] cadence_m1_q;
  reg  [  LB_WIN_W-1:0] window_m1_q;

  // SEQUENCER STATE
  reg  [     SEQ_W-1:0] state_q;
  reg  [     SEQ_W-1:0] state_next;
  reg                   busy_q;
  reg                   abort_q;
  reg  [   SINCE_W-1:0] since_q;
  reg  [   SINCE_W-1:0] since_next;
  reg                   since_ok_q;  // since >= cadence
  reg  [  LB_LEN_W-1:0] count_q;  // shift within the load, unload cycle
  reg                   count_last_q;
  reg                   unload_q;  // the load also unloads the previous pattern
  reg                   final_capture_q;
  reg  [LB_LIMIT_W-1:0] limit_q;
  reg  [  LB_WIN_W-1:0] window_q;
  reg                   window_end_q;  // cycle a + W
  reg                   done_seen_q;
  reg                   late_q;
  reg                   timeout_event_q;
  reg  [   DRAIN_W-1:0] drain_q;
  reg                   req_open_q;

  // STATUS
  reg  [LB_STATE_W-1:0] status_q;
  reg  [LB_STATE_W-1:0] status_next;
  reg  [LB_PHASE_W-1:0] phase_q;
  reg  [LB_COUNT_W-1:0] pattern_q;

  wire                  in_wait;
  wire                  in_fetch;
  wire                  in_shift;
  wire                  in_capture_wait;
  wire                  in_capture;
  wire                  in_flush;
  wire                  in_drain;
  wire                  in_compare;

  assign in_wait         = (state_q == S_WAIT);
  assign in_fetch        = (state_q == S_FETCH);
  assign in_shift        = (state_q == S_SHIFT);
  assign in_capture_wait = (state_q == S_CAPTURE_WAIT);
  assign in_capture      = (state_q == S_CAPTURE);
  assign in_flush        = (state_q == S_FLUSH);
  assign in_drain        = (state_q == S_DRAIN);
  assign in_compare      = (state_q == S_COMPARE);

  // DECISIONS
  wire start_accept;
  wire abort_pending;
  wire abort_next;
  wire limit_hit;
  wire fetch_first;
  wire fetch_next;
  wire compare_stop;
  wire shift;
  wire load_last;
  wire capture_begin;
  wire capture_done;
  wire capture_leave;
  wire load_begin;
  wire run_end;
  wire err_program;
  wire err_clock;

  assign start_accept = reg_start && !busy_q;

  // A register reset aborts the run from its first cycle, and abort_q keeps
  // the abort after the register domain leaves reset.
  assign abort_pending = busy_q && (abort_q || !reg_rst_n);
  assign abort_next = busy_q && !run_end && (abort_q || reg_abort || !reg_rst_n);

  assign limit_hit = (limit_q == LIMIT_END);

  assign fetch_first = in_wait && !hs_busy && !abort_pending && !limit_hit;

  assign compare_stop = prog_phase_last || (reg_stop_on_fail && !misr_equal) || abort_pending;
  assign fetch_next = in_compare && !compare_stop;

  assign shift = (in_shift || in_flush) && since_ok_q && !abort_pending;
  assign load_last = shift && count_last_q;

  assign capture_begin = in_capture_wait && since_ok_q && !hs_busy && !abort_pending && !limit_hit;
  assign capture_done = done_seen_q || hs_done;
  assign capture_leave = in_capture && (late_q ? hs_done : (window_end_q && capture_done));

  assign load_begin = (in_fetch && prog_fetch_done) || capture_leave;

  // During a capture the run waits for the handshake even with an abort
  // pending, and only the limit ends it early.
  assign run_end = (in_wait && (abort_pending || limit_hit || (fetch_first && prog_fetch_error))) ||
                   (in_fetch && (abort_pending || prog_fetch_error)) ||
                   ((in_shift || in_flush || in_drain) && abort_pending) ||
                   (in_capture_wait && (abort_pending || limit_hit)) ||
                   (in_capture && ((abort_pending && capture_done) || limit_hit)) ||
                   (in_compare && (compare_stop || prog_fetch_error));

  // A pending abort stops the fetch in its cycle, so a fetch error seen then
  // is not reported.
  assign err_program = prog_fetch_error && (fetch_first || fetch_next || (in_fetch && !abort_pending));
  assign err_clock = limit_hit && (in_wait || in_capture_wait || in_capture);

  // NEXT STATE
  always @(*) begin
    state_next = state_q;
    if (run_end) begin
      state_next = S_IDLE;
    end else begin
      case (state_q)
        S_IDLE:         if (start_accept) state_next = S_WAIT;
        S_WAIT:         if (fetch_first) state_next = S_FETCH;
        S_FETCH:        if (prog_fetch_done) state_next = S_SHIFT;
        S_SHIFT:        if (load_last) state_next = S_CAPTURE_WAIT;
        S_CAPTURE_WAIT: if (capture_begin) state_next = S_CAPTURE;
        S_CAPTURE:      if (capture_leave) state_next = final_capture_q ? S_FLUSH : S_SHIFT;
        S_FLUSH:        if (load_last) state_next = S_DRAIN;
        S_DRAIN:        if (drain_q == DRAIN_LAST) state_next = S_COMPARE;
        S_COMPARE:      state_next = S_FETCH;
        default:        state_next = S_IDLE;
      endcase
    end
  end

  always @(*) begin
    case (state_next)
      S_WAIT:         status_next = LB_ST_WAIT;
      S_FETCH:        status_next = LB_ST_FETCH;
      S_SHIFT:        status_next = LB_ST_SHIFT;
      S_CAPTURE_WAIT: status_next = LB_ST_CAPTURE;
      S_CAPTURE:      status_next = abort_next ? LB_ST_STOP : LB_ST_CAPTURE;
      S_FLUSH:        status_next = LB_ST_FLUSH;
      S_DRAIN:        status_next = LB_ST_COMPARE;
      S_COMPARE:      status_next = LB_ST_COMPARE;
      default:        status_next = LB_ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= S_IDLE;
      status_q <= LB_ST_IDLE;
      busy_q   <= 1'b0;
      abort_q  <= 1'b0;
    end else begin
      state_q  <= state_next;
      status_q <= status_next;
      abort_q  <= abort_next;
      if (start_accept) busy_q <= 1'b1;
      else if (run_end) busy_q <= 1'b0;
    end
  end

  // RUN CONFIGURATION
  wire [LB_NCH-1:0] active_next;

  genvar chain;
  generate
    for (chain = 0; chain < LB_NCH; chain = chain + 1) begin : g_active
      localparam [LB_CHAIN_W-1:0] INDEX = chain;
      assign active_next[chain] = (reg_chains > INDEX);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= {LB_NCH{1'b0}};
      start_addr_q <= {LB_ADDR_W{1'b0}};
      length_m2_q  <= {LB_LEN_W{1'b0}};
      length_one_q <= 1'b0;
      cadence_m1_q <= {LB_CAD_W{1'b0}};
      window_m1_q  <= {LB_WIN_W{1'b0}};
    end else if (start_accept) begin
      active_q     <= active_next;
      start_addr_q <= reg_start_addr;
      length_m2_q  <= reg_length_m1 - LEN_ONE;
      length_one_q <= (reg_length_m1 == {LB_LEN_W{1'b0}});
      cadence_m1_q <= reg_cadence_m1;
      window_m1_q  <= reg_window - WIN_ONE;
    end
  end

  // CADENCE
  always @(*) begin
    if (start_accept) since_next = SINCE_MAX;
    else if (shift) since_next = SINCE_ONE;
    else if (since_q == SINCE_MAX) since_next = since_q;
    else since_next = since_q + SINCE_ONE;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q    <= SINCE_MAX;
      since_ok_q <= 1'b1;
    end else begin
      since_q    <= since_next;
      since_ok_q <= (since_next > {1'b0, cadence_m1_q});
    end
  end

  // SHIFT COUNT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= {LB_LEN_W{1'b0}};
      count_last_q <= 1'b0;
      unload_q     <= 1'b0;
    end else begin
      if (load_begin) begin
        count_q      <= {LB_LEN_W{1'b0}};
        count_last_q <= length_one_q;
      end else if (shift) begin
        count_q      <= count_q + LEN_ONE;
        count_last_q <= (count_q == length_m2_q);
      end

      if (in_fetch) unload_q <= 1'b0;
      else if (capture_begin) unload_q <= 1'b1;
    end
  end

  // CLOCK-CONTROLLER LIMIT
  // The count starts at t0 + 1 for the start wait and at the capture point
  // for a capture, and stops once the handshake completes.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= {LB_LIMIT_W{1'b0}};
    end else if (start_accept || (in_shift && load_last)) begin
      limit_q <= {LB_LIMIT_W{1'b0}};
    end else if (in_wait || (in_capture_wait && since_ok_q) || (in_capture && !capture_done)) begin
      limit_q <= limit_q + LIMIT_ONE;
    end
  end

  // CAPTURE WINDOW
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q        <= {LB_WIN_W{1'b0}};
      window_end_q    <= 1'b0;
      done_seen_q     <= 1'b0;
      late_q          <= 1'b0;
      timeout_event_q <= 1'b0;
      final_capture_q <= 1'b0;
    end else begin
      timeout_event_q <= in_capture && !late_q && window_end_q && !capture_done && !run_end;

      if (capture_begin) begin
        window_q        <= WIN_ONE;
        window_end_q    <= (window_m1_q == {LB_WIN_W{1'b0}});
        done_seen_q     <= 1'b0;
        late_q          <= 1'b0;
        final_capture_q <= (pattern_q == prog_count_m1);
      end else if (in_capture) begin
        window_q     <= window_q + WIN_ONE;
        window_end_q <= (window_q == window_m1_q);
        if (hs_done) done_seen_q <= 1'b1;
        if (window_end_q && !capture_done) late_q <= 1'b1;
      end
    end
  end

  // DRAIN
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= {DRAIN_W{1'b0}};
    end else if (in_drain) begin
      drain_q <= drain_q + DRAIN_ONE;
    end else begin
      drain_q <= {DRAIN_W{1'b0}};
    end
  end

  // PHASE AND PATTERN NUMBERS
  wire pattern_clear;

  assign pattern_clear = start_accept || ((fetch_first || fetch_next) && !prog_fetch_error);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= {LB_PHASE_W{1'b0}};
      pattern_q <= {LB_COUNT_W{1'b0}};
    end else begin
      if (start_accept) phase_q <= {LB_PHASE_W{1'b0}};
      else if (fetch_next && !prog_fetch_error) phase_q <= phase_q + PHASE_ONE;

      if (pattern_clear) pattern_q <= {LB_COUNT_W{1'b0}};
      else if (capture_begin) pattern_q <= pattern_q + PATTERN_ONE;
    end
  end

  // OPEN HANDSHAKE
  // The flop runs on the handshake reset. A request raised before a controller
  // reset then stays with the controller until its handshake completes.
  always @(posedge clk or negedge hs_rst_n) begin
    if (!hs_rst_n) begin
      req_open_q <= 1'b0;
    end else if (hs_start && !hs_busy) begin
      req_open_q <= 1'b1;
    end else if (hs_done) begin
      req_open_q <= 1'b0;
    end
  end

  // OUTPUTS
  assign seq_active                    = active_q;
  assign seq_start_addr                = start_addr_q;
  assign seq_fetch_first               = fetch_first;
  assign seq_fetch_next                = fetch_next;
  assign seq_abort_pending             = abort_pending;
  assign seq_shift                     = shift;
  assign seq_flush                     = shift && in_flush;
  assign seq_unload                    = shift && (in_flush || unload_q);
  assign seq_unload_cycle              = count_q;
  assign seq_misr_clear                = in_fetch && prog_fetch_done;
  assign hs_start                      = capture_begin;
  assign lb_chain_sel                  = busy_q;
  assign lb_req_sel                    = busy_q || req_open_q;
  assign seq_busy                      = busy_q;
  assign seq_state                     = status_q;
  assign seq_phase                     = phase_q;
  assign seq_pattern                   = pattern_q;
  assign seq_cmp_valid                 = in_compare;
  assign seq_cmp_fail                  = in_compare && !misr_equal;
  assign seq_run_end                   = run_end;
  assign seq_run_complete              = in_compare && prog_phase_last && !abort_pending;

  assign seq_err_event[LB_ERR_PROGRAM] = err_program;
  assign seq_err_event[LB_ERR_TIMEOUT] = timeout_event_q;
  assign seq_err_event[LB_ERR_CLOCK]   = err_clock;
  assign seq_err_event[LB_ERR_ABORTED] = run_end && abort_pending;

endmodule
