  // PLANNED RUN
  // The schedule of a directed run on storage without faults. Each entry takes
  // one cycle, then m * N operations or 2^k idle cycles, and a pass ends six
  // cycles after its last schedule cycle. It predicts the test accesses at the
  // storage pins, the end cycle and the results.
  logic [17:0] plan_table[MB_ELEMS];
  int plan_entries;
  int plan_first[MB_ELEMS];  // first cycle of an entry within a background
  int plan_length[MB_ELEMS];
  int plan_background_length;
  int plan_backgrounds[MB_BGS];
  int plan_background_count;
  int plan_pass_length;
  bit plan_reads;  // the program compares at least one read
  int plan_mode;
  bit plan_fast_row;
  bit plan_fresh;
  logic [NMEM-1:0] plan_select;
  int plan_start;
  int plan_passes;
  int plan_pass_first[2];
  bit plan_pass_verify[2];
  int plan_pass_end[2];
  int plan_end;  // E
  int plan_abort_at;  // cycle A of an abort, -1 without one
  int plan_op_cut;  // no operation issued from this cycle
  int plan_pin_cut;  // no test access at the storage pins from this cycle
  int plan_loose;  // verify pass write data not compared from this cycle
  bit plan_completed;
  bit plan_active;  // test accesses are predicted at the pins
  logic [31:0] plan_rows[NMEM];  // set used by the verify pass
  logic [31:0] plan_cols[NMEM];

  initial plan_active = 1'b0;

  function automatic logic [17:0] builtin_entry(input int i);
    return MB_MARCH_C_MINUS[i*MB_ELEM_W+:MB_ELEM_W];
  endfunction

  // Returns 0 for a program error: before the first end entry an entry of
  // kind 3, a count of 0 or 7 or a pause exponent above 24, or no march
  // element, or an empty background mask.
  function automatic bit plan_program(input bit builtin, input logic [17:0] entries[MB_ELEMS],
                                      input logic [3:0] mask);
    bit marches;
    plan_entries = 0;
    plan_background_length = 0;
    plan_reads = 1'b0;
    marches = 1'b0;
    for (int i = 0; i < MB_ELEMS; i++) begin
      logic [17:0] entry;
      entry = builtin ? builtin_entry(i) : entries[i];
      plan_table[i] = entry;
      if (entry[1:0] == MB_KIND_END) break;
      if (entry[1:0] == 2'd3) return 1'b0;
      if (entry[1:0] == MB_KIND_MARCH) begin
        int count;
        count = int'(entry[5:3]);
        if (count == 0 || count > MB_OPS_MAX) return 1'b0;
        for (int j = 0; j < count; j++) if (!entry[6+2*j]) plan_reads = 1'b1;
        plan_length[i] = 1 + count * WORDS;
        marches = 1'b1;
      end else begin
        if (int'(entry[7:3]) > MB_PAUSE_MAX) return 1'b0;
        plan_length[i] = 1 + (1 << int'(entry[7:3]));
      end
      plan_first[i] = plan_background_length;
      plan_background_length += plan_length[i];
      plan_entries++;
    end
    plan_background_count = 0;
    for (int b = 0; b < MB_BGS; b++) if (mask[b]) plan_backgrounds[plan_background_count++] = b;
    plan_pass_length = plan_background_count * plan_background_length;
    return marches && plan_background_count > 0;
  endfunction

  // Passes and end of a run started in cycle start, through its live sets.
  function automatic void plan_run(input int start, input int mode, input bit fast_row,
                                   input bit fresh, input logic [NMEM-1:0] select);
    plan_start = start;
    plan_mode = mode;
    plan_fast_row = fast_row;
    plan_fresh = fresh;
    plan_select = select;
    plan_passes = mode == MB_MODE_REPAIR ? 2 : 1;
    plan_pass_first[0] = start + 2;
    plan_pass_verify[0] = mode == MB_MODE_VERIFY;
    plan_pass_end[0] = plan_pass_first[0] + plan_pass_length - 1 + MB_DRAIN;
    if (plan_passes == 2) begin
      plan_pass_first[1] = plan_pass_end[0] + MB_PASS_GAP;
      plan_pass_verify[1] = 1'b1;
      plan_pass_end[1] = plan_pass_first[1] + plan_pass_length - 1 + MB_DRAIN;
    end
    plan_end = plan_pass_end[plan_passes-1];
    plan_abort_at = -1;
    plan_op_cut = plan_end;
    plan_pin_cut = plan_end;
    plan_loose = plan_end;
    plan_completed = 1'b1;
    for (int k = 0; k < NMEM; k++) begin
      bit empty;
      empty = mode == MB_MODE_REPAIR && fresh;
      plan_rows[k] = empty ? 32'h0 : live_rows[k];
      plan_cols[k] = empty ? 32'h0 : live_cols[k];
    end
    plan_active = 1'b1;
  endfunction

  // An abort accepted in cycle abort, or a register reset whose first cycle
  // is abort + 1. Returns 0 when the run ends as it would have.
  function automatic bit plan_abort(input int abort);
    if (plan_end <= abort + 1) return 1'b0;
    plan_abort_at = abort;
    plan_op_cut = abort + 2;
    plan_pin_cut = abort + 2 + MB_PORT_LAG;
    plan_end = abort + 7;
    plan_completed = 1'b0;
    return 1'b1;
  endfunction

  // A repair run stages its solution when its raw pass ends by A + 1, and goes
  // on to its verify pass only when the raw pass has ended by A.
  function automatic bit plan_staged();
    if (plan_mode != MB_MODE_REPAIR || plan_pass_end[0] >= plan_end) return 1'b0;
    return plan_abort_at < 0 || plan_pass_end[0] <= plan_abort_at + 1;
  endfunction

  function automatic bit plan_verify_goes_on();
    return plan_staged() && (plan_abort_at < 0 || plan_pass_end[0] <= plan_abort_at);
  endfunction

  // A register reset whose first cycle is first aborts with A = first - 1.
  // It also returns the solution to its reset value, and verify-pass writes
  // in flight may go through the staged set or the reset solution, so write
  // data at the pins from first on is not compared.
  function automatic bit plan_preset(input int first);
    plan_loose = first;
    return plan_abort(first - 1);
  endfunction

  // A functional reset whose first cycle is first.
  function automatic bit plan_reset(input int first);
    if (plan_end < first) return 1'b0;
    plan_op_cut = first;
    plan_pin_cut = first;
    plan_end = first;
    plan_completed = 1'b0;
    return 1'b1;
  endfunction

  // OPERATIONS
  // The operation issued in schedule cycle c, if any.
  function automatic bit plan_op(input int c, output bit write, output int address,
                                 output bit inverse, output int background, output bit verify);
    int pass;
    int offset;
    int entry;
    int index;
    int step;
    int count;
    int j;
    logic [ADDR_W-1:0] order;
    logic [17:0] bits;
    if (!plan_active || c >= plan_op_cut) return 1'b0;
    pass = -1;
    for (int p = 0; p < plan_passes; p++)
      if (c >= plan_pass_first[p] && c < plan_pass_first[p] + plan_pass_length) pass = p;
    if (pass < 0) return 1'b0;
    verify = plan_pass_verify[pass];
    offset = c - plan_pass_first[pass];
    background = plan_backgrounds[offset/plan_background_length];
    offset = offset % plan_background_length;
    entry = 0;
    while (entry + 1 < plan_entries && plan_first[entry+1] <= offset) entry++;
    bits = plan_table[entry];
    index = offset - plan_first[entry];
    if (index == 0 || bits[1:0] != MB_KIND_MARCH) return 1'b0;
    index--;
    count = int'(bits[5:3]);
    step = index / count;
    j = index % count;
    write = bits[6+2*j];
    inverse = bits[7+2*j];
    order = bits[2] ? ADDR_W'(WORDS - 1 - step) : ADDR_W'(step);
    address = plan_fast_row ? int'({order[ADDR_W-3:0], order[ADDR_W-1:ADDR_W-2]}) : int'(order);
    return 1'b1;
  endfunction

  // Background bit b at row r: solid, checkerboard, row stripe, column stripe.
  function automatic logic [37:0] background_word(input int background, input int row);
    logic [37:0] word;
    for (int b = 0; b < 38; b++)
      case (background)
        0: word[b] = 1'b0;
        1: word[b] = row[0] ^ b[0];
        2: word[b] = row[0];
        default: word[b] = b[0];
      endcase
    return word;
  endfunction

  function automatic macro_word_t plan_word(input int k, input int background, input int address,
                                            input bit inverse, input bit verify);
    logic [37:0] word;
    word = background_word(background, address / 4) ^ {38{inverse}};
    if (verify) return shift_word(word[35:0], plan_cols[k][15:0]);
    return {1'b0, word};
  endfunction

  // OPERATION COUNTS
  function automatic int plan_ops_before(input int limit);
    int count;
    bit write;
    int address;
    bit inverse;
    int background;
    bit verify;
    count = 0;
    for (int c = plan_start; c < limit; c++)
      if (plan_op(c, write, address, inverse, background, verify)) count++;
    return count;
  endfunction

  // EXPECTED OUTPUTS OF A RUN
  // mb_busy of the selected memories from S + 2 to E, mb_done and mb_pass
  // low from S + 1 and set again from E + 1.
  function automatic void plan_outputs(input bit passes);
    logic [7:0] busy;
    monitor.cut_after(plan_start);
    busy = monitor.latest_busy();
    monitor.expect_change(plan_start + 1, busy, 1'b0, 1'b0);
    if (plan_end >= plan_start + 2) monitor.expect_change(plan_start + 2, 8'(plan_select), 1'b0, 1'b0);
    monitor.expect_change(plan_end + 1, 8'h0, 1'b1, passes);
  endfunction

  // After a functional reset: mb_busy low from its first cycle, done from the next.
  function automatic void plan_reset_outputs(input int first);
    monitor.cut_after(first - 1);
    monitor.expect_change(first, 8'h0, 1'b0, 1'b0);
    monitor.expect_change(first + 1, 8'h0, 1'b1, 1'b0);
  endfunction

  function automatic void plan_abort_outputs(input int after, input bit done);
    monitor.cut_after(after);
    monitor.expect_change(plan_end + 1, 8'h0, done, 1'b0);
  endfunction
