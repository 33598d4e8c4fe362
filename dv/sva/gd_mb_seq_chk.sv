// Bound checker of gd_mb_seq: schedule, entry walk, ownership, pass steps, run end and abort.
module gd_mb_seq_chk #(
    parameter integer NMEM   = 4,
    parameter integer ADDR_W = 11
) (
    input logic              clk,
    input logic              rst_n,
    input logic              reg_start,
    input logic              reg_abort_req,
    input logic [       1:0] reg_mode,
    input logic              reg_fast_row,
    input logic              reg_fresh,
    input logic              reg_builtin,
    input logic [       3:0] reg_bg_mask,
    input logic [  NMEM-1:0] reg_select,
    input logic [     287:0] reg_table,
    input logic              seq_prog_ok,
    input logic              seq_busy,
    input logic [  NMEM-1:0] seq_owned,
    input logic [  NMEM-1:0] seq_select,
    input logic              seq_verify,
    input logic              seq_run_end,
    input logic              seq_run_complete,
    input logic              seq_op_valid,
    input logic              seq_op_write,
    input logic              seq_op_invert,
    input logic [ADDR_W-1:0] seq_op_index,
    input logic              seq_op_down,
    input logic              seq_fast_row,
    input logic [       1:0] seq_bg,
    input logic              seq_raw,
    input logic [       3:0] seq_elem,
    input logic [       2:0] seq_op_num,
    input logic              seq_clear,
    input logic              seq_pass_start,
    input logic              seq_bira_init,
    input logic              seq_fresh,
    input logic              seq_stage_load,
    input logic              seq_use_staged,
    input logic              seq_commit,
    input logic              entry_cycle,
    input logic              pause_cycle,
    input logic [       2:0] op_last_num
);

  `include "gd_mb_params.vh"

  localparam integer TABLE_W = MB_ELEMS * MB_ELEM_W;
  localparam integer PAUSE_LEN_W = MB_PAUSE_MAX + 2;
  localparam logic [ADDR_W-1:0] INDEX_LAST = '1;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  function automatic logic program_ok(input logic [1:0] mode, input logic [NMEM-1:0] select,
                                      input logic [MB_BGS-1:0] bg_mask,
                                      input logic [TABLE_W-1:0] table_word);
    logic open, march, bad;
    logic [1:0] kind;
    logic [4:0] field;
    open  = 1'b1;
    march = 1'b0;
    bad   = 1'b0;
    for (int e = 0; e < MB_ELEMS; e++) begin
      kind  = table_word[e*MB_ELEM_W+:2];
      field = table_word[e*MB_ELEM_W+3+:5];
      if (open && kind == 2'd0) open = 1'b0;
      if (open && kind == 2'd1) begin
        march = 1'b1;
        if (field[2:0] == 3'd0 || field[2:0] == 3'd7) bad = 1'b1;
      end
      if (open && kind == 2'd2 && field > 5'd24) bad = 1'b1;
      if (open && kind == 2'd3) bad = 1'b1;
    end
    program_ok = mode != 2'd3 && select != '0 && bg_mask != '0 && march && !bad;
  endfunction

  function automatic logic [1:0] first_bg(input logic [MB_BGS-1:0] mask);
    first_bg = 2'd0;
    for (int b = MB_BGS - 1; b >= 0; b--) if (mask[b]) first_bg = 2'(b);
  endfunction

  // RUN REFERENCE
  logic              start_ok;
  logic [       1:0] mode_ref;
  logic              builtin_ref;
  logic [MB_BGS-1:0] bg_mask_ref;
  logic              aborting_q;
  logic              abort_taken;
  logic              second_pass_q;
  logic              ended_q;

  assign start_ok    = reg_start && !seq_busy;
  assign abort_taken = seq_busy && reg_abort_req && !aborting_q && !seq_run_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_ref      <= '0;
      builtin_ref   <= 1'b0;
      bg_mask_ref   <= '0;
      aborting_q    <= 1'b0;
      second_pass_q <= 1'b0;
      ended_q       <= 1'b0;
    end else if (start_ok) begin
      mode_ref      <= reg_mode;
      builtin_ref   <= reg_builtin;
      bg_mask_ref   <= reg_bg_mask;
      aborting_q    <= 1'b0;
      second_pass_q <= 1'b0;
      ended_q       <= 1'b0;
    end else begin
      if (abort_taken) aborting_q <= 1'b1;
      if (seq_stage_load) second_pass_q <= 1'b1;
      if (seq_run_end) ended_q <= 1'b1;
    end
  end

  // VERIFY PASS START
  // The cycle after a raw pass's end that goes on to its verify pass is the gap, and the next is
  // the verify pass's first cycle P. An abort taken in the gap makes P the first drain cycle.
  logic gap_q;
  logic verify_drain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q          <= 1'b0;
      verify_drain_q <= 1'b0;
    end else begin
      gap_q          <= seq_stage_load && !abort_taken;
      verify_drain_q <= gap_q && abort_taken;
    end
  end

  // RESET STATE
  // The operation counters are loaded at every entry cycle, so a wrong reset value is seen only
  // here: they must read as reset until the first start after the functional reset.
  logic run_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_seen_q <= 1'b0;
    else if (start_ok) run_seen_q <= 1'b1;
  end

  a_counters_reset :
  assert property (!run_seen_q |-> seq_op_num == '0 && op_last_num == '0);

  // CURRENT ENTRY
  logic [TABLE_W-1:0] table_in_use;
  logic [MB_ELEM_W-1:0] entry_word;
  logic [1:0] entry_kind;
  logic [2:0] entry_count;
  logic [4:0] entry_exponent;
  logic [1:0] entry_op;
  logic next_open;
  logic more_bg;
  logic [1:0] next_bg;
  logic last_op;

  // A register reset clears the element table in the cycle the run's abort is taken, while the
  // operation of that cycle still comes from the table of the run, so the reference keeps a copy.
  logic [TABLE_W-1:0] table_run_q;

  always @(posedge clk) begin
    if (start_ok) table_run_q <= reg_table;
  end

  assign table_in_use = builtin_ref ? MB_MARCH_C_MINUS : table_run_q;
  assign entry_word = table_in_use[seq_elem*MB_ELEM_W+:MB_ELEM_W];
  assign entry_kind = entry_word[1:0];
  assign entry_count = entry_word[5:3];
  assign entry_exponent = entry_word[7:3];
  assign entry_op = entry_word[6+2*seq_op_num+:2];
  assign last_op = seq_op_index == INDEX_LAST && seq_op_num == entry_count - 3'd1;

  always_comb begin
    logic [1:0] kind_after;
    kind_after = table_in_use[(int'(seq_elem)+1)%MB_ELEMS*MB_ELEM_W+:2];
    next_open = seq_elem != 4'd15 && (kind_after == 2'd1 || kind_after == 2'd2);
    more_bg = 1'b0;
    next_bg = 2'd0;
    for (int b = MB_BGS - 1; b >= 0; b--) begin
      if (bg_mask_ref[b] && b > int'(seq_bg)) begin
        more_bg = 1'b1;
        next_bg = 2'(b);
      end
    end
  end

  // PAUSE LENGTH
  logic [PAUSE_LEN_W-1:0] pause_expected_q;
  logic [PAUSE_LEN_W-1:0] pause_seen_q;
  logic [PAUSE_LEN_W-1:0] pause_count;
  logic pause_last;
  logic element_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_expected_q <= '0;
      pause_seen_q     <= '0;
    end else if (entry_cycle) begin
      pause_expected_q <= PAUSE_LEN_W'(1) << entry_exponent;
      pause_seen_q     <= '0;
    end else if (pause_cycle) begin
      pause_seen_q <= pause_seen_q + 1'b1;
    end
  end

  assign pause_count  = pause_seen_q + 1'b1;
  assign pause_last   = pause_cycle && pause_count == pause_expected_q;
  assign element_last = (seq_op_valid && last_op) || pause_last;

  // PROGRAM CHECK
  a_prog_ok_registered :
  assert property (seq_prog_ok == $past(
      program_ok(reg_mode, reg_select, reg_bg_mask, reg_builtin ? MB_MARCH_C_MINUS : reg_table)
  ));

  // OWNERSHIP
  a_op_needs_busy :
  assert property (seq_op_valid |-> seq_busy);

  a_owned_is_selected :
  assert property (seq_owned == (seq_select & {NMEM{seq_busy}}));

  a_idle_quiet :
  assert property (!seq_busy |-> !seq_op_valid && !entry_cycle && !pause_cycle && !seq_verify &&
                   !seq_use_staged && !seq_stage_load && !seq_pass_start);

  // START
  a_start_when_idle :
  assert property (reg_start |-> !seq_busy);

  a_clear_is_start :
  assert property (seq_clear == start_ok);

  a_bira_init_repair :
  assert property (seq_bira_init == (start_ok && reg_mode == MB_MODE_REPAIR));

  a_start_takes_config :
  assert property (start_ok |=> seq_busy && seq_select == $past(
      reg_select
  ) && seq_fast_row == $past(
      reg_fast_row
  ) && seq_fresh == $past(
      reg_fresh
  ));

  a_first_pass_begins :
  assert property (start_ok |=> seq_pass_start && entry_cycle && seq_elem == 4'd0 &&
                   seq_bg == first_bg(
      $past(reg_bg_mask)
  ));

  a_pass_start_at_entry_zero :
  assert property (seq_pass_start |-> (entry_cycle || verify_drain_q) && seq_elem == 4'd0 &&
                   seq_bg == first_bg(
      bg_mask_ref
  ));

  // CONFIGURATION STABLE DURING A RUN
  // A register reset clears the table in the cycle it aborts the run, so the table is
  // checked only until an abort arrives.
  a_config_stable :
  assert property (seq_busy && $past(
      seq_busy
  ) |-> $stable(
      seq_select
  ) && $stable(
      seq_fast_row
  ) && $stable(
      seq_fresh
  ));

  a_table_stable :
  assert property (seq_busy && $past(
      seq_busy
  ) && !builtin_ref && !reg_abort_req && !aborting_q |-> $stable(
      reg_table
  ));

  // ENTRY WALK
  a_entry_no_op :
  assert property (entry_cycle || pause_cycle |-> !seq_op_valid);

  a_entry_is_element :
  assert property (entry_cycle |-> entry_kind == MB_KIND_MARCH || entry_kind == MB_KIND_PAUSE);

  a_march_follows_entry :
  assert property (entry_cycle && entry_kind == MB_KIND_MARCH && !abort_taken |=> seq_op_valid &&
                   seq_op_index == '0 && seq_op_num == 3'd0 && $stable(
      seq_elem
  ) && $stable(
      seq_bg
  ));

  a_pause_follows_entry :
  assert property (entry_cycle && entry_kind == MB_KIND_PAUSE && !abort_taken |=> pause_cycle &&
                   $stable(
      seq_elem
  ) && $stable(
      seq_bg
  ));

  a_pause_length :
  assert property (pause_cycle && !pause_last && !abort_taken |=> pause_cycle);

  a_pause_ends :
  assert property (pause_cycle |-> pause_count <= pause_expected_q);

  a_walk_next_entry :
  assert property (element_last && next_open && !abort_taken |=> entry_cycle && seq_elem == $past(
      seq_elem
  ) + 4'd1 && $stable(
      seq_bg
  ));

  a_walk_next_background :
  assert property (element_last && !next_open && more_bg && !abort_taken |=> entry_cycle &&
                   seq_elem == 4'd0 && seq_bg == $past(
      next_bg
  ));

  a_walk_pass_end :
  assert property (element_last && !next_open && !more_bg |=> (!seq_op_valid && !entry_cycle &&
                   !pause_cycle && !seq_run_end && !seq_stage_load)[*5]);

  a_pass_end_cycle :
  assert property (element_last && !next_open && !more_bg ##1 !abort_taken [* 5] |=> seq_stage_load ||
                   (seq_run_end && seq_run_complete));

  // OPERATIONS
  // Operations of an element follow each other on consecutive cycles in table order.
  a_op_matches_table :
  assert property (seq_op_valid |-> entry_kind == MB_KIND_MARCH && seq_op_num < entry_count &&
                   seq_op_write == entry_op[MB_OP_WRITE] && seq_op_invert == entry_op[MB_OP_INVERT] &&
                   seq_op_down == entry_word[MB_EL_DOWN]);

  a_op_pass_kind :
  assert property (seq_op_valid |-> seq_raw == (mode_ref != MB_MODE_VERIFY && !second_pass_q));

  a_op_next_in_word :
  assert property (seq_op_valid && !last_op && seq_op_num != entry_count - 3'd1 && !abort_taken
                   |=> seq_op_valid && seq_op_num == $past(
      seq_op_num
  ) + 3'd1 && $stable(
      seq_op_index
  ) && $stable(
      seq_elem
  ) && $stable(
      seq_bg
  ));

  a_op_next_word :
  assert property (seq_op_valid && !last_op && seq_op_num == entry_count - 3'd1 && !abort_taken
                   |=> seq_op_valid && seq_op_num == 3'd0 &&
                   seq_op_index == $past(
      seq_op_index
  ) + 1'b1 && $stable(
      seq_elem
  ) && $stable(
      seq_bg
  ));

  a_op_element_end :
  assert property (seq_op_valid && last_op |=> !seq_op_valid);

  // REPAIR STEPS
  a_stage_load_raw_pass :
  assert property (seq_stage_load |-> seq_busy && mode_ref == MB_MODE_REPAIR && !seq_verify &&
                   !second_pass_q && !seq_run_end);

  // The verify pass starts in P also when an abort in the gap takes its entry cycle away.
  a_verify_pass_gap :
  assert property (gap_q |=> seq_pass_start && seq_verify && seq_use_staged);

  a_use_staged_verify :
  assert property (seq_use_staged |-> seq_busy && seq_verify && mode_ref == MB_MODE_REPAIR);

  a_verify_mode :
  assert property (seq_busy && mode_ref == MB_MODE_VERIFY |-> seq_verify);

  a_commit_complete_repair :
  assert property (seq_commit == (seq_run_complete && mode_ref == MB_MODE_REPAIR));

  // RUN END
  a_end_while_busy :
  assert property (seq_run_end |-> seq_busy);

  a_end_clears_busy :
  assert property (seq_run_end |=> !seq_busy);

  a_busy_until_end :
  assert property ($fell(seq_busy) |-> $past(seq_run_end));

  a_end_once :
  assert property (seq_run_end |-> !ended_q);

  a_complete_at_end :
  assert property (seq_run_complete |-> seq_run_end && !aborting_q);

  a_aborted_end :
  assert property (seq_run_end && aborting_q |-> !seq_run_complete);

  // ABORT
  // No operation from A + 2, and the run ends in A + 7. Only a verify pass whose entry cycle the
  // abort took starts in the drain.
  a_abort_drain :
  assert property (abort_taken |=> (!seq_op_valid && !entry_cycle && !seq_run_end &&
                   (!seq_pass_start || verify_drain_q) && !seq_stage_load) [* 5] ##1 (seq_run_end &&
                   !seq_run_complete && !seq_commit && !seq_op_valid));

  // COVER POINTS
  c_run_complete :
  cover property (seq_run_complete);

  c_repair_commit :
  cover property (seq_commit);

  c_verify_pass :
  cover property (seq_pass_start && seq_verify && seq_use_staged);

  c_pause :
  cover property (pause_last && pause_expected_q > 1);

  c_abort_in_march :
  cover property (abort_taken && seq_op_valid);

  c_abort_in_pause :
  cover property (abort_taken && pause_cycle);

  c_abort_in_drain :
  cover property (abort_taken && !seq_op_valid && !entry_cycle && !pause_cycle);

  c_abort_at_stage_load :
  cover property (abort_taken && seq_stage_load);

  c_abort_in_gap :
  cover property (abort_taken && gap_q);

  c_abort_meets_end :
  cover property (seq_run_end && reg_abort_req && !aborting_q);

  c_second_background :
  cover property (seq_pass_start ##[1:$] entry_cycle && seq_elem == 4'd0 && !seq_pass_start);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_mb_seq gd_mb_seq_chk #(
    .NMEM  (NMEM),
    .ADDR_W(ADDR_W)
) u_gd_mb_seq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_start       (reg_start),
    .reg_abort_req   (reg_abort_req),
    .reg_mode        (reg_mode),
    .reg_fast_row    (reg_fast_row),
    .reg_fresh       (reg_fresh),
    .reg_builtin     (reg_builtin),
    .reg_bg_mask     (reg_bg_mask),
    .reg_select      (reg_select),
    .reg_table       (reg_table),
    .seq_prog_ok     (seq_prog_ok),
    .seq_busy        (seq_busy),
    .seq_owned       (seq_owned),
    .seq_select      (seq_select),
    .seq_verify      (seq_verify),
    .seq_run_end     (seq_run_end),
    .seq_run_complete(seq_run_complete),
    .seq_op_valid    (seq_op_valid),
    .seq_op_write    (seq_op_write),
    .seq_op_invert   (seq_op_invert),
    .seq_op_index    (seq_op_index),
    .seq_op_down     (seq_op_down),
    .seq_fast_row    (seq_fast_row),
    .seq_bg          (seq_bg),
    .seq_raw         (seq_raw),
    .seq_elem        (seq_elem),
    .seq_op_num      (seq_op_num),
    .seq_clear       (seq_clear),
    .seq_pass_start  (seq_pass_start),
    .seq_bira_init   (seq_bira_init),
    .seq_fresh       (seq_fresh),
    .seq_stage_load  (seq_stage_load),
    .seq_use_staged  (seq_use_staged),
    .seq_commit      (seq_commit),
    .entry_cycle     (state_q == S_ENTRY),
    .pause_cycle     (state_q == S_PAUSE),
    .op_last_num     (op_last_num_q)
);
