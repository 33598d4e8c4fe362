  // PROGRAMS
  function automatic logic [17:0] march(input bit down, input string ops);
    logic [17:0] entry;
    int count;
    count = ops.len() / 2;
    entry = {12'h0, 3'(count), down, MB_KIND_MARCH};
    for (int j = 0; j < count; j++) begin
      entry[6+2*j] = ops[2*j] == "w";
      entry[7+2*j] = ops[2*j+1] == "1";
    end
    return entry;
  endfunction

  function automatic logic [17:0] pause(input int exponent);
    return {10'h0, 5'(exponent), 1'b0, MB_KIND_PAUSE};
  endfunction

  typedef logic [17:0] table_t[MB_ELEMS];

  function automatic table_t program_of(input logic [17:0] first[$]);
    table_t entries;
    foreach (entries[i]) entries[i] = i < first.size() ? first[i] : 18'h0;
    return entries;
  endfunction

  // Writes, reads, then a pause and reads of the inverse.
  function automatic table_t pause_program(input int exponent);
    return program_of('{march(0, "w0"), march(0, "r0w1"), pause(exponent), march(1, "r1w0"),
                        march(0, "r0")});
  endfunction

  function automatic table_t short_program();
    return program_of('{march(0, "w0"), march(0, "r0w1"), march(1, "r1w0"), march(0, "r0")});
  endfunction

  function automatic logic [31:0] mode_word(input int mode, input bit fast_row, input bit fresh,
                                            input bit builtin, input logic [3:0] mask);
    return {20'h0, mask, 3'h0, builtin, fresh, fast_row, 2'(mode)};
  endfunction

  // REGISTER HELPERS
  bit power_on_flag;  // STATUS[5] as the testbench expects it
  bit auto_last;  // STATUS[6]

  task automatic expect_status(input logic [31:0] bits, input string what);
    apb.expect_reg(MB_REG_STATUS, bits | (power_on_flag ? ST_POWER_ON : 32'h0) |
                   (auto_last ? ST_AUTO : 32'h0), 1'b0, {what, ", STATUS"});
  endtask

  task automatic write_table(input table_t entries);
    for (int i = 0; i < MB_ELEMS; i++)
      apb.write(elem_reg(i), 32'(entries[i]), 1'b0, $sformatf("ELEM%0d", i));
  endtask

  task automatic load_live(input int k, input logic [31:0] rows, input logic [31:0] cols);
    apb.write(mem_reg(k, MB_MEM_REPAIR_ROWS), rows, 1'b0, $sformatf("REPAIR_ROWS of memory %0d", k));
    apb.write(mem_reg(k, MB_MEM_REPAIR_COLS), cols, 1'b0, $sformatf("REPAIR_COLS of memory %0d", k));
    live_rows[k] = rows;
    live_cols[k] = cols;
    fn.forget(k);
  endtask

  task automatic expect_live(input string what);
    for (int k = 0; k < NMEM; k++) begin
      apb.expect_reg(mem_reg(k, MB_MEM_REPAIR_ROWS), live_rows[k], 1'b0,
                     $sformatf("%s, REPAIR_ROWS of memory %0d", what, k));
      apb.expect_reg(mem_reg(k, MB_MEM_REPAIR_COLS), live_cols[k], 1'b0,
                     $sformatf("%s, REPAIR_COLS of memory %0d", what, k));
    end
  endtask

  function automatic logic [31:0] row_set(input int row0, input int row1);
    logic [31:0] value;
    value = '0;
    if (row0 >= 0) value[15:0] = 16'(row0) | 16'h8000;
    if (row1 >= 0) value[31:16] = 16'(row1) | 16'h8000;
    return value;
  endfunction

  function automatic logic [31:0] col_set(input int col0, input int col1);
    logic [31:0] value;
    value = '0;
    if (col0 >= 0) value[7:0] = 8'(col0) | 8'h80;
    if (col1 >= 0) value[15:8] = 8'(col1) | 8'h80;
    return value;
  endfunction

  // EXPECTED RESULTS
  // Per memory, as MEM_RESULT to MEM_SOL_COLS read them.
  logic [31:0] want_result[NMEM];
  logic [31:0] want_fails[NMEM];
  logic [31:0] want_first[NMEM];
  logic [31:0] want_bits0[NMEM];
  logic [31:0] want_bits1[NMEM];
  logic [31:0] want_sol_rows[NMEM];
  logic [31:0] want_sol_cols[NMEM];
  logic [31:0] want_result_mask;  // MEM_RESULT bits compared

  function automatic void want_nothing();
    want_result_mask = 32'hffff_ffff;
    for (int k = 0; k < NMEM; k++) begin
      want_result[k] = '0;
      want_fails[k] = '0;
      want_first[k] = '0;
      want_bits0[k] = '0;
      want_bits1[k] = '0;
      want_sol_rows[k] = '0;
      want_sol_cols[k] = '0;
    end
  endfunction

  // True when the current pass issued a read before cycle limit.
  function automatic bit plan_read_before(input int limit);
    int first;
    bit write;
    int address;
    bit inverse;
    int background;
    bit verify;
    first = plan_pass_first[0];
    if (plan_passes == 2 && plan_pass_first[1] < limit && plan_verify_goes_on()) first = plan_pass_first[1];
    for (int c = first; c < limit; c++)
      if (plan_op(c, write, address, inverse, background, verify) && !write) return 1'b1;
    return 1'b0;
  endfunction

  // Results of a planned run on storage without faults, completed or cut
  // with its last compare before compare_limit.
  function automatic void want_clean(input int compare_limit);
    bit raw_ended;
    want_nothing();
    raw_ended = plan_staged();
    for (int k = 0; k < NMEM; k++) begin
      if (!plan_select[k]) continue;
      if (raw_ended) begin
        want_result[k][1:0] = MB_OUT_NO_FAIL;
        want_sol_rows[k] = plan_rows[k];
        want_sol_cols[k] = plan_cols[k];
      end
      if (plan_read_before(compare_limit)) want_result[k] |= RESULT_COMPARED;
      if (plan_completed && plan_reads) want_result[k] |= RESULT_GOOD;
    end
  endfunction

  task automatic check_results(input string what);
    for (int k = 0; k < MB_MEM_MAX; k++) begin
      logic [31:0] values[7];
      logic [5:0] offsets[7];
      string names[7];
      offsets = '{MB_MEM_RESULT, MB_MEM_FAILS, MB_MEM_FIRST, MB_MEM_FIRST_BITS0, MB_MEM_FIRST_BITS1,
                  MB_MEM_SOL_ROWS, MB_MEM_SOL_COLS};
      names = '{"RESULT", "FAILS", "FIRST", "FIRST_BITS0", "FIRST_BITS1", "SOL_ROWS", "SOL_COLS"};
      if (k < NMEM)
        values = '{want_result[k], want_fails[k], want_first[k], want_bits0[k], want_bits1[k],
                   want_sol_rows[k], want_sol_cols[k]};
      else values = '{32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0};
      for (int i = 0; i < 7; i++) begin
        logic [31:0] data;
        logic [31:0] mask;
        mask = i == 0 ? want_result_mask : 32'hffff_ffff;
        apb.read(mem_reg(k, offsets[i]), data, what);
        if ((data & mask) !== (values[i] & mask))
          fail($sformatf("%s: MEM_%s of memory %0d is 0x%08x, expected 0x%08x", what, names[i], k,
                         data, values[i]));
      end
    end
  endtask

  // PLANNED RUNS
  int cfg_mode;
  bit cfg_fast_row;
  bit cfg_fresh;
  bit cfg_builtin;
  logic [3:0] cfg_mask;
  logic [NMEM-1:0] cfg_select;
  table_t cfg_table;

  task automatic configure(input int mode, input bit fast_row, input bit fresh, input bit builtin,
                           input logic [3:0] mask, input logic [NMEM-1:0] select,
                           input table_t entries);
    cfg_mode = mode;
    cfg_fast_row = fast_row;
    cfg_fresh = fresh;
    cfg_builtin = builtin;
    cfg_mask = mask;
    cfg_select = select;
    cfg_table = entries;
    apb.write(MB_REG_MODE, mode_word(mode, fast_row, fresh, builtin, mask), 1'b0, "MODE");
    apb.write(MB_REG_SELECT, 32'(select), 1'b0, "SELECT");
    if (!builtin) write_table(entries);
  endtask

  function automatic void cover_config();
    case (cfg_mode)
      MB_MODE_TEST: cover_hit(COVER_MODE_TEST);
      MB_MODE_REPAIR: cover_hit(COVER_MODE_REPAIR);
      default: cover_hit(COVER_MODE_VERIFY);
    endcase
    cover_hit(cfg_fast_row ? COVER_FAST_ROW : COVER_FAST_COLUMN);
    cover_hit(cfg_builtin ? COVER_BUILTIN : COVER_USER_TABLE);
    if (cfg_fresh && cfg_mode == MB_MODE_REPAIR) cover_hit(COVER_FRESH);
    for (int b = 0; b < MB_BGS; b++) if (cfg_mask[b]) cover_hit(COVER_BG_SOLID + b);
    if (cfg_mask == 4'hF) cover_hit(COVER_BG_ALL);
    for (int i = 0; i < plan_entries; i++) begin
      if (plan_table[i][1:0] == MB_KIND_MARCH && plan_table[i][2]) cover_hit(COVER_DOWN);
      if (plan_table[i][1:0] == MB_KIND_MARCH && plan_table[i][5:3] == 3'd6) cover_hit(COVER_SIX_OPS);
      if (plan_table[i][1:0] == MB_KIND_PAUSE) cover_hit(COVER_PAUSE);
    end
  endfunction

  // Starts the configured run with the access phase in cycle start (0 for
  // three cycles from now) and predicts its outputs and storage accesses.
  task automatic start_planned(input int when, input bit passes, output int start);
    if (!plan_program(cfg_builtin, cfg_table, cfg_mask)) fail("planned program is a program error");
    if (clk !== 1'b0) @(negedge clk);
    start = when > 0 ? when : cycle + 3;
    plan_run(start, cfg_mode, cfg_fast_row, cfg_fresh, cfg_select);
    plan_outputs(passes);
    cover_config();
    apb.write_at(start, MB_REG_CTRL, CTRL_START, 1'b0, "start");
  endtask

  // Waits for the planned end and checks STATUS, the results and the live
  // sets. The results are those of a run without faults unless the test has
  // set them (clean 0).
  logic [31:0] next_result_mask;

  initial next_result_mask = 32'hffff_ffff;

  task automatic finish_run(input bit passes, input bit clean, input string what);
    if (cycle < plan_end + 2) skip_to(plan_end + 2);
    if (clean) want_clean(plan_end);
    want_result_mask = next_result_mask;
    next_result_mask = 32'hffff_ffff;
    expect_status(ST_STARTED | ST_DONE | (passes ? ST_PASS : 32'h0) |
                  (plan_completed ? 32'h0 : ST_ABORTED), what);
    check_results(what);
    if (plan_completed && plan_mode == MB_MODE_REPAIR)
      for (int k = 0; k < NMEM; k++)
        if (plan_select[k]) begin
          live_rows[k] = plan_rows[k];
          live_cols[k] = plan_cols[k];
          fn.forget(k);
        end
    expect_live(what);
    if (passes) cover_hit(COVER_RUN_PASSED);
    else if (plan_completed) cover_hit(COVER_RUN_FAILED);
  endtask

  task automatic finish_clean(input bit passes, input string what);
    finish_run(passes, 1'b1, what);
    if (plan_mode == MB_MODE_REPAIR && plan_pass_end[0] < plan_end) cover_hit(COVER_OUT_NO_FAIL);
  endtask

  // Aborts the planned run in cycle abort.
  task automatic abort_planned(input int abort, input string what);
    if (!plan_abort(abort)) fail({what, ": the abort falls after the end"});
    plan_abort_outputs(abort, 1'b1);
    apb.write_at(abort, MB_REG_CTRL, CTRL_ABORT, 1'b0, {what, ", abort"});
  endtask

  // Functional reset of the planned run, pin low for length cycles, so the
  // domain is in reset from first to first + length - 1.
  task automatic reset_planned(input int first, input int length);
    if (!plan_reset(first)) fail("the reset falls after the end");
    plan_reset_outputs(first);
    fork
      pulse_pin(0, first - RST_STAGES, length);
    join_none
  endtask

  // Powers up and starts the checks that run in every directed test.
  task automatic directed_begin();
    power_up_idle();
    power_on_flag = 1'b1;
    auto_last = 1'b0;
    want_nothing();
    monitor.start(8'h0, 1'b0, 1'b0);
    pins_start(1'b0);
  endtask

  function automatic int quarter(input int pass, input int numerator);
    return plan_pass_first[pass] + plan_pass_length * numerator / 4;
  endfunction

  // Cycle in the middle of the first pause of a pass.
  function automatic int pause_middle(input int pass);
    for (int i = 0; i < plan_entries; i++)
      if (plan_table[i][1:0] == MB_KIND_PAUSE)
        return plan_pass_first[pass] + plan_first[i] + plan_length[i] / 2;
    fail("the program has no pause");
    return plan_pass_first[pass];
  endfunction

  // Writes then reads every word of a memory through the functional port.
  task automatic fill_and_read(input int k, input int seed);
    for (int a = 0; a < WORDS; a++) fn.write_word(k, a, {4'(a), 32'(a * 32'h9e37_79b9 + seed)});
    for (int a = 0; a < WORDS; a++) fn.read_word(k, a);
  endtask

  task automatic wait_functional();
    while (!fn.idle()) @(negedge clk);
    idle_cycles(3);
  endtask

  // REGISTER RESET VALUES AND ACCESS RULES
  task automatic test_reg_reset();
    logic [11:0] unlisted[$];
    logic [11:0] read_only[$];
    logic [31:0] rows_mask;
    directed_begin();

    apb.expect_reg(MB_REG_ID, ID_VALUE, 1'b0, "ID");
    apb.expect_reg(MB_REG_CTRL, 32'h0, 1'b0, "CTRL");
    apb.expect_reg(MB_REG_MODE, MB_MODE_RESET, 1'b0, "MODE");
    apb.expect_reg(MB_REG_SELECT, 32'h0, 1'b0, "SELECT");
    expect_status(32'h0, "after reset");
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR");
    apb.expect_reg(MB_REG_IRQ_EN, 32'h0, 1'b0, "IRQ_EN");
    apb.expect_reg(MB_REG_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS");
    for (int i = 0; i < MB_ELEMS; i++)
      apb.expect_reg(elem_reg(i), 32'h0, 1'b0, $sformatf("ELEM%0d", i));
    check_results("after reset");
    for (int k = 0; k < MB_MEM_MAX; k++) begin
      apb.expect_reg(mem_reg(k, MB_MEM_REPAIR_ROWS), 32'h0, 1'b0, "REPAIR_ROWS");
      apb.expect_reg(mem_reg(k, MB_MEM_REPAIR_COLS), 32'h0, 1'b0, "REPAIR_COLS");
    end

    // UNLISTED ADDRESSES
    unlisted = '{12'h020, 12'h024, 12'h03c, 12'h080, 12'h0fc, 12'h11c, 12'h128, 12'h13c, 12'h15c,
                 12'h2fc, 12'h300, 12'h7fc, 12'hffc};
    foreach (unlisted[i]) begin
      apb.expect_reg(unlisted[i], 32'h0, 1'b1, "unlisted read");
      apb.write(unlisted[i], 32'hffff_ffff, 1'b1, "unlisted write");
    end
    apb.expect_reg(MB_REG_ID | 12'h3, ID_VALUE, 1'b0, "ID with paddr[1:0] set");
    apb.write(MB_REG_SELECT | 12'h2, 32'h1, 1'b0, "SELECT with paddr[1:0] set");
    apb.expect_reg(MB_REG_SELECT, 32'h1, 1'b0, "SELECT written with paddr[1:0] set");

    // READ-ONLY REGISTERS
    read_only = '{MB_REG_ID, MB_REG_STATUS, MB_REG_IRQ_STATUS};
    for (int k = 0; k < MB_MEM_MAX; k++)
      for (int offset = 0; offset <= 6'h18; offset += 4) read_only.push_back(mem_reg(k, 6'(offset)));
    foreach (read_only[i]) apb.write(read_only[i], 32'hffff_ffff, 1'b0, "read-only write");
    apb.expect_reg(MB_REG_ID, ID_VALUE, 1'b0, "ID after a write");
    expect_status(32'h0, "after a write");
    apb.expect_reg(MB_REG_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS after a write");
    check_results("after read-only writes");

    // FIELDS
    apb.write(MB_REG_CTRL, 32'h0, 1'b0, "CTRL without a command");
    apb.write(MB_REG_CTRL, 32'hffff_fffc, 1'b0, "CTRL unlisted bits");
    apb.expect_reg(MB_REG_CTRL, 32'h0, 1'b0, "CTRL reads 0");
    expect_status(32'h0, "after CTRL unlisted bits");
    apb.write(MB_REG_MODE, 32'hffff_ffff, 1'b0, "MODE all ones");
    apb.expect_reg(MB_REG_MODE, 32'h0000_0f1f, 1'b0, "MODE fields");
    apb.write(MB_REG_SELECT, 32'hffff_ffff, 1'b0, "SELECT all ones");
    apb.expect_reg(MB_REG_SELECT, 32'(ALL_MEMORIES), 1'b0, "SELECT fields");
    apb.write(MB_REG_IRQ_EN, 32'hffff_ffff, 1'b0, "IRQ_EN all ones");
    apb.expect_reg(MB_REG_IRQ_EN, 32'h7, 1'b0, "IRQ_EN fields");
    apb.write(MB_REG_IRQ_EN, 32'h0, 1'b0, "IRQ_EN clear");
    apb.write(MB_REG_ERR, 32'hffff_ffff, 1'b0, "ERR all ones");
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR W1C of nothing");
    for (int i = 0; i < MB_ELEMS; i++)
      apb.write(elem_reg(i), 32'hffff_ffff ^ 32'(i), 1'b0, $sformatf("ELEM%0d", i));
    for (int i = 0; i < MB_ELEMS; i++)
      apb.expect_reg(elem_reg(i), 32'h3ffff ^ 32'(i), 1'b0, $sformatf("ELEM%0d fields", i));

    // REPAIR FIELDS
    rows_mask = 32'h8000_8000 | (32'(ROWS - 1) << 16) | 32'(ROWS - 1);
    apb.write(mem_reg(0, MB_MEM_REPAIR_ROWS), 32'hffff_ffff, 1'b0, "REPAIR_ROWS all ones");
    apb.expect_reg(mem_reg(0, MB_MEM_REPAIR_ROWS), rows_mask, 1'b0, "REPAIR_ROWS fields");
    apb.write(mem_reg(0, MB_MEM_REPAIR_ROWS), row_set(3, 3), 1'b0, "two equal rows");
    apb.expect_reg(mem_reg(0, MB_MEM_REPAIR_ROWS), row_set(3, 3), 1'b0, "two equal rows");
    apb.write(mem_reg(0, MB_MEM_REPAIR_COLS), 32'hffff_a4e5, 1'b0, "columns 37 and 36");
    apb.expect_reg(mem_reg(0, MB_MEM_REPAIR_COLS), col_set(37, 36), 1'b0, "REPAIR_COLS fields");
    apb.write(mem_reg(0, MB_MEM_REPAIR_COLS), 32'h0000_3f3f, 1'b0, "invalid columns above 37");
    apb.expect_reg(mem_reg(0, MB_MEM_REPAIR_COLS), 32'h0000_3f3f, 1'b0, "invalid columns kept");
    apb.write(mem_reg(0, MB_MEM_REPAIR_COLS), 32'h0, 1'b0, "no columns");
    apb.write(mem_reg(0, MB_MEM_REPAIR_ROWS), 32'h0, 1'b0, "no rows");
    for (int k = NMEM; k < MB_MEM_MAX; k++) begin
      apb.write(mem_reg(k, MB_MEM_REPAIR_ROWS), row_set(1, 2), 1'b0, "REPAIR_ROWS above NMEM");
      apb.write(mem_reg(k, MB_MEM_REPAIR_COLS), col_set(1, 2), 1'b0, "REPAIR_COLS above NMEM");
      apb.expect_reg(mem_reg(k, MB_MEM_REPAIR_ROWS), 32'h0, 1'b0, "REPAIR_ROWS above NMEM");
      apb.expect_reg(mem_reg(k, MB_MEM_REPAIR_COLS), 32'h0, 1'b0, "REPAIR_COLS above NMEM");
    end

    // BYTE LANES
    apb.write(MB_REG_MODE, MB_MODE_RESET, 1'b0, "MODE");
    apb.write_strobe(MB_REG_MODE, 32'h0000_0a07, 4'b0010, 1'b0, "MODE byte 1");
    apb.expect_reg(MB_REG_MODE, 32'h0000_0a10, 1'b0, "MODE after byte 1");
    apb.write_strobe(MB_REG_MODE, 32'h0000_0005, 4'b0001, 1'b0, "MODE byte 0");
    apb.expect_reg(MB_REG_MODE, 32'h0000_0a05, 1'b0, "MODE after byte 0");
    apb.write_strobe(elem_reg(5), 32'h0003_ffff, 4'b0100, 1'b0, "ELEM5 byte 2");
    apb.expect_reg(elem_reg(5), 32'h0003_fffa, 1'b0, "ELEM5 after byte 2");
    apb.write_strobe(MB_REG_CTRL, CTRL_START, 4'b1110, 1'b0, "start without lane 0");
    expect_status(32'h0, "start without lane 0");
  endtask

  // REFUSED TRANSFERS
  task automatic test_reg_refused();
    int start;
    int abort;
    logic [31:0] mode_value;
    directed_begin();

    // REPAIR COLUMNS
    apb.write(mem_reg(0, MB_MEM_REPAIR_COLS), col_set(38, -1), 1'b1, "column 38");
    apb.write(mem_reg(0, MB_MEM_REPAIR_COLS), col_set(-1, 63), 1'b1, "column 63");
    apb.write(mem_reg(0, MB_MEM_REPAIR_COLS), col_set(12, 12), 1'b1, "column 12 twice");
    apb.expect_reg(mem_reg(0, MB_MEM_REPAIR_COLS), 32'h0, 1'b0, "refused column writes");
    apb.write(mem_reg(0, MB_MEM_REPAIR_COLS), col_set(37, 12), 1'b0, "columns 37 and 12");
    apb.write_strobe(mem_reg(0, MB_MEM_REPAIR_COLS), 32'h0000_8c00 | col_set(12, -1), 4'b0001, 1'b1,
                     "column 0 made equal to column 1");
    apb.write_strobe(mem_reg(0, MB_MEM_REPAIR_COLS), col_set(-1, 37), 4'b0010, 1'b1,
                     "column 1 made equal to column 0");
    apb.write_strobe(mem_reg(0, MB_MEM_REPAIR_COLS), col_set(-1, 38), 4'b0010, 1'b1,
                     "column 1 made 38");
    apb.write_strobe(mem_reg(0, MB_MEM_REPAIR_COLS), 32'h0000_2500, 4'b0010, 1'b0,
                     "column 1 made invalid 37");
    apb.expect_reg(mem_reg(0, MB_MEM_REPAIR_COLS), 32'h0000_25a5, 1'b0, "after lane writes");
    apb.write(mem_reg(0, MB_MEM_REPAIR_COLS), 32'h0, 1'b0, "no columns");

    // START AND ABORT TOGETHER, AND ABORT WHILE IDLE
    apb.write(MB_REG_CTRL, CTRL_START | CTRL_ABORT, 1'b1, "start and abort");
    apb.write(MB_REG_CTRL, CTRL_ABORT, 1'b0, "abort while idle");
    expect_status(32'h0, "after refused commands");
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR after refused commands");

    // START AROUND A FUNCTIONAL RESET
    // The pin is low for ten cycles from p, so the domain is in reset from
    // p + 3 to p + 12 and a start in p + 13 is taken. The run then holds a
    // pause of 2^20 clocks.
    configure(MB_MODE_REPAIR, 1'b0, 1'b0, 1'b0, 4'h1, 1, pause_program(20));
    load_live(1, row_set(2, -1), col_set(4, -1));
    if (clk !== 1'b0) @(negedge clk);
    abort = cycle + 4;
    fork
      pulse_pin(0, abort, 10);
    join_none
    apb.write_at(abort + 3, MB_REG_CTRL, CTRL_START, 1'b1, "start in the first cycle of a reset");
    apb.write_at(abort + 11, MB_REG_CTRL, CTRL_START, 1'b1, "start late in a reset");

    // WHILE ACTIVE
    mode_value = mode_word(MB_MODE_REPAIR, 1'b0, 1'b0, 1'b0, 4'h1);
    start_planned(abort + 13, 1'b0, start);
    apb.write(MB_REG_MODE, 32'h0000_0f01, 1'b1, "MODE while active");
    apb.write(MB_REG_SELECT, 32'h3, 1'b1, "SELECT while active");
    apb.write(elem_reg(0), 32'h9, 1'b1, "ELEM0 while active");
    apb.write(elem_reg(15), 32'h9, 1'b1, "ELEM15 while active");
    apb.write(mem_reg(0, MB_MEM_REPAIR_ROWS), row_set(1, -1), 1'b1, "REPAIR_ROWS while active");
    apb.write(mem_reg(1, MB_MEM_REPAIR_COLS), col_set(5, -1), 1'b1,
              "REPAIR_COLS of an unselected memory while active");
    apb.write(MB_REG_CTRL, CTRL_START, 1'b1, "start while active");
    apb.write(MB_REG_CTRL, CTRL_START | CTRL_ABORT, 1'b1, "start and abort while active");
    apb.write(MB_REG_IRQ_EN, 32'h0, 1'b0, "IRQ_EN while active");
    apb.write(MB_REG_ERR, 32'h0, 1'b0, "ERR while active");
    apb.write(MB_REG_CTRL, 32'h0, 1'b0, "CTRL without a command while active");
    apb.expect_reg(MB_REG_MODE, mode_value, 1'b0, "MODE kept");
    apb.expect_reg(MB_REG_SELECT, 32'h1, 1'b0, "SELECT kept");
    apb.expect_reg(elem_reg(0), 32'(cfg_table[0]), 1'b0, "ELEM0 kept");
    apb.expect_reg(elem_reg(15), 32'h0, 1'b0, "ELEM15 kept");
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR after refused writes");
    expect_live("while active");
    expect_status(ST_BUSY | ST_STARTED, "while active");

    if (clk !== 1'b0) @(negedge clk);
    abort = cycle + 3;
    if (!plan_abort(abort)) fail("the abort falls after the end");
    plan_abort_outputs(abort, 1'b1);
    apb.write_at(abort, MB_REG_CTRL, CTRL_ABORT, 1'b0, "abort");
    skip_to(plan_end + 2);
    apb.write(MB_REG_MODE, 32'h0000_0f01, 1'b0, "MODE after the run");
    apb.expect_reg(MB_REG_MODE, 32'h0000_0f01, 1'b0, "MODE after the run");
    load_live(1, 32'h0, 32'h0);
  endtask

  // ERR W1C AND EVENTS
  task automatic test_err_w1c();
    int start;
    int when;
    directed_begin();

    // PROGRAM ERROR
    apb.write(MB_REG_MODE, 32'h0000_0113, 1'b0, "mode 3");
    apb.write(MB_REG_SELECT, 32'h1, 1'b0, "SELECT");
    apb.write(MB_REG_CTRL, CTRL_START, 1'b0, "start with mode 3");
    apb.expect_reg(MB_REG_ERR, 32'h1, 1'b0, "ERR after a program error");
    apb.write(MB_REG_ERR, 32'h0000_ff00, 1'b0, "W1C of other bits");
    apb.expect_reg(MB_REG_ERR, 32'h1, 1'b0, "ERR kept");
    apb.write(MB_REG_ERR, 32'h1, 1'b0, "W1C of the program bit");
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR cleared");
    cover_hit(COVER_PROGRAM_ERROR);

    // DROPPED ACCESSES
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h1, ALL_MEMORIES, pause_program(20));
    start_planned(0, 1'b0, start);
    at_cycle(start + 10);
    fn.read_word(1, 3);
    idle_cycles(4);
    apb.expect_reg(MB_REG_ERR, 32'h0000_0200, 1'b0, "ERR after a drop on memory 1");
    fn.write_word(0, 5, 36'h1);
    idle_cycles(4);
    apb.expect_reg(MB_REG_ERR, 32'h0000_0300, 1'b0, "ERR after a drop on memory 0");
    apb.write(MB_REG_ERR, 32'h0000_0200, 1'b0, "W1C of bit 9");
    apb.expect_reg(MB_REG_ERR, 32'h0000_0100, 1'b0, "ERR after clearing bit 9");

    // EVENT AND CLEAR IN ONE CYCLE
    at_cycle(cycle + 1);
    when = cycle + 4;
    fn.request(0, when, 1'b0, 7, '0, 1'b0);
    apb.write_at(when, MB_REG_ERR, 32'h0000_0100, 1'b0, "W1C in the event cycle");
    idle_cycles(3);
    apb.expect_reg(MB_REG_ERR, 32'h0000_0100, 1'b0, "ERR after an event and a clear in one cycle");
    apb.write(MB_REG_ERR, 32'h0000_0100, 1'b0, "W1C of bit 8");
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR cleared");
    if (fn.dropped[0] != 2 || fn.dropped[1] != 1)
      fail($sformatf("%0d and %0d drops on memories 0 and 1, expected 2 and 1", fn.dropped[0],
                     fn.dropped[1]));
    cover_hit(COVER_DROPPED);

    if (clk !== 1'b0) @(negedge clk);
    when = cycle + 3;
    void'(plan_abort(when));
    plan_abort_outputs(when, 1'b1);
    apb.write_at(when, MB_REG_CTRL, CTRL_ABORT, 1'b0, "abort");
    skip_to(plan_end + 2);
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR after the run");
  endtask

  // DROP AND CLEAR AROUND THE EVENT
  // A drop in cycle t reads 1 from t + 2, so its bit is set at the end of
  // t + 1. A W1C in t + 1 meets the event and leaves the bit set, one in
  // t + 2 clears it.
  task automatic test_err_drop_clear();
    int start;
    int when;
    directed_begin();
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h1, 1, pause_program(20));
    start_planned(0, 1'b0, start);

    // FIRST CYCLE THE BIT READS 1
    at_cycle(start + 10);
    when = cycle + 4;
    fn.request(0, when, 1'b0, 2, '0, 1'b0);
    apb.expect_at(when + 1, MB_REG_ERR, 32'h0, 1'b0, "ERR in t + 1 of a drop");
    apb.expect_at(when + 3, MB_REG_ERR, 32'h0000_0100, 1'b0, "ERR in t + 3 of a drop");
    apb.write(MB_REG_ERR, 32'h0000_0100, 1'b0, "W1C of bit 8");
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR cleared after the first drop");

    // CLEAR IN T + 1
    if (clk !== 1'b0) @(negedge clk);
    when = cycle + 4;
    fn.request(0, when, 1'b1, 3, 36'h5_0505_0505, 1'b0);
    apb.write_at(when + 1, MB_REG_ERR, 32'h0000_0100, 1'b0, "W1C in t + 1 of a drop");
    apb.expect_reg(MB_REG_ERR, 32'h0000_0100, 1'b0, "ERR after a W1C in t + 1");
    apb.write(MB_REG_ERR, 32'h0000_0100, 1'b0, "W1C of bit 8");
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR cleared after the second drop");

    // CLEAR IN T + 2
    if (clk !== 1'b0) @(negedge clk);
    when = cycle + 4;
    fn.request(0, when, 1'b0, 4, '0, 1'b0);
    apb.write_at(when + 2, MB_REG_ERR, 32'h0000_0100, 1'b0, "W1C in t + 2 of a drop");
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR after a W1C in t + 2");
    if (fn.dropped[0] != 3) fail($sformatf("%0d drops on memory 0, expected 3", fn.dropped[0]));
    cover_hit(COVER_DROPPED);

    if (clk !== 1'b0) @(negedge clk);
    abort_planned(cycle + 3, "abort after the drops");
    want_clean(plan_op_cut);
    finish_run(1'b0, 1'b0, "run with three drops");
  endtask

  // INTERRUPT
  task automatic test_irq();
    int start;
    int when;
    directed_begin();

    // DONE
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h1, 1, short_program());
    start_planned(0, 1'b1, start);
    finish_clean(1'b1, "first run");
    at_cycle(cycle + 1);
    when = cycle + 3;
    apb.write_at(when, MB_REG_IRQ_EN, 32'h1, 1'b0, "done enable");
    at_cycle(when + 1);
    if (irq !== 1'b0) fail("irq high in the cycle after the enable write");
    at_cycle(when + 2);
    if (irq !== 1'b1) fail("irq low two cycles after the done enable");
    apb.expect_reg(MB_REG_IRQ_STATUS, 32'h1, 1'b0, "IRQ_STATUS with done");

    // The next start clears done, and the end sets it again.
    start_planned(0, 1'b1, start);
    at_cycle(start + 1);
    if (irq !== 1'b1) fail("irq low in cycle S + 1");
    at_cycle(start + 2);
    if (irq !== 1'b0) fail("irq high in cycle S + 2");
    at_cycle(plan_end + 1);
    if (irq !== 1'b0) fail("irq high in cycle E + 1");
    at_cycle(plan_end + 2);
    if (irq !== 1'b1) fail("irq low in cycle E + 2");
    finish_clean(1'b1, "second run");
    apb.write(MB_REG_IRQ_EN, 32'h0, 1'b0, "done disable");
    idle_cycles(2);
    if (irq !== 1'b0) fail("irq high after the enable was cleared");

    // PROGRAM ERROR
    apb.write(MB_REG_IRQ_EN, 32'h2, 1'b0, "program error enable");
    apb.write(MB_REG_MODE, 32'h0000_0013, 1'b0, "mode 3");
    if (clk !== 1'b0) @(negedge clk);
    when = cycle + 3;
    apb.write_at(when, MB_REG_CTRL, CTRL_START, 1'b0, "start with mode 3");
    at_cycle(when + 1);
    if (irq !== 1'b0) fail("irq high in cycle S + 1 of a program error");
    at_cycle(when + 2);
    if (irq !== 1'b1) fail("irq low in cycle S + 2 of a program error");
    apb.expect_reg(MB_REG_IRQ_STATUS, 32'h2, 1'b0, "IRQ_STATUS with a program error");
    if (clk !== 1'b0) @(negedge clk);
    when = cycle + 3;
    apb.write_at(when, MB_REG_ERR, 32'h1, 1'b0, "clear the program error");
    at_cycle(when + 1);
    if (irq !== 1'b1) fail("irq low in the cycle after the ERR clear");
    at_cycle(when + 2);
    if (irq !== 1'b0) fail("irq high two cycles after the ERR clear");

    // DROPPED ACCESS
    apb.write(MB_REG_IRQ_EN, 32'h4, 1'b0, "drop enable");
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h1, 1, pause_program(12));
    start_planned(0, 1'b0, start);
    at_cycle(start + 20);
    if (irq !== 1'b0) fail("irq high before the drop");
    fn.read_word(0, 9);
    idle_cycles(8);
    if (irq !== 1'b1) fail("irq low after a dropped access");
    apb.expect_reg(MB_REG_IRQ_STATUS, 32'h4, 1'b0, "IRQ_STATUS with a drop");
    apb.write(MB_REG_IRQ_EN, 32'h5, 1'b0, "done and drop enables");
    apb.write(MB_REG_ERR, 32'h0000_0100, 1'b0, "clear the drop");
    idle_cycles(2);
    apb.expect_reg(MB_REG_IRQ_STATUS, 32'h0, 1'b0, "IRQ_STATUS after the clear");
    if (irq !== 1'b0) fail("irq high after the drop was cleared");
    skip_to(plan_end + 2);
    apb.expect_reg(MB_REG_IRQ_STATUS, 32'h1, 1'b0, "IRQ_STATUS after the end");
    if (irq !== 1'b1) fail("irq low after the end with the done enable");
    expect_status(ST_STARTED | ST_DONE, "run with a drop");
    apb.write(MB_REG_IRQ_EN, 32'h0, 1'b0, "enables off");
  endtask

  // PROGRAM ERRORS
  // Each refused start sets ERR bit 0 in S + 1, shown at irq in S + 2, and
  // changes nothing else.
  task automatic refused_start(input logic [31:0] mode_value, input logic [NMEM-1:0] select,
                               input table_t entries, input string what);
    int when;
    logic [31:0] status;
    apb.write(MB_REG_MODE, mode_value, 1'b0, {what, ", MODE"});
    apb.write(MB_REG_SELECT, 32'(select), 1'b0, {what, ", SELECT"});
    write_table(entries);
    apb.read(MB_REG_STATUS, status, what);
    if (clk !== 1'b0) @(negedge clk);
    when = cycle + 3;
    apb.write_at(when, MB_REG_CTRL, CTRL_START, 1'b0, {what, ", start"});
    at_cycle(when + 1);
    if (irq !== 1'b0) fail({what, ": irq high in cycle S + 1"});
    at_cycle(when + 2);
    if (irq !== 1'b1) fail({what, ": irq low in cycle S + 2"});
    if (mb_busy !== '0) fail({what, ": mb_busy high"});
    apb.expect_reg(MB_REG_ERR, 32'h1, 1'b0, {what, ", ERR"});
    apb.expect_reg(MB_REG_STATUS, status, 1'b0, {what, ", STATUS unchanged"});
    check_results(what);
    expect_live(what);
    apb.write(MB_REG_ERR, 32'h1, 1'b0, {what, ", ERR clear"});
    cover_hit(COVER_PROGRAM_ERROR);
  endtask

  task automatic test_prog_errors();
    logic [17:0] none[$];
    int start;
    logic [31:0] good_mode;
    table_t entries;
    directed_begin();
    load_live(0, row_set(1, -1), col_set(3, -1));
    load_live(1, row_set(-1, 2), col_set(-1, 30));
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h3, ALL_MEMORIES, short_program());
    start_planned(0, 1'b1, start);
    finish_clean(1'b1, "run before the errors");
    apb.write(MB_REG_IRQ_EN, 32'h2, 1'b0, "program error enable");
    good_mode = mode_word(MB_MODE_REPAIR, 1'b0, 1'b1, 1'b0, 4'h1);

    refused_start(good_mode | 32'h3, ALL_MEMORIES, short_program(), "mode 3");
    cover_hit(COVER_PROGRAM_ERROR);
    refused_start(good_mode, '0, short_program(), "empty select");
    refused_start(good_mode & ~32'h0000_0f00, ALL_MEMORIES, short_program(), "empty background mask");
    refused_start(good_mode, ALL_MEMORIES, program_of(none), "empty table");
    refused_start(good_mode, ALL_MEMORIES, program_of('{pause(3)}), "pause without element");
    refused_start(good_mode, ALL_MEMORIES, program_of('{march(0, "w0"), 18'h3}), "kind 3");
    entries = program_of('{march(0, "w0"), march(0, "r0")});
    entries[1][5:3] = 3'd0;
    refused_start(good_mode, ALL_MEMORIES, entries, "element with no operation");
    entries[1][5:3] = 3'd7;
    refused_start(good_mode, ALL_MEMORIES, entries, "element of seven operations");
    refused_start(good_mode, ALL_MEMORIES, program_of('{march(0, "w0"), pause(25), march(0, "r0")}),
                  "pause of 2^25");
    refused_start(good_mode | 32'h13, ALL_MEMORIES, program_of(none), "built-in table with mode 3");
    apb.write(MB_REG_IRQ_EN, 32'h0, 1'b0, "enables off");

    // Entries after the end are not checked, and the built-in table ignores the element table.
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h1, 1,
              program_of('{march(0, "w0"), march(0, "r0"), 18'h0, 18'h3, pause(31)}));
    start_planned(0, 1'b1, start);
    finish_clean(1'b1, "bad entries after the end");
    configure(MB_MODE_VERIFY, 1'b0, 1'b0, 1'b1, 4'h8, 2, program_of('{18'h3}));
    start_planned(0, 1'b1, start);
    finish_clean(1'b1, "built-in table over a bad element table");
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h1, 1, program_of('{march(0, "w0"), pause(24),
              march(0, "r0")}));
    start_planned(0, 1'b0, start);
    at_cycle(start + 40);
    void'(plan_abort(cycle + 3));
    plan_abort_outputs(cycle + 3, 1'b1);
    apb.write_at(cycle + 3, MB_REG_CTRL, CTRL_ABORT, 1'b0, "abort the pause of 2^24");
    skip_to(plan_end + 2);
    expect_status(ST_STARTED | ST_DONE | ST_ABORTED, "pause of 2^24 accepted");
  endtask


  // FUNCTIONAL TRAFFIC ON UNSELECTED MEMORIES
  task automatic unselected_traffic(input bit fresh, input logic [3:0] mask, input bit builtin,
                                    input string what);
    int start;
    directed_begin();
    for (int k = 0; k < NMEM; k++) load_live(k, row_set(k + 1, -1), col_set(3 * k + 2, -1));
    for (int k = 1; k < NMEM; k++) fill_and_read(k, k);
    wait_functional();
    configure(MB_MODE_REPAIR, 1'b0, fresh, builtin, mask, 1, pause_program(5));
    for (int k = 1; k < NMEM; k++) fn.traffic_percent[k] = 60;
    start_planned(0, 1'b1, start);
    skip_to(plan_end + 2);
    for (int k = 1; k < NMEM; k++) fn.traffic_percent[k] = 0;
    for (int k = 1; k < NMEM; k++) for (int a = 0; a < WORDS; a++) fn.read_word(k, a);
    wait_functional();
    finish_clean(1'b1, what);
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, {what, ", ERR"});
    for (int k = 1; k < NMEM; k++)
      if (fn.dropped[k] != 0 || fn.reads_checked[k] < WORDS)
        fail($sformatf("%s: memory %0d had %0d drops and %0d checked reads", what, k,
                       fn.dropped[k], fn.reads_checked[k]));
  endtask

  task automatic test_fn_unselected();
    unselected_traffic(1'b0, 4'h1, 1'b1, "built-in table, live sets kept");
  endtask

  task automatic test_mb4_unselected();
    unselected_traffic(1'b1, 4'hF, 1'b0, "fresh run of memory 0");
  endtask

  // DROPPED ACCESSES
  task automatic test_fn_dropped();
    int start;
    directed_begin();
    fill_and_read(0, 7);
    wait_functional();
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h1, 1, short_program());
    if (!plan_program(cfg_builtin, cfg_table, cfg_mask)) fail("program error");
    if (clk !== 1'b0) @(negedge clk);
    start = cycle + 8;
    plan_run(start, cfg_mode, cfg_fast_row, cfg_fresh, cfg_select);
    fn.request(0, start + 1, 1'b0, 3, '0, 1'b0);
    fn.request(0, start + 2, 1'b1, 4, 36'h5_a5a5_a5a5, 1'b0);
    fn.request(0, start + 3, 1'b0, 4, '0, 1'b0);
    fn.request(0, start + 40, 1'b0, 6, '0, 1'b0);
    fn.request(0, plan_end, 1'b1, 6, 36'h1_2345_6789, 1'b0);
    fn.request(0, plan_end + 1, 1'b1, 7, 36'h9_8765_4321, 1'b0);
    fn.request(0, plan_end + 2, 1'b0, 7, '0, 1'b0);
    start_planned(start, 1'b0, start);
    wait_functional();
    finish_clean(1'b0, "run with drops");
    apb.expect_reg(MB_REG_ERR, 32'h0000_0100, 1'b0, "ERR after drops");
    if (fn.dropped[0] != 4 || fn.served[0] < 2 * WORDS + 3)
      fail($sformatf("%0d drops and %0d served accesses on memory 0, expected 4 and %0d",
                     fn.dropped[0], fn.served[0], 2 * WORDS + 3));
    cover_hit(COVER_DROPPED);
  endtask

  // ABORT IN EACH PASS AND IN A PAUSE
  task automatic aborted_run(input int where, input string what);
    int start;
    int abort;
    start_planned(0, 1'b0, start);
    case (where)
      0: abort = quarter(0, 1);
      1: abort = pause_middle(0);
      2: abort = plan_pass_end[0] + 1;
      3: abort = quarter(1, 2);
      default: abort = pause_middle(1);
    endcase
    abort_planned(abort, what);
    want_clean(plan_op_cut);
    finish_run(1'b0, 1'b0, what);
    case (where)
      0: cover_hit(COVER_ABORT_RAW);
      1: cover_hit(COVER_ABORT_PAUSE);
      2: cover_hit(COVER_ABORT_GAP);
      3: cover_hit(COVER_ABORT_VERIFY);
      default: begin
        cover_hit(COVER_ABORT_PAUSE);
        cover_hit(COVER_ABORT_VERIFY);
      end
    endcase
  endtask

  task automatic test_abort_passes();
    int start;
    directed_begin();
    load_live(0, row_set(2, -1), col_set(11, -1));
    if (NMEM > 1) load_live(1, row_set(-1, 5), col_set(36, 0));
    configure(MB_MODE_REPAIR, 1'b0, 1'b1, 1'b0, 4'h3, ALL_MEMORIES, pause_program(6));
    aborted_run(0, "abort in the raw pass");
    aborted_run(1, "abort in the raw pass's pause");
    aborted_run(2, "abort between the passes");
    aborted_run(3, "abort in the verify pass");
    aborted_run(4, "abort in the verify pass's pause");
    configure(MB_MODE_VERIFY, 1'b1, 1'b0, 1'b0, 4'h4, ALL_MEMORIES, pause_program(4));
    aborted_run(0, "abort in a verify run");
    configure(MB_MODE_REPAIR, 1'b0, 1'b1, 1'b0, 4'h3, ALL_MEMORIES, pause_program(6));
    start_planned(0, 1'b1, start);
    finish_clean(1'b1, "completed run after the aborts");
  endtask

  // An abort in E - 1 or later has no effect, one in E - 2 ends the run in E + 5.
  task automatic test_abort_edges();
    int start;
    int finish;
    directed_begin();
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h2, ALL_MEMORIES, short_program());

    start_planned(0, 1'b1, start);
    finish = plan_end;
    apb.write_at(finish - 1, MB_REG_CTRL, CTRL_ABORT, 1'b0, "abort in E - 1");
    finish_clean(1'b1, "abort in E - 1");

    start_planned(0, 1'b1, start);
    apb.write_at(plan_end, MB_REG_CTRL, CTRL_ABORT, 1'b0, "abort in E");
    finish_clean(1'b1, "abort in E");
    cover_hit(COVER_ABORT_LATE);

    start_planned(0, 1'b0, start);
    finish = plan_end;
    abort_planned(finish - 2, "abort in E - 2");
    if (plan_end != finish + 5) fail("abort in E - 2 planned wrongly");
    finish_clean(1'b0, "abort in E - 2");

    start_planned(0, 1'b0, start);
    abort_planned(start + 2, "abort in S + 2");
    finish_clean(1'b0, "abort in S + 2");
    if (plan_ops_before(plan_end) != 1) fail("abort in S + 2 planned wrongly");

    apb.write(MB_REG_CTRL, CTRL_ABORT, 1'b0, "abort while idle");
    idle_cycles(10);
    expect_status(ST_STARTED | ST_DONE | ST_ABORTED, "abort while idle");
  endtask

  // ABORT NEXT TO THE RAW PASS'S END
  // MEM_RESULT of one memory is read in every other cycle from E0 - 3 of the
  // raw pass to E + 2, and in the other cycles in the next run, except in
  // A - 1 and A + 1 where the abort holds the bus. A read issued in c is
  // counted from c + 6. A verify pass clears the compared flag from P + 1.
  function automatic logic [31:0] raw_end_result(input int c);
    int last;
    logic [31:0] value;
    last = c < plan_end ? c : plan_end;
    value = plan_staged() && c > plan_pass_end[0] ? 32'(MB_OUT_NO_FAIL) : 32'h0;
    if (plan_verify_goes_on() && last > plan_pass_first[1] && last - 5 <= plan_pass_first[1])
      return value;
    if (plan_read_before(last - 5)) value |= RESULT_COMPARED;
    return value;
  endfunction

  task automatic test_abort_raw_end();
    int start;
    int abort;
    int first;
    directed_begin();
    configure(MB_MODE_REPAIR, 1'b0, 1'b1, 1'b0, 4'h1, ALL_MEMORIES, short_program());
    for (int delta = -1; delta <= 2; delta++)
      for (int read = 0; read < 4; read++) begin
        int k;
        string what;
        k = read < 2 ? 0 : NMEM - 1;
        start_planned(0, 1'b0, start);
        abort = plan_pass_end[0] + delta;
        first = plan_pass_end[0] - 3 + read % 2;
        what = $sformatf("abort in E0 %s %0d, memory %0d", delta < 0 ? "-" : "+",
                         delta < 0 ? -delta : delta, k);
        if (!plan_abort(abort)) fail({what, ": the abort falls after the end"});
        plan_abort_outputs(abort, 1'b1);
        for (int c = first; c < abort - 1; c += 2)
          apb.expect_at(c, mem_reg(k, MB_MEM_RESULT), raw_end_result(c), 1'b0,
                        {what, $sformatf(", MEM_RESULT in A - %0d", abort - c)});
        apb.write_at(abort, MB_REG_CTRL, CTRL_ABORT, 1'b0, {what, ", abort"});
        for (int c = first; c <= plan_end + 2; c += 2)
          if (c > abort + 1)
            apb.expect_at(c, mem_reg(k, MB_MEM_RESULT), raw_end_result(c), 1'b0,
                          {what, $sformatf(", MEM_RESULT in A + %0d", c - abort)});
        want_clean(plan_end);
        finish_run(1'b0, 1'b0, what);
        cover_hit(delta > 0 ? COVER_ABORT_GAP : COVER_ABORT_RAW);
      end
  endtask

  // FUNCTIONAL RESET IN A RUN
  // The pin is low for 200 cycles, the cut run's results are read in the
  // reset, and a new start and functional accesses follow in the first cycle
  // after it.
  task automatic reset_in_run(input int where, input string what);
    int start;
    int first;
    int after;
    bit verify;
    directed_begin();
    load_live(0, row_set(3, -1), col_set(20, -1));
    if (NMEM > 1) begin
      load_live(1, row_set(4, 6), col_set(0, 37));
      fill_and_read(1, 4);
      wait_functional();
      fn.traffic_percent[1] = 50;
    end
    configure(MB_MODE_REPAIR, 1'b0, 1'b0, 1'b0, 4'h5, 1, pause_program(6));
    start_planned(0, 1'b0, start);
    case (where)
      0: first = quarter(0, 1);
      1: first = quarter(1, 3);
      default: first = pause_middle(0);
    endcase
    verify = where == 1;
    at_cycle(first - 8);
    apb.expect_reg(MB_REG_STATUS, ST_BUSY | ST_STARTED | ST_POWER_ON | (verify ? ST_VERIFY : 32'h0),
                   1'b0, {what, ", STATUS in the pass"});
    reset_planned(first, 200);
    after = first + 200;
    fn.request(0, after, 1'b1, 9, 36'h3_0303_0303, 1'b0);
    fn.request(0, after + 1, 1'b0, 9, '0, 1'b0);

    at_cycle(first + 2);
    want_clean(first - MB_PORT_LAG - 2);
    expect_status(ST_STARTED | ST_DONE | ST_ABORTED, {what, ", in the reset"});
    check_results({what, ", in the reset"});
    expect_live({what, ", in the reset"});

    plan_run(after, cfg_mode, cfg_fast_row, cfg_fresh, cfg_select);
    plan_outputs(1'b1);
    apb.write_at(after, MB_REG_CTRL, CTRL_START, 1'b0, {what, ", start in the first cycle after"});
    finish_clean(1'b1, {what, ", run after the reset"});
    if (NMEM > 1) begin
      fn.traffic_percent[1] = 0;
      if (fn.ignored[1] == 0) fail({what, ": no access of memory 1 fell in the reset"});
    end
    cover_hit(COVER_RST_RUN);
    if (verify) cover_hit(COVER_RST_VERIFY);
    if (where == 2) cover_hit(COVER_RST_PAUSE);
  endtask

  task automatic test_mb2_reset_raw();
    reset_in_run(0, "reset in the raw pass");
  endtask

  task automatic test_mb2_reset_verify();
    reset_in_run(1, "reset in the verify pass");
  endtask

  task automatic test_mb2_reset_pause();
    reset_in_run(2, "reset in a pause");
  endtask

  // REGISTER RESET IN A RUN
  // The run is aborted with A one cycle before the reset, the registers read
  // their reset values, and memory 1 keeps its traffic.
  task automatic test_preset_run();
    int start;
    int first;
    directed_begin();
    load_live(0, row_set(5, -1), col_set(2, -1));
    if (NMEM > 1) begin
      load_live(1, row_set(1, -1), col_set(33, -1));
      fill_and_read(1, 9);
      wait_functional();
      fn.traffic_percent[1] = 60;
    end
    apb.write(MB_REG_IRQ_EN, 32'h7, 1'b0, "IRQ_EN");
    configure(MB_MODE_REPAIR, 1'b0, 1'b0, 1'b0, 4'h1, 1, pause_program(6));
    start_planned(0, 1'b0, start);
    first = quarter(1, 1);
    if (!plan_preset(first)) fail("the register reset falls after the end");
    plan_abort_outputs(first - 1, 1'b0);
    fork
      pulse_pin(1, first - RST_STAGES, 8);
    join_none
    apb.expect_at(first + 1, MB_REG_ID, 32'h0, 1'b1, "read in the register reset");
    apb.write_at(first + 3, MB_REG_MODE, 32'h0000_0f01, 1'b1, "MODE write in the register reset");
    apb.write_at(first + 5, MB_REG_CTRL, CTRL_START, 1'b1, "start in the register reset");
    apb.write_at(first + 8, MB_REG_CTRL, CTRL_START, 1'b0, "start in the first cycle after");
    skip_to(plan_end + 2);
    apb.expect_reg(MB_REG_ERR, 32'h1, 1'b0, "ERR after the start with an empty select");
    apb.write(MB_REG_ERR, 32'h1, 1'b0, "ERR clear");
    want_nothing();
    expect_status(32'h0, "after the register reset");
    check_results("after the register reset");
    expect_live("after the register reset");
    apb.expect_reg(MB_REG_MODE, MB_MODE_RESET, 1'b0, "MODE after the register reset");
    apb.expect_reg(MB_REG_SELECT, 32'h0, 1'b0, "SELECT after the register reset");
    apb.expect_reg(MB_REG_IRQ_EN, 32'h0, 1'b0, "IRQ_EN after the register reset");
    apb.expect_reg(elem_reg(0), 32'h0, 1'b0, "ELEM0 after the register reset");
    if (NMEM > 1) begin
      fn.traffic_percent[1] = 0;
      for (int a = 0; a < WORDS; a++) fn.read_word(1, a);
      wait_functional();
      if (fn.dropped[1] != 0 || fn.ignored[1] != 0)
        fail("memory 1 lost accesses in the register reset");
    end
    cover_hit(COVER_PRESET_RUN);
  endtask

  // RESETS IN FUNCTIONAL TRAFFIC
  task automatic test_rst_traffic();
    int first;
    int ignored[NMEM];
    directed_begin();
    load_live(0, row_set(2, -1), col_set(7, -1));
    if (NMEM > 1) load_live(1, row_set(0, 1), col_set(35, 36));
    for (int k = 0; k < NMEM; k++) fill_and_read(k, 11 * k);
    wait_functional();
    for (int k = 0; k < NMEM; k++) fn.traffic_percent[k] = 80;

    // FUNCTIONAL RESET
    // In reset from first to first + 5, served again from first + 6.
    idle_cycles(50);
    first = cycle + 6;
    fork
      pulse_pin(0, first - RST_STAGES, 6);
    join_none
    for (int k = 0; k < NMEM; k++) begin
      fn.request(k, first - 1, 1'b1, 12, 36'h0_1111_0000 + 36'(k), 1'b0);
      fn.request(k, first, 1'b1, 12, 36'h0_2222_0000 + 36'(k), 1'b0);
      fn.request(k, first + 5, 1'b1, 13, 36'h0_3333_0000 + 36'(k), 1'b0);
      fn.request(k, first + 6, 1'b1, 13, 36'h0_4444_0000 + 36'(k), 1'b0);
      fn.request(k, first + 7, 1'b0, 12, '0, 1'b0);
      fn.request(k, first + 8, 1'b0, 13, '0, 1'b0);
    end
    idle_cycles(100);
    apb.expect_reg(MB_REG_ERR, 32'h0, 1'b0, "ERR after accesses in a functional reset");
    for (int k = 0; k < NMEM; k++) begin
      if (fn.ignored[k] < 2) fail($sformatf("memory %0d: %0d accesses ignored", k, fn.ignored[k]));
      ignored[k] = fn.ignored[k];
    end
    cover_hit(COVER_RST_TRAFFIC);

    // REGISTER RESET
    first = cycle + 6;
    fork
      pulse_pin(1, first - RST_STAGES, 6);
    join_none
    idle_cycles(100);
    expect_live("after a register reset in traffic");
    for (int k = 0; k < NMEM; k++) fn.traffic_percent[k] = 0;
    for (int k = 0; k < NMEM; k++) for (int a = 0; a < WORDS; a++) fn.read_word(k, a);
    wait_functional();
    for (int k = 0; k < NMEM; k++)
      if (fn.ignored[k] != ignored[k] || fn.reads_checked[k] < WORDS)
        fail($sformatf("memory %0d: %0d accesses ignored in the register reset, %0d reads checked",
                       k, fn.ignored[k] - ignored[k], fn.reads_checked[k]));
    cover_hit(COVER_PRESET_TRAFFIC);
  endtask

  // BOTH RESETS
  task automatic test_both_resets();
    directed_begin();
    for (int k = 0; k < NMEM; k++) load_live(k, row_set(k, k + 1), col_set(k, 37 - k));
    expect_live("loaded");
    pulse_pin(0, cycle + 2, 4);
    idle_cycles(6);
    expect_live("after a functional reset alone");
    pulse_pin(1, cycle + 2, 4);
    idle_cycles(6);
    expect_live("after a register reset alone");
    fork
      pulse_pin(0, cycle + 4, 5);
      pulse_pin(1, cycle + 4, 5);
    join
    idle_cycles(6);
    live_clear();
    forget_all();
    expect_live("after both resets");
    for (int k = 0; k < NMEM; k++) fill_and_read(k, 3 * k);
    wait_functional();
    cover_hit(COVER_BOTH_RESETS);
  endtask

  // POWER-ON RUN
  // Fresh repair run of the built-in table with all four backgrounds on every
  // memory, from the first cycle in which both domains are out of reset.
  task automatic plan_power_on(input int start);
    cfg_mode = MB_MODE_REPAIR;
    cfg_fast_row = 1'b0;
    cfg_fresh = 1'b1;
    cfg_builtin = 1'b1;
    cfg_mask = 4'hF;
    cfg_select = ALL_MEMORIES;
    if (!plan_program(1'b1, cfg_table, 4'hF)) fail("built-in table refused");
    plan_run(start, cfg_mode, 1'b0, 1'b1, ALL_MEMORIES);
    plan_outputs(1'b1);
    cover_config();
    cover_hit(COVER_POWER_ON);
  endtask

  task automatic power_up_auto(output int start);
    int released;
    power_up(1'b1, released);
    power_on_flag = 1'b1;
    auto_last = 1'b1;
    monitor.start(8'h0, 1'b0, 1'b0);
    pins_start(1'b0);
    start = released + RST_STAGES;
    plan_power_on(start);
  endtask

  task automatic test_mb1_poweron();
    int start;
    for (int k = 0; k < NMEM; k++) begin
      fill_memory(k, WORDS, '0, 0);
      live_rows[k] = '0;
      live_cols[k] = '0;
    end
    power_up_auto(start);
    at_cycle(start + 2);
    apb.write(MB_REG_CTRL, CTRL_START, 1'b1, "start during the power-on run");
    apb.write(MB_REG_MODE, 32'h0, 1'b1, "MODE during the power-on run");
    expect_status(ST_BUSY | ST_STARTED, "power-on run");
    skip_to(plan_end - 1);
    power_on_flag = 1'b0;
    finish_clean(1'b1, "power-on run");

    // A functional reset alone starts no second run.
    pulse_pin(0, cycle + 2, 4);
    idle_cycles(2000);
    expect_status(ST_STARTED | ST_DONE | ST_PASS, "after a functional reset");
    set_pin(2, cycle + 2, 1'b0);
    set_pin(2, cycle + 5, 1'b1);
    idle_cycles(50);
    expect_status(ST_STARTED | ST_DONE | ST_PASS, "after mb_auto fell and rose");
  endtask

  task automatic test_mb1_restart();
    int start;
    int first;
    power_up_auto(start);
    first = quarter(0, 1);
    reset_planned(first, 6);
    at_cycle(first + 2);
    expect_status(ST_STARTED | ST_DONE | ST_ABORTED, "power-on run cut by a functional reset");
    plan_power_on(first + 6);
    skip_to(plan_end - 1);
    power_on_flag = 1'b0;
    finish_clean(1'b1, "power-on run after the reset");
    cover_hit(COVER_RST_RUN);
  endtask

  // mb_auto rises later, in the cycle of a software start, and an abort
  // clears the power-on flag. Only a reset of both domains sets it again.
  task automatic test_mb1_auto_late();
    int start;
    int when;
    directed_begin();
    configure(MB_MODE_TEST, 1'b0, 1'b0, 1'b0, 4'h1, 1, short_program());
    if (clk !== 1'b0) @(negedge clk);
    when = cycle + 4;
    fork
      set_pin(2, when, 1'b1);
    join_none
    auto_last = 1'b1;
    plan_power_on(when);
    apb.write_at(when, MB_REG_CTRL, CTRL_START, 1'b1, "software start with the power-on start");
    abort_planned(quarter(0, 2), "abort of the power-on run");
    skip_to(plan_end + 2);
    power_on_flag = 1'b0;
    expect_status(ST_STARTED | ST_DONE | ST_ABORTED, "aborted power-on run");
    pulse_pin(0, cycle + 2, 4);
    idle_cycles(200);
    expect_status(ST_STARTED | ST_DONE | ST_ABORTED, "after a functional reset");

    // REGISTER RESET ALONE
    // The flag stays clear, so no run starts although mb_auto is high.
    if (clk !== 1'b0) @(negedge clk);
    when = cycle + 3;
    monitor.start(8'h0, 1'b1, 1'b0);
    monitor.expect_change(when + RST_STAGES, 8'h0, 1'b0, 1'b0);
    pulse_pin(1, when, 4);
    auto_last = 1'b0;
    idle_cycles(200);
    expect_status(32'h0, "after a register reset alone");

    // BOTH RESETS
    // Both pins low together set the flag, and the power-on run starts in
    // the first cycle in which both domains are out of reset.
    if (clk !== 1'b0) @(negedge clk);
    when = cycle + 3;
    fork
      pulse_pin(0, when, 4);
      pulse_pin(1, when, 4);
    join
    live_clear();
    forget_all();
    power_on_flag = 1'b1;
    auto_last = 1'b1;
    plan_power_on(when + 4 + RST_STAGES);
    at_cycle(plan_start + 4);
    expect_status(ST_BUSY | ST_STARTED, "power-on run after both resets");
    expect_live("power-on run after both resets");
    abort_planned(quarter(0, 1), "second abort of the power-on run");
    skip_to(plan_end + 2);
    power_on_flag = 1'b0;
    expect_status(ST_STARTED | ST_DONE | ST_ABORTED, "second aborted power-on run");
  endtask

  // LIVE SET KEPT AND EXTENDED
  // Memory 0 has column 7 stuck at 1 and a row repair loaded for it. The raw
  // pass of March C- on the solid background fails every r0, 3N reads, the
  // first at address 0 in entry 1. Each analyzer starts with the row spent,
  // and RCRC, the first to need only one more spare, takes column 7.
  function automatic void stuck_column_fault();
    fault_t fault;
    clear_faults();
    fault.kind = FAULT_COLUMN;
    fault.address = 0;
    fault.column = 7;
    fault.value = 1;
    faults[0].push_back(fault);
  endfunction

  function automatic void want_stuck_column(input logic [31:0] rows, input bit completed,
                                            input bit verify_read);
    want_nothing();
    want_result[0] = {30'h0, MB_OUT_REPAIRED} | (completed ? RESULT_GOOD : 32'h0) |
                     (verify_read ? RESULT_COMPARED : 32'h0);
    want_fails[0] = 32'(3 * WORDS);
    want_first[0] = 32'h8010_0000;
    want_bits0[0] = 32'h80;
    want_sol_rows[0] = rows;
    want_sol_cols[0] = col_set(7, -1);
  endfunction

  task automatic stuck_column_run(input bit fresh, input string what);
    int start;
    directed_begin();
    stuck_column_fault();
    load_live(0, row_set(3, -1), 32'h0);
    configure(MB_MODE_REPAIR, 1'b0, fresh, 1'b1, 4'h1, 1, cfg_table);
    start_planned(0, 1'b1, start);
    plan_rows[0] = fresh ? 32'h0 : row_set(3, -1);
    plan_cols[0] = col_set(7, -1);
    want_stuck_column(plan_rows[0], 1'b1, 1'b1);
    finish_run(1'b1, 1'b0, what);
    cover_hit(COVER_OUT_REPAIRED);
    cover_hit(COVER_FAULT_COLUMN);

    // Functional traffic through the new live set.
    for (int k = 0; k < NMEM; k++) fill_and_read(k, 5 * k);
    wait_functional();
  endtask

  task automatic test_mb3_extend();
    stuck_column_run(1'b0, "row repair extended by column 7");
  endtask

  task automatic test_mb3_fresh();
    stuck_column_run(1'b1, "fresh run over a row repair");
  endtask

  // Abort, functional reset and register reset in the verify pass leave the live set.
  task automatic test_mb3_cut();
    int start;
    int first;
    directed_begin();
    stuck_column_fault();
    load_live(0, row_set(3, -1), 32'h0);
    configure(MB_MODE_REPAIR, 1'b0, 1'b0, 1'b1, 4'h1, 1, cfg_table);

    start_planned(0, 1'b0, start);
    plan_cols[0] = col_set(7, -1);
    abort_planned(quarter(1, 2), "abort in the verify pass");
    want_stuck_column(row_set(3, -1), 1'b0, 1'b1);
    finish_run(1'b0, 1'b0, "abort in the verify pass");

    start_planned(0, 1'b0, start);
    plan_cols[0] = col_set(7, -1);
    first = quarter(1, 2);
    reset_planned(first, 6);
    want_stuck_column(row_set(3, -1), 1'b0, 1'b1);
    finish_run(1'b0, 1'b0, "functional reset in the verify pass");

    start_planned(0, 1'b0, start);
    plan_cols[0] = col_set(7, -1);
    first = quarter(1, 2);
    if (!plan_preset(first)) fail("the register reset falls after the end");
    plan_abort_outputs(first - 1, 1'b0);
    pulse_pin(1, first - RST_STAGES, 4);
    skip_to(plan_end + 2);
    want_nothing();
    expect_status(32'h0, "register reset in the verify pass");
    check_results("register reset in the verify pass");
    expect_live("register reset in the verify pass");
    cover_hit(COVER_ABORT_VERIFY);
    cover_hit(COVER_RST_VERIFY);
    cover_hit(COVER_PRESET_RUN);
  endtask

  // EMPTY FIELDS
  task automatic test_mb4_empty_fields();
    int start;
    logic [17:0] none[$];
    logic [31:0] repair;
    directed_begin();
    for (int k = 0; k < NMEM; k++) load_live(k, row_set(k + 2, -1), col_set(k + 30, -1));
    configure(MB_MODE_REPAIR, 1'b0, 1'b0, 1'b1, 4'h1, ALL_MEMORIES, cfg_table);
    start_planned(0, 1'b1, start);
    finish_clean(1'b1, "repair run before the errors");
    apb.write(MB_REG_IRQ_EN, 32'h2, 1'b0, "program error enable");
    repair = mode_word(MB_MODE_REPAIR, 1'b0, 1'b1, 1'b0, 4'h0);
    refused_start(repair, 2'b11, short_program(), "background mask 0");
    refused_start(repair | 32'h100, 0, short_program(), "memory select 0");
    refused_start(repair | 32'h100, 2'b11, program_of(none), "empty table");
    refused_start(repair | 32'h110, 0, program_of(none), "built-in table, memory select 0");
    apb.write(MB_REG_IRQ_EN, 32'h0, 1'b0, "enables off");
  endtask

  // REGISTER RESET UNDER TRAFFIC ON A REPAIRED MEMORY
  // Memory 0 has column 5 stuck at 1 and row 2 dead, covered by its live set.
  task automatic test_mb5_preset();
    fault_t fault;
    directed_begin();
    clear_faults();
    fault.kind = FAULT_COLUMN;
    fault.address = 0;
    fault.column = 5;
    fault.value = 1;
    faults[0].push_back(fault);
    fault.kind = FAULT_DEAD_ROW;
    fault.address = 2;
    faults[0].push_back(fault);
    load_live(0, row_set(2, -1), col_set(5, -1));
    for (int a = 0; a < WORDS; a++) fn.write_word(0, a, ~{4'(a), 32'(a * 32'h2545_f491)});
    wait_functional();
    fn.traffic_percent[0] = 70;
    idle_cycles(40);
    fork
      pulse_pin(1, cycle + 2, 6);
    join_none
    idle_cycles(200);
    fn.traffic_percent[0] = 0;
    for (int a = 0; a < WORDS; a++) fn.read_word(0, a);
    wait_functional();
    expect_live("after the register reset");
    if (fn.reads_checked[0] < WORDS) fail("too few reads checked on memory 0");
    if (fired[0][FAULT_COLUMN] == 0) fail("the stuck column was never read");
    cover_hit(COVER_PRESET_TRAFFIC);
  endtask

  // MODEL CASES
  task automatic test_case();
    play_case();
  endtask

  // A case folder is always played, with its directed name only as a label.
  task automatic run_test(input string name);
    if (case_folder != "") begin
      test_case();
      return;
    end
    case (name)
      "reg_reset": test_reg_reset();
      "reg_refused": test_reg_refused();
      "err_w1c": test_err_w1c();
      "err_drop_clear": test_err_drop_clear();
      "irq": test_irq();
      "prog_errors": test_prog_errors();
      "fn_unselected": test_fn_unselected();
      "fn_dropped": test_fn_dropped();
      "abort_passes": test_abort_passes();
      "abort_edges": test_abort_edges();
      "abort_raw_end": test_abort_raw_end();
      "mb2_reset_raw": test_mb2_reset_raw();
      "mb2_reset_verify": test_mb2_reset_verify();
      "mb2_reset_pause": test_mb2_reset_pause();
      "preset_run": test_preset_run();
      "rst_traffic": test_rst_traffic();
      "both_resets": test_both_resets();
      "mb1_poweron": test_mb1_poweron();
      "mb1_restart": test_mb1_restart();
      "mb1_auto_late": test_mb1_auto_late();
      "mb3_extend": test_mb3_extend();
      "mb3_fresh": test_mb3_fresh();
      "mb3_cut": test_mb3_cut();
      "mb4_empty_fields": test_mb4_empty_fields();
      "mb4_unselected": test_mb4_unselected();
      "mb5_preset": test_mb5_preset();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
