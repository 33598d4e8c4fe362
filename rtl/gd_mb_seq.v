// March sequencer of the memory BIST: passes, backgrounds, entries, operations, drain, repair steps and abort.
module gd_mb_seq #(
    parameter integer NMEM   = 4,
    parameter integer ADDR_W = 11
) (
    input wire clk,
    input wire rst_n, // functional domain

    // RUN CONFIGURATION
    input wire            reg_start,
    input wire            reg_abort_req,
    input wire [     1:0] reg_mode,
    input wire            reg_fast_row,
    input wire            reg_fresh,
    input wire            reg_builtin,
    input wire [     3:0] reg_bg_mask,
    input wire [NMEM-1:0] reg_select,
    input wire [   287:0] reg_table,      // 16 entries of 18 bits, entry 0 in the low bits

    // RUN STATE
    output wire            seq_prog_ok,
    output wire            seq_busy,
    output wire [NMEM-1:0] seq_owned,
    output wire [NMEM-1:0] seq_select,
    output wire            seq_verify,
    output wire            seq_run_end,
    output wire            seq_run_complete,

    // OPERATION
    output wire              seq_op_valid,
    output wire              seq_op_write,
    output wire              seq_op_invert,
    output wire [ADDR_W-1:0] seq_op_index,
    output wire              seq_op_down,
    output wire              seq_fast_row,
    output wire [       1:0] seq_bg,
    output wire              seq_raw,
    output wire [       3:0] seq_elem,
    output wire [       2:0] seq_op_num,

    // COLLARS, ANALYZERS AND REPAIR SETS
    output wire seq_clear,
    output wire seq_pass_start,
    output wire seq_bira_init,
    output wire seq_fresh,
    output wire seq_stage_load,
    output wire seq_use_staged,
    output wire seq_commit
);

  `include "gd_mb_params.vh"

  localparam integer TABLE_W = MB_ELEMS * MB_ELEM_W;
  localparam integer OPS_W = 2 * MB_OPS_MAX;
  localparam integer OPS_PAD_W = 2 << MB_OP_IDX_W;  // every 3-bit operation number selects a pair
  localparam integer PAUSE_CNT_W = MB_PAUSE_MAX + 1;
  localparam integer DRAIN_W = 3;

  // SCHEDULE STATES
  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_ENTRY = 3'd1;
  localparam [STATE_W-1:0] S_MARCH = 3'd2;
  localparam [STATE_W-1:0] S_PAUSE = 3'd3;
  localparam [STATE_W-1:0] S_DRAIN = 3'd4;
  localparam [STATE_W-1:0] S_GAP = 3'd5;

  localparam integer ELEM_LAST_NUM = MB_ELEMS - 1;
  localparam integer INDEX_NEXT_TO_LAST_NUM = MB_WORDS - 2;
  localparam [MB_ELEM_IDX_W-1:0] ELEM_LAST = ELEM_LAST_NUM[MB_ELEM_IDX_W-1:0];
  localparam [ADDR_W-1:0] INDEX_NEXT_TO_LAST = INDEX_NEXT_TO_LAST_NUM[ADDR_W-1:0];
  localparam [DRAIN_W-1:0] DRAIN_FIRST = 1;
  localparam [DRAIN_W-1:0] DRAIN_END = MB_DRAIN[DRAIN_W-1:0];
  localparam [PAUSE_CNT_W-1:0] PAUSE_ONE = 1;
  localparam [MB_MODE_W-1:0] MODE_INVALID = 2'd3;
  localparam [1:0] KIND_INVALID = 2'd3;
  localparam [2:0] COUNT_NONE = 3'd0;
  localparam [2:0] COUNT_OVER = 3'd7;

  function automatic [MB_BG_W-1:0] lowest_bg(input [MB_BGS-1:0] mask);
    begin
      if (mask[0]) lowest_bg = 2'd0;
      else if (mask[1]) lowest_bg = 2'd1;
      else if (mask[2]) lowest_bg = 2'd2;
      else if (mask[3]) lowest_bg = 2'd3;
      else lowest_bg = 2'd0;
    end
  endfunction

  // PROGRAM CHECK
  // Walks the entries up to the first end entry. Kind 3 is not an end, so the walk goes on past it.
  wire [MB_ELEMS-1:0] check_open;  // no end entry below this one
  wire [MB_ELEMS-1:0] check_march;
  wire [MB_ELEMS-1:0] check_bad;
  wire check_now;

  assign check_open[0] = 1'b1;

  genvar entry;
  generate
    for (entry = 0; entry < MB_ELEMS; entry = entry + 1) begin : g_check
      localparam integer KIND_LSB = entry * MB_ELEM_W + MB_EL_KIND;
      localparam integer PAUSE_LSB = entry * MB_ELEM_W + MB_EL_PAUSE;
      wire [           1:0] kind;
      wire [MB_PAUSE_W-1:0] exponent;  // the low three bits are the operation count
      wire [           2:0] count;

      assign kind = reg_builtin ? MB_MARCH_C_MINUS[KIND_LSB+:2] : reg_table[KIND_LSB+:2];
      assign exponent = reg_builtin ? MB_MARCH_C_MINUS[PAUSE_LSB+:MB_PAUSE_W] :
          reg_table[PAUSE_LSB+:MB_PAUSE_W];
      assign count = exponent[MB_EL_COUNT-MB_EL_PAUSE+:3];
      if (entry + 1 < MB_ELEMS) begin : g_open
        assign check_open[entry+1] = check_open[entry] && (kind != MB_KIND_END);
      end
      assign check_march[entry] = check_open[entry] && (kind == MB_KIND_MARCH);
      assign check_bad[entry] = check_open[entry] && ((kind == KIND_INVALID) ||
          ((kind == MB_KIND_MARCH) && ((count == COUNT_NONE) || (count == COUNT_OVER))) ||
          ((kind == MB_KIND_PAUSE) && (exponent > MB_PAUSE_MAX[MB_PAUSE_W-1:0])));
    end
  endgenerate

  assign check_now = (reg_mode != MODE_INVALID) && (reg_select != {NMEM{1'b0}}) &&
      (reg_bg_mask != {MB_BGS{1'b0}}) && (check_march != {MB_ELEMS{1'b0}}) &&
      (check_bad == {MB_ELEMS{1'b0}});

  // Not reset, so a start in the first cycle after a functional reset is judged on the
  // configuration of the cycle before it.
  reg prog_ok_q;

  always @(posedge clk) begin
    prog_ok_q <= check_now;
  end

  // STATE
  reg  [      STATE_W-1:0] state_q;
  reg                      busy_q;
  reg  [         NMEM-1:0] owned_q;
  reg  [         NMEM-1:0] select_q;
  reg                      repair_q;
  reg                      fast_row_q;
  reg                      fresh_q;
  reg                      builtin_q;
  reg  [       MB_BGS-1:0] bg_mask_q;
  reg                      verify_q;
  reg                      use_staged_q;
  reg                      aborted_q;
  reg                      pass_start_q;
  reg  [      MB_BG_W-1:0] bg_q;
  reg  [MB_ELEM_IDX_W-1:0] elem_q;
  reg                      next_end_q;  // the entry after elem_q ends the background
  reg                      down_q;
  reg  [  MB_OP_IDX_W-1:0] op_last_num_q;  // m - 1
  reg  [        OPS_W-1:0] ops_q;
  reg  [       ADDR_W-1:0] index_q;
  reg                      index_last_q;
  reg  [  MB_OP_IDX_W-1:0] op_num_q;
  reg                      op_last_q;
  reg                      op_valid_q;
  reg                      op_write_q;
  reg                      op_invert_q;
  reg  [  PAUSE_CNT_W-1:0] pause_q;  // pause cycles left after this one
  reg                      pause_last_q;
  reg  [      DRAIN_W-1:0] drain_q;

  // CURRENT AND NEXT ENTRY
  wire [      TABLE_W-1:0] table_word;
  wire [    MB_ELEM_W-1:0] entry_word;
  wire [MB_ELEM_IDX_W-1:0] elem_after;
  wire [              1:0] kind_after;
  wire                     entry_pause;
  wire [  MB_OP_IDX_W-1:0] entry_op_last_num;
  wire [   MB_PAUSE_W-1:0] entry_exponent;
  wire [    OPS_PAD_W-1:0] entry_ops;
  wire [    OPS_PAD_W-1:0] run_ops;

  assign table_word = builtin_q ? MB_MARCH_C_MINUS : reg_table;
  assign entry_word = table_word[elem_q*MB_ELEM_W+:MB_ELEM_W];
  assign elem_after = elem_q + 1'b1;
  assign kind_after = table_word[elem_after*MB_ELEM_W+MB_EL_KIND+:2];
  assign entry_pause = entry_word[MB_EL_KIND+:2] == MB_KIND_PAUSE;
  assign entry_op_last_num = entry_word[MB_EL_COUNT+:3] - 1'b1;
  assign entry_exponent = entry_word[MB_EL_PAUSE+:MB_PAUSE_W];
  assign entry_ops = {{(OPS_PAD_W - OPS_W) {1'b0}}, entry_word[MB_EL_OPS+:OPS_W]};
  assign run_ops = {{(OPS_PAD_W - OPS_W) {1'b0}}, ops_q};

  // BACKGROUNDS AFTER THE CURRENT ONE
  wire [MB_BGS-1:0] bg_rest;
  wire              bg_more;

  assign bg_rest = bg_mask_q & (4'b1110 << bg_q);
  assign bg_more = bg_rest != {MB_BGS{1'b0}};

  // RUN EVENTS
  wire in_march;
  wire in_pause;
  wire in_drain;
  wire start_take;
  wire last_pass;
  wire pass_end;
  wire run_end;
  wire abort_take;
  wire element_done;

  assign in_march = state_q == S_MARCH;
  assign in_pause = state_q == S_PAUSE;
  assign in_drain = state_q == S_DRAIN;

  assign start_take = reg_start && !busy_q;
  assign last_pass = !repair_q || verify_q;
  assign pass_end = in_drain && (drain_q == DRAIN_END);
  assign run_end = pass_end && (last_pass || aborted_q);

  // An abort that meets the run's end cycle has no effect.
  assign abort_take = busy_q && reg_abort_req && !aborted_q && !run_end;
  assign element_done = (in_march && op_last_q && index_last_q) || (in_pause && pause_last_q);

  // NEXT SCHEDULE CYCLE
  reg [      STATE_W-1:0] state_next;
  reg [      MB_BG_W-1:0] bg_next;
  reg [MB_ELEM_IDX_W-1:0] elem_next;
  reg                     next_end_next;
  reg                     down_next;
  reg [  MB_OP_IDX_W-1:0] op_last_num_next;
  reg [        OPS_W-1:0] ops_next;
  reg [       ADDR_W-1:0] index_next;
  reg                     index_last_next;
  reg [  MB_OP_IDX_W-1:0] op_num_next;
  reg                     op_last_next;
  reg                     op_valid_next;
  reg [  PAUSE_CNT_W-1:0] pause_next;
  reg                     pause_last_next;
  reg [      DRAIN_W-1:0] drain_next;
  reg                     pass_start_next;
  reg [    OPS_PAD_W-1:0] op_source;

  always @(*) begin
    state_next       = state_q;
    bg_next          = bg_q;
    elem_next        = elem_q;
    next_end_next    = next_end_q;
    down_next        = down_q;
    op_last_num_next = op_last_num_q;
    ops_next         = ops_q;
    index_next       = index_q;
    index_last_next  = index_last_q;
    op_num_next      = op_num_q;
    op_last_next     = op_last_q;
    op_valid_next    = 1'b0;
    pause_next       = pause_q;
    pause_last_next  = pause_last_q;
    drain_next       = drain_q;
    pass_start_next  = 1'b0;
    op_source        = run_ops;

    case (state_q)
      S_IDLE: begin
        if (start_take) begin
          state_next      = S_ENTRY;
          bg_next         = lowest_bg(reg_bg_mask);
          elem_next       = {MB_ELEM_IDX_W{1'b0}};
          pass_start_next = 1'b1;
        end
      end

      // Entry cycle
      // Only march elements and pauses get here, because the start checked the table.
      S_ENTRY: begin
        next_end_next = (elem_q == ELEM_LAST) ||
            ((kind_after != MB_KIND_MARCH) && (kind_after != MB_KIND_PAUSE));
        if (entry_pause) begin
          state_next      = S_PAUSE;
          pause_next      = ~({PAUSE_CNT_W{1'b1}} << entry_exponent);
          pause_last_next = entry_exponent == {MB_PAUSE_W{1'b0}};
        end else begin
          state_next       = S_MARCH;
          down_next        = entry_word[MB_EL_DOWN];
          op_last_num_next = entry_op_last_num;
          ops_next         = entry_word[MB_EL_OPS+:OPS_W];
          index_next       = {ADDR_W{1'b0}};
          index_last_next  = 1'b0;
          op_num_next      = {MB_OP_IDX_W{1'b0}};
          op_last_next     = entry_op_last_num == {MB_OP_IDX_W{1'b0}};
          op_valid_next    = 1'b1;
          op_source        = entry_ops;
        end
      end

      S_MARCH: begin
        if (!(op_last_q && index_last_q)) begin
          op_valid_next = 1'b1;
          if (op_last_q) begin
            index_next      = index_q + 1'b1;
            index_last_next = index_q == INDEX_NEXT_TO_LAST;
            op_num_next     = {MB_OP_IDX_W{1'b0}};
            op_last_next    = op_last_num_q == {MB_OP_IDX_W{1'b0}};
          end else begin
            op_num_next  = op_num_q + 1'b1;
            op_last_next = op_num_next == op_last_num_q;
          end
        end
      end

      S_PAUSE: begin
        if (!pause_last_q) begin
          pause_next      = pause_q - PAUSE_ONE;
          pause_last_next = pause_q == PAUSE_ONE;
        end
      end

      S_DRAIN: begin
        if (drain_q != DRAIN_END) begin
          drain_next = drain_q + 1'b1;
        end else if (run_end) begin
          state_next = S_IDLE;
        end else begin
          state_next = S_GAP;
        end
      end

      S_GAP: begin
        state_next      = S_ENTRY;
        bg_next         = lowest_bg(bg_mask_q);
        elem_next       = {MB_ELEM_IDX_W{1'b0}};
        pass_start_next = 1'b1;
      end

      default: state_next = S_IDLE;
    endcase

    // Entry walk
    // The end entry takes no cycle: the last cycle of an element goes straight to the next
    // entry, the first entry of the next background, or the drain.
    if (element_done) begin
      if (!next_end_q) begin
        state_next = S_ENTRY;
        elem_next  = elem_after;
      end else if (bg_more) begin
        state_next = S_ENTRY;
        bg_next    = lowest_bg(bg_rest);
        elem_next  = {MB_ELEM_IDX_W{1'b0}};
      end else begin
        state_next = S_DRAIN;
        drain_next = DRAIN_FIRST;
      end
    end

    // Abort
    // The start pulse of the gap is kept, so a verify pass whose entry cycle an abort in the gap
    // takes away still starts its results, in the first drain cycle.
    if (abort_take) begin
      state_next    = S_DRAIN;
      drain_next    = DRAIN_FIRST;
      op_valid_next = 1'b0;
    end
  end

  // SCHEDULE REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= S_IDLE;
      bg_q          <= {MB_BG_W{1'b0}};
      elem_q        <= {MB_ELEM_IDX_W{1'b0}};
      next_end_q    <= 1'b0;
      down_q        <= 1'b0;
      op_last_num_q <= {MB_OP_IDX_W{1'b0}};
      ops_q         <= {OPS_W{1'b0}};
      index_q       <= {ADDR_W{1'b0}};
      index_last_q  <= 1'b0;
      op_num_q      <= {MB_OP_IDX_W{1'b0}};
      op_last_q     <= 1'b0;
      op_valid_q    <= 1'b0;
      op_write_q    <= 1'b0;
      op_invert_q   <= 1'b0;
      pause_q       <= {PAUSE_CNT_W{1'b0}};
      pause_last_q  <= 1'b0;
      drain_q       <= {DRAIN_W{1'b0}};
      pass_start_q  <= 1'b0;
    end else begin
      state_q       <= state_next;
      bg_q          <= bg_next;
      elem_q        <= elem_next;
      next_end_q    <= next_end_next;
      down_q        <= down_next;
      op_last_num_q <= op_last_num_next;
      ops_q         <= ops_next;
      index_q       <= index_next;
      index_last_q  <= index_last_next;
      op_num_q      <= op_num_next;
      op_last_q     <= op_last_next;
      op_valid_q    <= op_valid_next;
      op_write_q    <= op_valid_next && op_source[op_num_next*2+MB_OP_WRITE];
      op_invert_q   <= op_valid_next && op_source[op_num_next*2+MB_OP_INVERT];
      pause_q       <= pause_next;
      pause_last_q  <= pause_last_next;
      drain_q       <= drain_next;
      pass_start_q  <= pass_start_next;
    end
  end

  // RUN REGISTERS
  // The configuration is taken at the end of S + 1 and held until the next start. The
  // element table is read live, because writes to it are refused during a run.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      owned_q      <= {NMEM{1'b0}};
      select_q     <= {NMEM{1'b0}};
      repair_q     <= 1'b0;
      fast_row_q   <= 1'b0;
      fresh_q      <= 1'b0;
      builtin_q    <= 1'b0;
      bg_mask_q    <= {MB_BGS{1'b0}};
      verify_q     <= 1'b0;
      use_staged_q <= 1'b0;
      aborted_q    <= 1'b0;
    end else if (start_take) begin
      busy_q       <= 1'b1;
      owned_q      <= reg_select;
      select_q     <= reg_select;
      repair_q     <= reg_mode == MB_MODE_REPAIR;
      fast_row_q   <= reg_fast_row;
      fresh_q      <= reg_fresh;
      builtin_q    <= reg_builtin;
      bg_mask_q    <= reg_bg_mask;
      verify_q     <= reg_mode == MB_MODE_VERIFY;
      use_staged_q <= 1'b0;
      aborted_q    <= 1'b0;
    end else if (run_end) begin
      busy_q       <= 1'b0;
      owned_q      <= {NMEM{1'b0}};
      verify_q     <= 1'b0;
      use_staged_q <= 1'b0;
      aborted_q    <= 1'b0;
    end else begin
      if (abort_take) begin
        aborted_q <= 1'b1;
      end
      if (pass_end && !aborted_q && !abort_take) begin
        verify_q     <= 1'b1;
        use_staged_q <= 1'b1;
      end
    end
  end

  // OUTPUTS
  assign seq_prog_ok = prog_ok_q;
  assign seq_busy = busy_q;
  assign seq_owned = owned_q;
  assign seq_select = select_q;
  assign seq_verify = verify_q;
  assign seq_run_end = run_end;
  assign seq_run_complete = run_end && !aborted_q;

  assign seq_op_valid = op_valid_q;
  assign seq_op_write = op_write_q;
  assign seq_op_invert = op_invert_q;
  assign seq_op_index = index_q;
  assign seq_op_down = down_q;
  assign seq_fast_row = fast_row_q;
  assign seq_bg = bg_q;
  assign seq_raw = !verify_q;
  assign seq_elem = elem_q;
  assign seq_op_num = op_num_q;

  assign seq_clear = start_take;
  assign seq_pass_start = pass_start_q;
  assign seq_bira_init = start_take && (reg_mode == MB_MODE_REPAIR);
  // The analyzers load their start set in S + 1, before the run's fresh bit is taken.
  assign seq_fresh = start_take ? reg_fresh : fresh_q;
  assign seq_stage_load = pass_end && !last_pass && !aborted_q;
  assign seq_use_staged = use_staged_q;
  assign seq_commit = run_end && !aborted_q && repair_q;

endmodule
