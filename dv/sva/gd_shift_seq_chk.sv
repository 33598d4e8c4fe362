// Bound assertions of the shift and pattern sequencer and its slice queue.
module gd_shift_seq_chk #(
    parameter integer M = 9
) (
    input wire        clk,
    input wire        rst_n,
    input wire        fe_start,
    input wire [12:0] fe_length_m1,
    input wire [ 2:0] fe_cadence_m1,
    input wire        ds_q_valid,
    input wire [ 2:0] ds_q_kind,
    input wire        queue_pop,
    input wire        queue_empty,
    input wire        queue_full,
    input wire [ 2:0] queue_count,
    input wire [ 2:0] head_kind,
    input wire [ 7:0] head_count,
    input wire        shift,
    input wire        chain_shift_en,
    input wire [13:0] cnt_q,
    input wire        cnt_last_q,
    input wire        cnt_full_q,
    input wire        capture_q,
    input wire        resume,
    input wire        hs_start,
    input wire        hs_busy,
    input wire        seq_busy,
    input wire        seq_credit_return,
    input wire        seq_err_capture
);

  `include "gd_params.vh"

  localparam integer AGE_W = 17;
  localparam [AGE_W-1:0] CADENCE_SLACK = GD_CADENCE_MAX[AGE_W-1:0];
  localparam [3:0] CREDITS = GD_SLICE_CREDITS[3:0];

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // QUEUE OCCUPANCY MODEL
  reg [3:0] credited_q;
  reg [1:0] ends_q;
  wire push_end;
  wire pop_end;

  assign push_end = ds_q_valid && (ds_q_kind == KIND_END);
  assign pop_end  = queue_pop && (head_kind == KIND_END);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credited_q <= 4'd0;
      ends_q     <= 2'd0;
    end else begin
      credited_q <= credited_q + {3'd0, ds_q_valid && !push_end} - {3'd0, queue_pop && !pop_end};
      ends_q     <= ends_q + {1'b0, push_end} - {1'b0, pop_end};
    end
  end

  a_no_push_when_full :
  assert property (ds_q_valid |-> !queue_full);

  a_no_pop_when_empty :
  assert property (queue_pop |-> !queue_empty);

  a_credited_entries :
  assert property (credited_q <= CREDITS);

  a_one_end_entry :
  assert property (ends_q <= 2'd1);

  a_queue_level :
  assert property ({1'b0, queue_count} == credited_q + {2'b0, ends_q});

  a_credit_per_pop :
  assert property (seq_credit_return == $past(queue_pop && !pop_end));

  // CADENCE
  reg [3:0] gap_q;  // cycles since the previous chain shift, saturating

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap_q <= 4'd8;
    else if (chain_shift_en) gap_q <= 4'd1;
    else if (gap_q != 4'd8) gap_q <= gap_q + 4'd1;
  end

  a_cadence :
  assert property (chain_shift_en |-> gap_q > {1'b0, fe_cadence_m1});

  // SHIFT COUNT
  // The queue is empty until a stream opens, and the restart of that open loads the shift count,
  // so a wrong reset value is seen only here.
  reg opened_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) opened_q <= 1'b0;
    else if (fe_start) opened_q <= 1'b1;
  end

  a_cnt_reset :
  assert property (!opened_q |-> cnt_q == 14'd0 && !cnt_last_q && !cnt_full_q);

  a_cnt_within_length :
  assert property (cnt_q <= {1'b0, fe_length_m1} + 14'd1);

  a_shift_while_busy :
  assert property (shift |-> seq_busy);

  a_capture_at_head :
  assert property (capture_q |-> !queue_empty && head_kind == KIND_CAPTURE);

  a_no_shift_in_capture :
  assert property (shift |-> !capture_q);

  a_resume_quiet :
  assert property (resume |-> !shift && !hs_start);

  a_start_when_idle :
  assert property (hs_start |-> !hs_busy && !capture_q);

  a_busy_on_start :
  assert property (fe_start |=> seq_busy);

  a_timeout_one_cycle :
  assert property (seq_err_capture |=> !seq_err_capture);

  // BOUNDED PROGRESS
  // Each shift of the head waits at most eight cycles, so a repeat of 256
  // pops within 8 * 256 + 8. The age stops while the sequencer waits for the
  // clock controller (a capture, or a handshake left over from a reset).
  reg [AGE_W-1:0] age_q;
  reg [AGE_W-1:0] age_bound;

  always @(*) begin
    case (head_kind)
      KIND_SLICE, KIND_MASK: age_bound = CADENCE_SLACK + CADENCE_SLACK;
      KIND_REPEAT: age_bound = {5'd0, {1'b0, head_count} + 9'd1, 3'd0} + CADENCE_SLACK;
      default: age_bound = {1'b0, fe_length_m1, 3'd0} + CADENCE_SLACK + CADENCE_SLACK;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= {AGE_W{1'b0}};
    else if (queue_empty || queue_pop) age_q <= {AGE_W{1'b0}};
    else if (!capture_q && !resume && !hs_busy && !(&age_q)) age_q <= age_q + 1'b1;
  end

  a_progress :
  assert property (!queue_empty |-> age_q <= age_bound);

  // COVERAGE
  c_repeat_popped :
  cover property (queue_pop && head_kind == KIND_REPEAT);

  c_capture_timeout :
  cover property (seq_err_capture);

  c_queue_full :
  cover property (queue_full);

endmodule

bind gd_shift_seq gd_shift_seq_chk #(
    .M(M)
) u_shift_seq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_start         (fe_start),
    .fe_length_m1     (fe_length_m1),
    .fe_cadence_m1    (fe_cadence_m1),
    .ds_q_valid       (ds_q_valid),
    .ds_q_kind        (ds_q_kind),
    .queue_pop        (queue_pop),
    .queue_empty      (queue_empty),
    .queue_full       (queue_full),
    .queue_count      (queue_count),
    .head_kind        (head_kind),
    .head_count       (head_count),
    .shift            (shift),
    .chain_shift_en   (chain_shift_en),
    .cnt_q            (cnt_q),
    .cnt_last_q       (cnt_last_q),
    .cnt_full_q       (cnt_full_q),
    .capture_q        (capture_q),
    .resume           (resume),
    .hs_start         (hs_start),
    .hs_busy          (hs_busy),
    .seq_busy         (seq_busy),
    .seq_credit_return(seq_credit_return),
    .seq_err_capture  (seq_err_capture)
);
