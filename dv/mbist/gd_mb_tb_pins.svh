  // STORAGE PINS
  // Every access logged by the storage models is compared, one cycle late,
  // with the expected access of its cycle: a line of the model's trace, or a
  // served functional access or a planned test operation.
  bit pins_checking;
  bit pins_from_trace;
  int pins_errors;
  int pins_seen[NMEM];

  initial begin
    pins_checking = 1'b0;
    pins_from_trace = 1'b0;
    pins_errors = 0;
  end

  function automatic void pins_fail(input string text);
    pins_errors++;
    if (pins_errors <= 6) fail(text);
  endfunction

  // Starts the check with an empty log, so nothing before now is compared.
  function automatic void pins_start(input bit from_trace);
    clear_log();
    pins_from_trace = from_trace;
    pins_checking = 1'b1;
    for (int k = 0; k < NMEM; k++) begin
      pins_seen[k] = 0;
    end
  endfunction

  typedef struct {
    bit valid;
    bit write;
    int address;
    macro_word_t data;
    bit data_known;
    string source;
  } expected_access_t;

  function automatic string describe(input bit write, input int address, input macro_word_t data);
    if (write) return $sformatf("write 0x%03x data 0x%010x", address, data);
    return $sformatf("read 0x%03x", address);
  endfunction

  function automatic void compare_access(input int k, input int t, input expected_access_t wanted,
                                         input access_t seen[$]);
    if (seen.size() > 1) pins_fail($sformatf("memory %0d: %0d storage accesses in cycle %0d", k,
                                             seen.size(), t));
    if (!wanted.valid) begin
      if (seen.size() > 0)
        pins_fail($sformatf("memory %0d: storage %s in cycle %0d, none expected", k,
                            describe(seen[0].write, seen[0].address, seen[0].data), t));
      return;
    end
    if (seen.size() == 0) begin
      pins_fail($sformatf("memory %0d: no storage access in cycle %0d, expected %s (%s)", k, t,
                          describe(wanted.write, wanted.address, wanted.data), wanted.source));
      return;
    end
    if (seen[0].write !== wanted.write || seen[0].address != wanted.address ||
        (wanted.write && wanted.data_known && seen[0].data !== wanted.data))
      pins_fail($sformatf("memory %0d: storage %s in cycle %0d, expected %s (%s)", k,
                          describe(seen[0].write, seen[0].address, seen[0].data), t,
                          describe(wanted.write, wanted.address, wanted.data), wanted.source));
  endfunction

  // Functional access served in cycle t, or the planned test operation.
  function automatic expected_access_t directed_access(input int k, input int t);
    expected_access_t wanted;
    int slot;
    bit write;
    int address;
    bit inverse;
    int background;
    bit verify;
    wanted.valid = 1'b0;
    wanted.data_known = 1'b1;
    slot = t % FN_SLOTS;
    if (fn.accepted[k][slot]) begin
      wanted.valid = 1'b1;
      wanted.write = fn.driven_request[k][slot].write;
      wanted.address = fn.driven_request[k][slot].address;
      wanted.data = shift_word(fn.driven_request[k][slot].data, live_cols[k][15:0]);
      wanted.source = "functional";
    end else if (plan_select[k] && t < plan_pin_cut &&
                 plan_op(t - MB_PORT_LAG, write, address, inverse, background, verify)) begin
      wanted.valid = 1'b1;
      wanted.write = write;
      wanted.address = address;
      wanted.data = plan_word(k, background, address, inverse, verify);
      wanted.data_known = !verify || t < plan_loose;
      wanted.source = $sformatf("%s pass, background %0d", verify ? "verify" : "raw", background);
    end
    return wanted;
  endfunction

  always @(negedge clk)
    if (pins_checking) begin
      int t;
      t = cycle - 1;
      for (int k = 0; k < NMEM; k++) begin
        access_t seen[$];
        expected_access_t wanted;
        seen.delete();
        while (pin_log[k].size() > 0 && pin_log[k][0].cycle <= t) begin
          access_t entry;
          entry = pin_log[k].pop_front();
          if (entry.cycle == t) seen.push_back(entry);
          else pins_fail($sformatf("memory %0d: storage access of cycle %0d logged late", k,
                                   entry.cycle));
        end
        pins_seen[k] += seen.size();
        wanted = pins_from_trace ? trace_access(k, t) : directed_access(k, t);
        compare_access(k, t, wanted, seen);
      end
    end
