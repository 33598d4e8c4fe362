package gd_mb_tb_pkg;

  localparam int MEM_MAX = 8;
  localparam int WORDS_MAX = 2048;
  localparam int REPORT_LIMIT = 12;

  typedef logic [38:0] macro_word_t;

  // COVER POINTS
  localparam int COVER_MODE_TEST = 0;
  localparam int COVER_MODE_REPAIR = 1;
  localparam int COVER_MODE_VERIFY = 2;
  localparam int COVER_FAST_COLUMN = 3;
  localparam int COVER_FAST_ROW = 4;
  localparam int COVER_DOWN = 5;
  localparam int COVER_BG_SOLID = 6;
  localparam int COVER_BG_CHECKER = 7;
  localparam int COVER_BG_ROW_STRIPE = 8;
  localparam int COVER_BG_COL_STRIPE = 9;
  localparam int COVER_BG_ALL = 10;
  localparam int COVER_BUILTIN = 11;
  localparam int COVER_USER_TABLE = 12;
  localparam int COVER_SIX_OPS = 13;
  localparam int COVER_PAUSE = 14;
  localparam int COVER_FRESH = 15;
  localparam int COVER_POWER_ON = 16;
  localparam int COVER_ABORT_RAW = 17;
  localparam int COVER_ABORT_VERIFY = 18;
  localparam int COVER_ABORT_PAUSE = 19;
  localparam int COVER_ABORT_GAP = 20;
  localparam int COVER_ABORT_LATE = 21;
  localparam int COVER_RST_RUN = 22;
  localparam int COVER_RST_VERIFY = 23;
  localparam int COVER_RST_PAUSE = 24;
  localparam int COVER_RST_TRAFFIC = 25;
  localparam int COVER_PRESET_RUN = 26;
  localparam int COVER_PRESET_TRAFFIC = 27;
  localparam int COVER_BOTH_RESETS = 28;
  localparam int COVER_DROPPED = 29;
  localparam int COVER_PROGRAM_ERROR = 30;
  localparam int COVER_OUT_NO_FAIL = 31;
  localparam int COVER_OUT_REPAIRED = 32;
  localparam int COVER_OUT_UNREPAIRABLE = 33;
  localparam int COVER_VERDICT_BAD = 34;
  localparam int COVER_RUN_PASSED = 35;
  localparam int COVER_RUN_FAILED = 36;
  localparam int COVER_FAULT_STUCK = 37;
  localparam int COVER_FAULT_TRANSITION = 38;
  localparam int COVER_FAULT_IDEMPOTENT = 39;
  localparam int COVER_FAULT_STATE = 40;
  localparam int COVER_FAULT_DECODER = 41;
  localparam int COVER_FAULT_COLUMN = 42;
  localparam int COVER_FAULT_DEAD_ROW = 43;
  localparam int COVER_FAULT_RETENTION = 44;
  localparam int COVER_FAULT_SPARE_COLUMN = 45;
  localparam int COVER_POINTS = 46;

  // FAULT KINDS
  // Codes as in faults.hex.
  localparam int FAULT_STUCK = 1;
  localparam int FAULT_TRANSITION = 2;
  localparam int FAULT_IDEMPOTENT = 3;
  localparam int FAULT_STATE = 4;
  localparam int FAULT_DECODER = 5;
  localparam int FAULT_COLUMN = 6;
  localparam int FAULT_DEAD_ROW = 7;
  localparam int FAULT_RETENTION = 8;
  localparam int FAULT_KINDS = 9;

  typedef struct {
    int kind;
    int address;
    int column;
    int address2;
    int column2;
    int polarity;  // edge or state
    int value;
    int hold;  // retention time
  } fault_t;

  typedef struct {
    int cycle;
    bit write;
    int address;
    macro_word_t data;
  } access_t;

  // Values of mb_busy, mb_done, mb_pass and irq from a cycle on.
  typedef struct {
    int cycle;
    logic [7:0] busy;
    bit done;
    bit pass;
    bit irq;
    bit irq_known;
  } outputs_t;

  // CYCLE AND RESULT
  int cycle;
  int failures;
  string first_failure;

  function automatic void fail(input string text);
    failures++;
    if (failures == 1) first_failure = text;
    if (failures <= REPORT_LIMIT) $display("ERROR tb: %s (cycle %0d)", text, cycle);
  endfunction

  // STORAGE
  // One array per memory, shared by the macro model and the reduced build's
  // array model. Instances register at time 0 and are given their memory by
  // the sorted order of their hierarchical names.
  macro_word_t store[MEM_MAX][WORDS_MAX];
  int written[MEM_MAX][WORDS_MAX];
  fault_t faults[MEM_MAX][$];
  access_t pin_log[MEM_MAX][$];
  string storage_paths[$];
  int storage_words[$];
  int slot_memory[MEM_MAX];
  bit mapped;
  int fired[MEM_MAX][FAULT_KINDS];  // reads that a fault changed

  // A verify-pass write in flight when a register reset begins may go through
  // the staged set or the reset solution. Such a trace write stores the model's
  // data in place of the data at the pins, so that later reads see what the
  // model predicts from the word.
  bit store_model[MEM_MAX];
  int store_model_cycle[MEM_MAX];
  int store_model_address[MEM_MAX];
  macro_word_t store_model_data[MEM_MAX];

  function automatic int register_storage(input string path, input int words);
    storage_paths.push_back(path);
    storage_words.push_back(words);
    return storage_paths.size() - 1;
  endfunction

  function automatic bit map_storage(input int memories, input int words);
    string sorted[$];
    if (storage_paths.size() != memories) begin
      fail($sformatf("%0d storage instances for %0d memories", storage_paths.size(), memories));
      return 1'b0;
    end
    sorted = storage_paths;
    sorted.sort();
    foreach (storage_paths[slot]) begin
      if (storage_words[slot] != words)
        fail($sformatf(
             "%s holds %0d words, expected %0d", storage_paths[slot], storage_words[slot], words));
      foreach (sorted[k]) if (sorted[k] == storage_paths[slot]) slot_memory[slot] = k;
    end
    mapped = 1'b1;
    return 1'b1;
  endfunction

  function automatic void fill_memory(input int k, input int words, input macro_word_t value,
                                      input int when);
    for (int a = 0; a < words; a++) begin
      store[k][a]   = value;
      written[k][a] = when;
    end
  endfunction

  function automatic void clear_faults();
    for (int k = 0; k < MEM_MAX; k++) begin
      faults[k].delete();
      for (int i = 0; i < FAULT_KINDS; i++) fired[k][i] = 0;
    end
  endfunction

  function automatic void clear_log();
    for (int k = 0; k < MEM_MAX; k++) begin
      pin_log[k].delete();
      store_model[k] = 1'b0;
    end
  endfunction

  function automatic int decoded(input int k, input int address);
    int result;
    result = address;
    foreach (faults[k][i])
    if (faults[k][i].kind == FAULT_DECODER && faults[k][i].address == result) begin
      result = faults[k][i].address2;
      fired[k][FAULT_DECODER]++;
    end
    return result;
  endfunction

  function automatic bit row_dead(input int k, input int address);
    foreach (faults[k][i])
    if (faults[k][i].kind == FAULT_DEAD_ROW && faults[k][i].address == address / 4) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void write_word(input int k, input int address, input macro_word_t data);
    macro_word_t previous;
    macro_word_t next;
    if (row_dead(k, address)) return;
    previous = store[k][address];
    next = data;
    foreach (faults[k][i]) begin
      fault_t f;
      f = faults[k][i];
      if (f.address != address) continue;
      case (f.kind)
        FAULT_STUCK: next[f.column] = previous[f.column];
        FAULT_TRANSITION:
        if (f.polarity == 1 && !previous[f.column] && next[f.column]) next[f.column] = 1'b0;
        else if (f.polarity == 0 && previous[f.column] && !next[f.column]) next[f.column] = 1'b1;
        default: ;
      endcase
      if (f.kind == FAULT_TRANSITION && next[f.column] != data[f.column]) fired[k][f.kind]++;
    end
    store[k][address]   = next;
    written[k][address] = cycle;

    // Couplings act after the write, so a victim in the same word ends at v.
    foreach (faults[k][i]) begin
      fault_t f;
      f = faults[k][i];
      if (f.kind != FAULT_IDEMPOTENT || f.address != address) continue;
      if (previous[f.column] != next[f.column] && next[f.column] == f.polarity[0]) begin
        if (store[k][f.address2][f.column2] != f.value[0]) fired[k][f.kind]++;
        store[k][f.address2][f.column2] = f.value[0];
      end
    end
  endfunction

  function automatic macro_word_t read_word(input int k, input int address);
    macro_word_t value;
    value = store[k][address];
    foreach (faults[k][i]) begin
      fault_t f;
      macro_word_t previous_value;
      f = faults[k][i];
      previous_value = value;
      case (f.kind)
        FAULT_STUCK: if (f.address == address) value[f.column] = f.value[0];
        FAULT_COLUMN: value[f.column] = f.value[0];
        FAULT_STATE:
        if (f.address2 == address && store[k][f.address][f.column] == f.polarity[0])
          value[f.column2] = f.value[0];
        FAULT_RETENTION:
        if (f.address == address && cycle - written[k][address] > f.hold)
          value[f.column] = f.value[0];
        FAULT_DEAD_ROW: if (f.address == address / 4) value = '0;
        default: ;
      endcase
      if (value != previous_value) fired[k][f.kind]++;
    end
    return value;
  endfunction

  // Called by a storage model on the clock edge that ends the access cycle.
  function automatic macro_word_t storage_access(input int slot, input bit write, input int address,
                                                 input macro_word_t data);
    int k;
    int physical;
    access_t entry;
    if (!mapped) return '0;
    k = slot_memory[slot];
    entry.cycle = cycle;
    entry.write = write;
    entry.address = address;
    entry.data = data;
    pin_log[k].push_back(entry);
    physical = decoded(k, address);
    if (write) begin
      if (store_model[k] && store_model_cycle[k] == cycle && store_model_address[k] == address)
        write_word(k, physical, store_model_data[k]);
      else write_word(k, physical, data);
      return '0;
    end
    return read_word(k, physical);
  endfunction

  // COLUMN SHIFT
  // Logical bit i goes to the i-th physical column outside the skip set.
  function automatic macro_word_t shift_word(input logic [35:0] data, input logic [15:0] columns);
    macro_word_t result;
    int column;
    result = '0;
    column = 0;
    for (int i = 0; i < 36; i++) begin
      while ((columns[7] && column == int'(columns[5:0])) ||
             (columns[15] && column == int'(columns[13:8])))
      column++;
      result[column] = data[i];
      column++;
    end
    return result;
  endfunction

endpackage
