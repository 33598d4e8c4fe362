  // MODEL CASES
  // A case folder from mb_gen.py holds a script of inputs by cycle, the
  // expected outputs, and every storage access of every memory. Case cycle 0
  // is placed a few cycles after power-up.
  localparam int SCRIPT_APB_WRITE = 1;
  localparam int SCRIPT_APB_READ = 2;
  localparam int SCRIPT_FN_WRITE = 3;
  localparam int SCRIPT_FN_READ = 4;
  localparam int SCRIPT_AUTO = 5;
  localparam int SCRIPT_RST = 6;
  localparam int SCRIPT_PRESET = 7;

  typedef struct {
    int cycle;
    int kind;
    int arg;
    int address;
    logic [47:0] value_a;
    logic [47:0] value_b;
  } script_t;

  string case_folder;
  logic [31:0] case_words[16];
  int case_base;
  int case_last;
  script_t script_lines[$];
  logic [255:0] case_runs[$];
  int trace_handle[NMEM];
  logic [95:0] trace_line[NMEM];
  bit trace_have[NMEM];
  int trace_read[NMEM];
  int trace_total[NMEM];
  int script_reads;

  function automatic int open_file(input string name);
    int handle;
    handle = $fopen({case_folder, "/", name}, "r");
    if (handle == 0) fail($sformatf("%s/%s missing", case_folder, name));
    return handle;
  endfunction

  function automatic bit load_case();
    int handle;
    int code;
    logic [159:0] line;
    logic [255:0] run;
    logic [127:0] fault_line;
    logic [39:0] fill[WORDS];
    handle = open_file("case.hex");
    if (handle == 0) return 1'b0;
    $fclose(handle);
    foreach (case_words[i]) case_words[i] = '0;
    $readmemh({case_folder, "/case.hex"}, case_words, 0, 15);
    if (int'(case_words[0]) != NMEM || int'(case_words[1]) != ADDR_W) begin
      fail($sformatf("case is for NMEM %0d ADDR_W %0d, build has %0d %0d", case_words[0],
                     case_words[1], NMEM, ADDR_W));
      return 1'b0;
    end
    case_last = int'(case_words[6]);

    // SCRIPT
    handle = open_file("script.hex");
    if (handle == 0) return 1'b0;
    script_lines.delete();
    for (int i = 0; i < int'(case_words[2]); i++) begin
      script_t entry;
      code = $fscanf(handle, "%h\n", line);
      if (code != 1) begin
        fail($sformatf("script.hex ends at line %0d of %0d", i, case_words[2]));
        $fclose(handle);
        return 1'b0;
      end
      entry.cycle = int'(line[159:128]);
      entry.kind = int'(line[127:120]);
      entry.arg = int'(line[119:112]);
      entry.address = int'(line[111:96]);
      entry.value_a = line[95:48];
      entry.value_b = line[47:0];
      if (entry.kind < SCRIPT_APB_WRITE || entry.kind > SCRIPT_PRESET ||
          ((entry.kind == SCRIPT_FN_WRITE || entry.kind == SCRIPT_FN_READ) && entry.arg >= NMEM)) begin
        fail($sformatf("script.hex line %0d: kind %0d memory %0d", i, entry.kind, entry.arg));
        $fclose(handle);
        return 1'b0;
      end
      script_lines.push_back(entry);
    end
    $fclose(handle);

    // RUNS
    handle = open_file("runs.hex");
    if (handle == 0) return 1'b0;
    case_runs.delete();
    for (int i = 0; i < int'(case_words[3]); i++) begin
      code = $fscanf(handle, "%h\n", run);
      if (code != 1) begin
        fail("runs.hex is short");
        $fclose(handle);
        return 1'b0;
      end
      case_runs.push_back(run);
    end
    $fclose(handle);

    // FAULTS AND FILL
    clear_faults();
    handle = open_file("faults.hex");
    if (handle == 0) return 1'b0;
    for (int i = 0; i < int'(case_words[4]); i++) begin
      fault_t fault;
      int k;
      code = $fscanf(handle, "%h\n", fault_line);
      if (code != 1) begin
        fail("faults.hex is short");
        $fclose(handle);
        return 1'b0;
      end
      k = int'(fault_line[127:120]);
      fault.kind = int'(fault_line[119:112]);
      fault.address = int'(fault_line[111:96]);
      fault.column = int'(fault_line[95:88]);
      fault.address2 = int'(fault_line[87:72]);
      fault.column2 = int'(fault_line[71:64]);
      fault.polarity = int'(fault_line[63:56]);
      fault.value = int'(fault_line[55:48]);
      fault.hold = int'(fault_line[31:0]);
      if (k >= NMEM || fault.kind < FAULT_STUCK || fault.kind > FAULT_RETENTION ||
          fault.column > 38 || fault.column2 > 38 || fault.address >= WORDS ||
          fault.address2 >= WORDS) begin
        fail($sformatf("faults.hex line %0d does not fit the build", i));
        $fclose(handle);
        return 1'b0;
      end
      faults[k].push_back(fault);
    end
    $fclose(handle);
    for (int k = 0; k < NMEM; k++) begin
      string name;
      name = $sformatf("fill_%0d.hex", k);
      handle = open_file(name);
      if (handle == 0) return 1'b0;
      $fclose(handle);
      foreach (fill[a]) fill[a] = 'x;
      $readmemh({case_folder, "/", name}, fill, 0, WORDS - 1);
      if ($isunknown(fill[WORDS-1])) begin
        fail($sformatf("%s is short", name));
        return 1'b0;
      end
      for (int a = 0; a < WORDS; a++) store[k][a] = fill[a][38:0];
    end

    // TRACES
    for (int k = 0; k < NMEM; k++) begin
      trace_total[k] = int'(case_words[8+k]);
      trace_read[k] = 0;
      trace_have[k] = 1'b0;
      trace_handle[k] = open_file($sformatf("trace_%0d.hex", k));
      if (trace_handle[k] == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void trace_advance(input int k);
    int code;
    trace_have[k] = 1'b0;
    store_model[k] = 1'b0;
    if (trace_read[k] >= trace_total[k]) return;
    code = $fscanf(trace_handle[k], "%h\n", trace_line[k]);
    if (code != 1) begin
      fail($sformatf("trace_%0d.hex ends at line %0d of %0d", k, trace_read[k], trace_total[k]));
      trace_total[k] = trace_read[k];
      return;
    end
    trace_read[k]++;
    trace_have[k] = 1'b1;
    store_model[k] = trace_line[k][61] && trace_line[k][56];
    store_model_cycle[k] = case_base + int'(trace_line[k][95:64]);
    store_model_address[k] = int'(trace_line[k][50:40]);
    store_model_data[k] = trace_line[k][38:0];
  endfunction

  function automatic expected_access_t trace_access(input int k, input int t);
    expected_access_t wanted;
    int when;
    wanted.valid = 1'b0;
    wanted.data_known = 1'b1;
    while (trace_have[k]) begin
      when = case_base + int'(trace_line[k][95:64]);
      if (when >= t) break;
      pins_fail($sformatf("memory %0d: trace line %0d for cycle %0d out of order", k,
                          trace_read[k], when - case_base));
      trace_advance(k);
    end
    if (!trace_have[k] || when != t) return wanted;
    wanted.valid = 1'b1;
    wanted.data_known = !trace_line[k][61];
    wanted.write = trace_line[k][56];
    wanted.address = int'(trace_line[k][50:40]);
    wanted.data = trace_line[k][38:0];
    wanted.source = $sformatf("trace line %0d, case cycle %0d", trace_read[k], t - case_base);
    trace_advance(k);
    return wanted;
  endfunction

  // Outputs of pins.hex, in absolute cycles.
  function automatic bit load_outputs();
    int handle;
    int code;
    logic [63:0] line;
    handle = open_file("pins.hex");
    if (handle == 0) return 1'b0;
    for (int i = 0; i < int'(case_words[5]); i++) begin
      outputs_t entry;
      code = $fscanf(handle, "%h\n", line);
      if (code != 1) begin
        fail("pins.hex is short");
        $fclose(handle);
        return 1'b0;
      end
      entry.cycle = case_base + int'(line[63:32]);
      entry.busy = line[23:16];
      entry.done = line[8];
      entry.pass = line[4];
      entry.irq = line[0];
      entry.irq_known = 1'b1;
      if (i == 0) monitor.start(entry.busy, entry.done, entry.pass);
      else monitor.add(entry);
    end
    $fclose(handle);
    return 1'b1;
  endfunction

  // SCRIPT PLAYERS
  task automatic play_apb();
    foreach (script_lines[i]) begin
      script_t entry;
      logic [31:0] data;
      logic [31:0] mask;
      bit error;
      int access;
      entry = script_lines[i];
      if (entry.kind != SCRIPT_APB_WRITE && entry.kind != SCRIPT_APB_READ) continue;
      apb.transfer(case_base + entry.cycle + 1, entry.kind == SCRIPT_APB_WRITE, 12'(entry.address),
                   entry.value_a[31:0], 4'(entry.arg), data, error, access);
      if (entry.kind == SCRIPT_APB_WRITE) begin
        if (error !== entry.value_b[0]) begin
          fail($sformatf("APB write 0x%03x = 0x%08x in case cycle %0d: pslverr %0d, expected %0d",
                         entry.address, entry.value_a[31:0], access - case_base, error,
                         entry.value_b[0]));
        end
      end else begin
        mask = entry.value_b[31:0];
        script_reads++;
        if (error !== entry.value_b[32] || (data & mask) !== (entry.value_a[31:0] & mask)) begin
          fail($sformatf("APB read 0x%03x (%s) in case cycle %0d: 0x%08x pslverr %0d, expected 0x%08x %0d",
                         entry.address, register_name(12'(entry.address)), access - case_base,
                         data, error, entry.value_a[31:0], entry.value_b[32]));
        end
      end
    end
  endtask

  // Lines of one cycle are driven at the same edge.
  task automatic play_levels();
    int last;
    last = -1;
    foreach (script_lines[i]) begin
      script_t entry;
      int when;
      entry = script_lines[i];
      if (entry.kind < SCRIPT_AUTO) continue;
      when = case_base + entry.cycle;
      if (when != last) begin
        at_cycle(when - 1);
        @(posedge clk);
        last = when;
      end
      case (entry.kind)
        SCRIPT_AUTO: mb_auto <= entry.value_a[0];
        SCRIPT_RST: rst_n <= entry.value_a[0];
        default: presetn <= entry.value_a[0];
      endcase
    end
  endtask

  function automatic void post_functional();
    foreach (script_lines[i]) begin
      script_t entry;
      entry = script_lines[i];
      if (entry.kind == SCRIPT_FN_WRITE || entry.kind == SCRIPT_FN_READ)
        fn.request(entry.arg, case_base + entry.cycle, entry.kind == SCRIPT_FN_WRITE,
                   entry.address, entry.value_a[35:0], 1'b1);
    end
  endfunction

  function automatic string register_name(input logic [11:0] address);
    logic [11:0] word;
    string names[10];
    word = address & 12'hffc;
    names = '{"MEM_RESULT", "MEM_FAILS", "MEM_FIRST", "MEM_FIRST_BITS0", "MEM_FIRST_BITS1",
              "MEM_SOL_ROWS", "MEM_SOL_COLS", "-", "MEM_REPAIR_ROWS", "MEM_REPAIR_COLS"};
    case (word)
      MB_REG_ID: return "ID";
      MB_REG_CTRL: return "CTRL";
      MB_REG_MODE: return "MODE";
      MB_REG_SELECT: return "SELECT";
      MB_REG_STATUS: return "STATUS";
      MB_REG_ERR: return "ERR";
      MB_REG_IRQ_EN: return "IRQ_EN";
      MB_REG_IRQ_STATUS: return "IRQ_STATUS";
      default: ;
    endcase
    if (word >= MB_REG_ELEM && word < MB_REG_ELEM + 12'h40)
      return $sformatf("ELEM%0d", (word - MB_REG_ELEM) / 4);
    if (word >= MB_REG_MEM && word < MB_REG_MEM + 8 * MB_MEM_STRIDE && word[5:2] < 10)
      return $sformatf("%s of memory %0d", names[word[5:2]], (word - MB_REG_MEM) / MB_MEM_STRIDE);
    return "unlisted";
  endfunction

  // CASE RUN
  task automatic play_case();
    bit loaded;
    power_up_idle();
    loaded = load_case();
    if (!loaded) return;
    case_base = cycle + 4;
    script_reads = 0;
    check_case_runs();
    if (!load_outputs()) return;
    post_functional();
    watchdog_limit = case_base + case_last + 1000;

    // Storage content and retention clocks as of case cycle 0.
    at_cycle(case_base - 1);
    for (int k = 0; k < NMEM; k++) for (int a = 0; a < WORDS; a++) written[k][a] = case_base;
    pins_start(1'b1);
    for (int k = 0; k < NMEM; k++) trace_advance(k);

    fork
      play_apb();
      play_levels();
    join
    skip_to(case_base + case_last + 1);
    pins_checking = 1'b0;
    monitor.checking = 1'b0;

    for (int k = 0; k < NMEM; k++) begin
      if (trace_have[k] || trace_read[k] != trace_total[k])
        fail($sformatf("memory %0d: %0d of %0d trace lines seen", k,
                       trace_read[k] - int'(trace_have[k]), trace_total[k]));
      $fclose(trace_handle[k]);
    end
    if (!fn.idle()) fail("functional accesses left after the last case cycle");
    cover_case();
    $display("case %s: %0d cycles, %0d runs, %0d register reads", case_folder, case_last,
             case_runs.size(), script_reads);
  endtask

  // RULE CHECKS OF THE CASE
  // The runs of runs.hex are checked against the schedule rules: the pass
  // boundaries and operation count of a completed run from its program, and
  // E = A + 7 after an accepted abort.
  function automatic void check_case_runs();
    logic [17:0] entries[MB_ELEMS];
    int next_line;
    foreach (entries[i]) entries[i] = '0;
    next_line = 0;
    foreach (case_runs[r]) begin
      int start;
      int finish;
      logic [31:0] flags;
      int abort;
      int expected_end;
      int raw_end;
      int preset;
      int cut;
      int cut_end;
      int functional;
      start = int'(case_runs[r][255:224]);
      finish = int'(case_runs[r][223:192]);
      flags = case_runs[r][191:160];

      // Element table as written before the start.
      while (next_line < script_lines.size() && script_lines[next_line].cycle + 1 < start) begin
        script_t entry;
        entry = script_lines[next_line++];
        if (entry.kind == SCRIPT_PRESET && entry.value_a[0] == 1'b0)
          foreach (entries[i]) entries[i] = '0;
        if (entry.kind == SCRIPT_APB_WRITE && entry.value_b[0] == 1'b0 &&
            entry.address >= MB_REG_ELEM && entry.address < MB_REG_ELEM + 64)
          for (int lane = 0; lane < 3; lane++)
            if (entry.arg[lane]) begin
              int index;
              index = (entry.address - MB_REG_ELEM) / 4;
              if (lane < 2) entries[index][8*lane+:8] = entry.value_a[8*lane+:8];
              else entries[index][17:16] = entry.value_a[17:16];
            end
      end

      abort = -1;
      foreach (script_lines[i])
        if (script_lines[i].kind == SCRIPT_APB_WRITE && script_lines[i].address == MB_REG_CTRL &&
            script_lines[i].value_a[1] && !script_lines[i].value_b[0] &&
            script_lines[i].cycle + 1 > start && script_lines[i].cycle + 1 <= finish &&
            abort < 0)
          abort = script_lines[i].cycle + 1;

      // A register reset alone whose first cycle R falls in the run acts as an
      // abort in R - 1, and also cuts a run whose end cycle is R. A functional
      // reset ends the run in its first cycle, also when that is the abort's
      // cycle or in its drain.
      preset = -1;
      functional = -1;
      foreach (script_lines[i])
        if (!script_lines[i].value_a[0] && script_lines[i].cycle + RST_STAGES > start &&
            script_lines[i].cycle + RST_STAGES <= finish + 1) begin
          if (script_lines[i].kind == SCRIPT_RST && functional < 0)
            functional = script_lines[i].cycle + RST_STAGES;
          if (script_lines[i].kind == SCRIPT_PRESET && preset < 0)
            preset = script_lines[i].cycle + RST_STAGES;
        end
      if (functional >= 0 && (preset < 0 || functional <= preset)) preset = -1;
      if (preset >= 0 && preset - 1 < start + 1) preset = -1;

      if (!plan_program(flags[4], entries, flags[11:8])) begin
        fail($sformatf("runs.hex run %0d: the program in use is a program error", r));
        continue;
      end
      raw_end = start + 2 + plan_pass_length - 1 + MB_DRAIN;
      expected_end = raw_end;
      if (flags[1:0] == MB_MODE_REPAIR) expected_end = raw_end + MB_PASS_GAP + plan_pass_length - 1 + MB_DRAIN;
      if (flags[17] && finish != expected_end)
        fail($sformatf("runs.hex run %0d: completed run ends in %0d, the schedule gives %0d", r,
                       finish, expected_end));
      if (flags[17] && flags[1:0] == MB_MODE_REPAIR && int'(case_runs[r][127:96]) != raw_end)
        fail($sformatf("runs.hex run %0d: raw pass ends in %0d, the schedule gives %0d", r,
                       case_runs[r][127:96], raw_end));
      if (flags[17] && flags[1:0] == MB_MODE_REPAIR &&
          int'(case_runs[r][95:64]) != raw_end + MB_PASS_GAP)
        fail($sformatf("runs.hex run %0d: verify pass begins in %0d, the schedule gives %0d", r,
                       case_runs[r][95:64], raw_end + MB_PASS_GAP));
      if (flags[17] && int'(case_runs[r][63:32]) != plan_operations(flags[1:0] == MB_MODE_REPAIR))
        fail($sformatf("runs.hex run %0d: %0d operations, the program gives %0d", r,
                       case_runs[r][63:32], plan_operations(flags[1:0] == MB_MODE_REPAIR)));
      if (preset >= 0 && preset == expected_end && (finish != expected_end || flags[17]))
        fail($sformatf("runs.hex run %0d: register reset in its end cycle %0d, run ends in %0d %s", r,
                       preset, finish, flags[17] ? "completed" : "cut"));
      cut = abort;
      if (preset >= 0 && (abort < 0 || preset - 1 < abort)) cut = preset - 1;
      cut_end = cut + 7;
      if (functional >= cut && functional < cut_end) cut_end = functional;
      if (cut >= 0 && expected_end > cut + 1 && (finish != cut_end || !flags[18]))
        fail($sformatf("runs.hex run %0d: abort in case cycle %0d, run ends in %0d, expected %0d", r,
                       cut, finish, cut_end));
      if (preset == expected_end + 1 && !flags[17])
        fail($sformatf("runs.hex run %0d: register reset from E + 1 cuts the run", r));
      cover_run(flags, start, finish, abort, raw_end);
    end
  endfunction

  // Operations per memory of a completed run of the planned program.
  function automatic int plan_operations(input bit two_passes);
    int count;
    count = 0;
    for (int i = 0; i < plan_entries; i++)
      if (plan_table[i][1:0] == MB_KIND_MARCH) count += int'(plan_table[i][5:3]) * WORDS;
    return count * plan_background_count * (two_passes ? 2 : 1);
  endfunction

  // CASE COVERAGE
  // Schedule position of cycle c in a pass that begins in first: 1 in a
  // pause entry, 0 elsewhere in the pass, -1 outside it.
  function automatic int pass_position(input int c, input int first);
    int offset;
    int entry;
    if (c < first || c >= first + plan_pass_length) return -1;
    offset = (c - first) % plan_background_length;
    entry = 0;
    while (entry + 1 < plan_entries && plan_first[entry+1] <= offset) entry++;
    return plan_table[entry][1:0] == MB_KIND_PAUSE ? 1 : 0;
  endfunction

  function automatic void cover_run(input logic [31:0] flags, input int start, input int finish,
                                    input int abort, input int raw_end);
    int verify_first;
    case (flags[1:0])
      MB_MODE_TEST: cover_hit(COVER_MODE_TEST);
      MB_MODE_REPAIR: cover_hit(COVER_MODE_REPAIR);
      default: cover_hit(COVER_MODE_VERIFY);
    endcase
    cover_hit(flags[2] ? COVER_FAST_ROW : COVER_FAST_COLUMN);
    if (flags[8]) cover_hit(COVER_BG_SOLID);
    if (flags[9]) cover_hit(COVER_BG_CHECKER);
    if (flags[10]) cover_hit(COVER_BG_ROW_STRIPE);
    if (flags[11]) cover_hit(COVER_BG_COL_STRIPE);
    if (flags[11:8] == 4'hF) cover_hit(COVER_BG_ALL);
    cover_hit(flags[4] ? COVER_BUILTIN : COVER_USER_TABLE);
    if (flags[3] && flags[1:0] == MB_MODE_REPAIR) cover_hit(COVER_FRESH);
    if (flags[16]) cover_hit(COVER_POWER_ON);
    for (int i = 0; i < plan_entries; i++) begin
      if (plan_table[i][1:0] == MB_KIND_MARCH && plan_table[i][2]) cover_hit(COVER_DOWN);
      if (plan_table[i][1:0] == MB_KIND_MARCH && plan_table[i][5:3] == 3'd6) cover_hit(COVER_SIX_OPS);
      if (plan_table[i][1:0] == MB_KIND_PAUSE) cover_hit(COVER_PAUSE);
    end
    if (flags[17]) cover_hit(flags[19] ? COVER_RUN_PASSED : COVER_RUN_FAILED);

    verify_first = flags[1:0] == MB_MODE_REPAIR ? raw_end + MB_PASS_GAP : start + 2;
    if (abort >= 0 && !flags[18]) cover_hit(COVER_ABORT_LATE);
    if (abort >= 0 && flags[18]) begin
      if (pass_position(abort, start + 2) == 1 || pass_position(abort, verify_first) == 1)
        cover_hit(COVER_ABORT_PAUSE);
      if (flags[1:0] == MB_MODE_REPAIR && abort > raw_end && abort < verify_first)
        cover_hit(COVER_ABORT_GAP);
      else if (flags[1:0] == MB_MODE_VERIFY || abort >= verify_first) cover_hit(COVER_ABORT_VERIFY);
      else cover_hit(COVER_ABORT_RAW);
    end

    foreach (script_lines[i]) begin
      int first;
      if (script_lines[i].value_a[0] || (script_lines[i].kind != SCRIPT_RST &&
                                         script_lines[i].kind != SCRIPT_PRESET))
        continue;
      first = script_lines[i].cycle + RST_STAGES;
      if (first <= start || first > finish) continue;
      if (script_lines[i].kind == SCRIPT_PRESET) cover_hit(COVER_PRESET_RUN);
      else begin
        cover_hit(COVER_RST_RUN);
        if (pass_position(first, start + 2) == 1 || pass_position(first, verify_first) == 1)
          cover_hit(COVER_RST_PAUSE);
        if (first >= verify_first && flags[1:0] != MB_MODE_TEST) cover_hit(COVER_RST_VERIFY);
      end
    end
  endfunction

  function automatic bit run_active_at(input int c);
    foreach (case_runs[r])
      if (c > int'(case_runs[r][255:224]) && c <= int'(case_runs[r][223:192])) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void cover_case();
    bit raw_fails[NMEM];
    foreach (raw_fails[k]) raw_fails[k] = 1'b0;
    foreach (script_lines[i]) begin
      script_t entry;
      int offset;
      int k;
      entry = script_lines[i];
      if (entry.kind == SCRIPT_APB_READ && entry.address >= MB_REG_MEM &&
          entry.address < MB_REG_MEM + NMEM * MB_MEM_STRIDE) begin
        k = (entry.address - MB_REG_MEM) / MB_MEM_STRIDE;
        offset = entry.address % MB_MEM_STRIDE;
        if (offset == MB_MEM_RESULT && entry.value_b[1:0] == 2'b11)
          case (entry.value_a[1:0])
            MB_OUT_NO_FAIL: cover_hit(COVER_OUT_NO_FAIL);
            MB_OUT_REPAIRED: cover_hit(COVER_OUT_REPAIRED);
            MB_OUT_UNREPAIRABLE: cover_hit(COVER_OUT_UNREPAIRABLE);
            default: ;
          endcase
        if (offset == MB_MEM_RESULT && entry.value_b[3:2] == 2'b11 && entry.value_a[3:2] == 2'b10)
          cover_hit(COVER_VERDICT_BAD);
        if (offset == MB_MEM_FAILS && entry.value_a[15:0] != 0) raw_fails[k] = 1'b1;
      end
      if (entry.kind == SCRIPT_APB_READ && entry.address == MB_REG_ERR && entry.value_a[0] &&
          entry.value_b[0])
        cover_hit(COVER_PROGRAM_ERROR);
      if ((entry.kind == SCRIPT_RST || entry.kind == SCRIPT_PRESET) && !entry.value_a[0]) begin
        bit both;
        both = 1'b0;
        foreach (script_lines[j])
          if (script_lines[j].cycle == entry.cycle && script_lines[j].kind != entry.kind &&
              (script_lines[j].kind == SCRIPT_RST || script_lines[j].kind == SCRIPT_PRESET) &&
              !script_lines[j].value_a[0])
            both = 1'b1;
        if (both) cover_hit(COVER_BOTH_RESETS);
        else if (!run_active_at(entry.cycle + RST_STAGES))
          cover_hit(entry.kind == SCRIPT_RST ? COVER_RST_TRAFFIC : COVER_PRESET_TRAFFIC);
      end
    end
    for (int k = 0; k < NMEM; k++) begin
      if (fn.dropped[k] > 0) cover_hit(COVER_DROPPED);
      if (!raw_fails[k]) continue;
      foreach (faults[k][i])
        if (fired[k][faults[k][i].kind] > 0) begin
          cover_hit(COVER_FAULT_STUCK + faults[k][i].kind - FAULT_STUCK);
          if (faults[k][i].column == 36 || faults[k][i].column == 37)
            cover_hit(COVER_FAULT_SPARE_COLUMN);
        end
    end
  endfunction
