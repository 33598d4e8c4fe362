  // VECTOR PLAYER
  // Plays a vector folder from occ_gen.py: inputs row by row from the edge
  // that begins each cycle, outputs compared in the middle of the cycle, and
  // the rising edges of every dom_clk_out compared with the expected lists.
  localparam int MISMATCH_LIMIT = 20;

  typedef struct packed {
    logic        rst_n;
    logic        presetn;
    logic        test_mode;
    logic        req;
    logic        shift;
    logic        si;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } in_row_t;

  typedef struct packed {
    logic [7:0]  mask;
    logic        ack;
    logic [3:0]  scan;
    logic        so;
    logic        irq;
    logic        pslverr;
    logic [31:0] prdata;
  } out_row_t;

  localparam int MASK_ACK = 0;
  localparam int MASK_SCAN = 1;
  localparam int MASK_SO = 2;
  localparam int MASK_IRQ = 3;
  localparam int MASK_APB = 4;
  localparam int MASK_READY = 5;
  localparam int MASK_WRITE = 6;  // pslverr of a write access phase

  string    case_name;
  int       case_cycles;
  in_row_t  in_rows     [];
  out_row_t out_rows    [];
  longint   expected_rises[NDOM][$];
  longint   skip_from   [NDOM][$];
  longint   skip_to     [NDOM][$];
  int       event_cycle [$];
  string    event_text  [$];
  int       mismatches;
  longint   compare_from;  // edges before the power-on reset released are not compared

  function automatic int open_read(input string name);
    int handle;
    handle = $fopen({case_folder, "/", name}, "r");
    if (handle == 0) fail($sformatf("%s/%s missing", case_folder, name));
    return handle;
  endfunction

  function automatic string trim(input string text);
    int last;
    last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\r" || text[last] == " ")) last--;
    return text.substr(0, last);
  endfunction

  function automatic bit load_info();
    int handle;
    string line;
    string key;
    string value;
    int ndom_read;
    handle = open_read("info.txt");
    if (handle == 0) return 1'b0;
    ndom_read = -1;
    case_cycles = -1;
    case_name = "";
    while ($fgets(line, handle) > 0) begin
      if ($sscanf(line, "%s %s", key, value) != 2) continue;
      if (key == "ndom") ndom_read = value.atoi();
      else if (key == "cycles") case_cycles = value.atoi();
      else if (key == "name") case_name = value;
    end
    $fclose(handle);
    if (ndom_read != NDOM) begin
      fail($sformatf("case is for NDOM %0d, the build has %0d", ndom_read, NDOM));
      return 1'b0;
    end
    if (case_cycles <= 0) begin
      fail("info.txt gives no cycle count");
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit load_clock_in(input int domain);
    int handle;
    longint edge_at;
    longint previous;
    int level;
    handle = open_read($sformatf("dom%0d_in.txt", domain));
    if (handle == 0) return 1'b0;
    clocks.clear(domain);
    previous = -1;
    while ($fscanf(handle, "%d %d\n", edge_at, level) == 2) begin
      if (edge_at < previous) begin
        fail($sformatf("dom%0d_in.txt is not in time order at %0d ps", domain, edge_at));
        $fclose(handle);
        return 1'b0;
      end
      clocks.add_edge(domain, edge_at, level[0]);
      previous = edge_at;
    end
    $fclose(handle);
    if (clocks.edge_time[domain].size() == 0) begin
      fail($sformatf("dom%0d_in.txt is empty", domain));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit load_clock_out(input int domain);
    int handle;
    string line;
    string word;
    longint first;
    longint second;
    handle = open_read($sformatf("dom%0d_out.txt", domain));
    if (handle == 0) return 1'b0;
    expected_rises[domain].delete();
    skip_from[domain].delete();
    skip_to[domain].delete();
    while ($fgets(line, handle) > 0) begin
      if (trim(line).len() == 0) continue;
      if (line.substr(0, 3) == "skip") begin
        if ($sscanf(line, "%s %d %d", word, first, second) != 3) begin
          fail($sformatf("dom%0d_out.txt: bad line %s", domain, trim(line)));
          $fclose(handle);
          return 1'b0;
        end
        skip_from[domain].push_back(first);
        skip_to[domain].push_back(second);
        monitor.add_skip(domain, first, second);
      end else if ($sscanf(line, "%d", first) == 1) begin
        expected_rises[domain].push_back(first);
      end else begin
        fail($sformatf("dom%0d_out.txt: bad line %s", domain, trim(line)));
        $fclose(handle);
        return 1'b0;
      end
    end
    $fclose(handle);
    return 1'b1;
  endfunction

  function automatic bit load_rows();
    int handle;
    int row;
    int fields;
    string line;
    logic [31:0] value[19];
    handle = open_read("cycles.hex");
    if (handle == 0) return 1'b0;
    in_rows = new[case_cycles];
    out_rows = new[case_cycles];
    row = 0;
    while ($fgets(line, handle) > 0) begin
      if (trim(line).len() == 0) continue;
      if (row >= case_cycles) begin
        fail($sformatf("cycles.hex has more than the %0d rows of info.txt", case_cycles));
        $fclose(handle);
        return 1'b0;
      end
      fields = $sscanf(line, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", value[0],
                       value[1], value[2], value[3], value[4], value[5], value[6], value[7],
                       value[8], value[9], value[10], value[11], value[12], value[13], value[14],
                       value[15], value[16], value[17], value[18]);
      if (fields != 19) begin
        fail($sformatf("cycles.hex row %0d has %0d fields, expected 19", row, fields));
        $fclose(handle);
        return 1'b0;
      end
      in_rows[row] = '{
          rst_n: value[0][0],
          presetn: value[1][0],
          test_mode: value[2][0],
          req: value[3][0],
          shift: value[4][0],
          si: value[5][0],
          psel: value[6][0],
          penable: value[7][0],
          pwrite: value[8][0],
          paddr: value[9][11:0],
          pwdata: value[10],
          pstrb: value[11][3:0]
      };
      out_rows[row] = '{
          mask: value[12][7:0],
          ack: value[13][0],
          scan: value[14][3:0],
          so: value[15][0],
          irq: value[16][0],
          pslverr: value[17][0],
          prdata: value[18]
      };
      row++;
    end
    $fclose(handle);
    if (row != case_cycles) begin
      fail($sformatf("cycles.hex has %0d rows, info.txt says %0d", row, case_cycles));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void load_events();
    int handle;
    int at;
    string line;
    event_cycle.delete();
    event_text.delete();
    handle = $fopen({case_folder, "/events.txt"}, "r");
    if (handle == 0) return;
    while ($fgets(line, handle) > 0)
      if ($sscanf(line, "%d", at) == 1) begin
        event_cycle.push_back(at);
        event_text.push_back(trim(line));
      end
    $fclose(handle);
  endfunction

  function automatic bit load_vectors();
    if (!load_info()) return 1'b0;
    for (int d = 0; d < NDOM; d++) if (!load_clock_in(d) || !load_clock_out(d)) return 1'b0;
    if (!load_rows()) return 1'b0;
    load_events();
    return 1'b1;
  endfunction

  // REPORTING
  function automatic void show_events(input int around);
    foreach (event_cycle[i])
      if (event_cycle[i] >= around - 12 && event_cycle[i] <= around + 3)
        $display("  event %s", event_text[i]);
  endfunction

  function automatic void mismatch(input int at, input string signal, input string expected,
                                   input string seen);
    mismatches++;
    if (mismatches == 1) begin
      $display("FAIL %s: cycle %0d (%0d ps), %s, expected %s, seen %s", run_name, at,
               cycle_time(at), signal, expected, seen);
      show_events(at);
      fail($sformatf("cycle %0d, %s, expected %s, seen %s", at, signal, expected, seen));
    end else if (mismatches <= MISMATCH_LIMIT) begin
      $display("mismatch: cycle %0d, %s, expected %s, seen %s", at, signal, expected, seen);
    end
  endfunction

  // DRIVING AND COMPARING
  function automatic void apply_row(input in_row_t row);
    rst_n <= row.rst_n;
    presetn <= row.presetn;
    test_mode <= row.test_mode;
    occ_capture_req <= row.req;
    chain_shift_en <= row.shift;
    occ_cond_si <= row.si;
    apb.drive(row.psel, row.penable, row.pwrite, row.paddr, row.pwdata, row.pstrb);
  endfunction

  function automatic void compare_row(input int at);
    out_row_t row;
    logic [NDOM-1:0] scan_expected;
    row = out_rows[at];
    scan_expected = row.scan[NDOM-1:0];
    if (row.mask[MASK_ACK] && occ_capture_ack !== row.ack)
      mismatch(at, "occ_capture_ack", $sformatf("%b", row.ack), $sformatf("%b", occ_capture_ack));
    if (row.mask[MASK_SCAN] && dom_scan_en !== scan_expected)
      mismatch(at, "dom_scan_en", $sformatf("0x%0x", scan_expected), $sformatf("0x%0x", dom_scan_en));
    if (row.mask[MASK_SO] && occ_cond_so !== row.so)
      mismatch(at, "occ_cond_so", $sformatf("%b", row.so), $sformatf("%b", occ_cond_so));
    if (row.mask[MASK_IRQ] && irq !== row.irq)
      mismatch(at, "irq", $sformatf("%b", row.irq), $sformatf("%b", irq));
    if (row.mask[MASK_APB] && psel === 1'b1 && penable === 1'b1) begin
      if (pslverr !== row.pslverr)
        mismatch(at, $sformatf("pslverr of 0x%03x", paddr), $sformatf("%b", row.pslverr),
                 $sformatf("%b", pslverr));
      if (prdata !== row.prdata)
        mismatch(at, $sformatf("prdata of 0x%03x", paddr), $sformatf("0x%08x", row.prdata),
                 $sformatf("0x%08x", prdata));
    end
    if (row.mask[MASK_WRITE] && psel === 1'b1 && penable === 1'b1 && pslverr !== row.pslverr)
      mismatch(at, $sformatf("pslverr of the write to 0x%03x", paddr), $sformatf("%b", row.pslverr),
               $sformatf("%b", pslverr));
    if (row.mask[MASK_READY] && pready !== 1'b1)
      mismatch(at, "pready", "1", $sformatf("%b", pready));
  endfunction

  function automatic bit in_skip(input int domain, input longint at);
    foreach (skip_from[domain][i]) if (at >= skip_from[domain][i] && at <= skip_to[domain][i]) return 1'b1;
    return 1'b0;
  endfunction

  // Both lists are cut to the same span and skip windows before comparing.
  function automatic void compare_rises(input longint until_ps);
    for (int d = 0; d < NDOM; d++) begin
      longint expected[$];
      longint seen[$];
      int count;
      foreach (expected_rises[d][i])
        if (expected_rises[d][i] >= compare_from && expected_rises[d][i] < until_ps &&
            !in_skip(d, expected_rises[d][i]))
          expected.push_back(expected_rises[d][i]);
      foreach (monitor.out_rises[d][i])
        if (monitor.out_rises[d][i] >= compare_from && monitor.out_rises[d][i] < until_ps &&
            !in_skip(d, monitor.out_rises[d][i]))
          seen.push_back(monitor.out_rises[d][i]);
      count = expected.size() > seen.size() ? expected.size() : seen.size();
      for (int i = 0; i < count; i++) begin
        longint want;
        longint got;
        want = i < expected.size() ? expected[i] : -1;
        got = i < seen.size() ? seen[i] : -1;
        if (want != got)
          mismatch(time_cycle(want >= 0 && (got < 0 || want < got) ? want : got),
                   $sformatf("dom_clk_out[%0d] rising edge %0d", d, i),
                   want < 0 ? "none" : $sformatf("%0d ps", want),
                   got < 0 ? "none" : $sformatf("%0d ps", got));
      end
    end
  endfunction

  task automatic run_case();
    mismatches = 0;
    if (case_folder == "") begin
      fail("no +case folder given");
      return;
    end
    if (!load_vectors()) return;
    watchdog_limit = case_cycles + 16;

    // Both resets are high at time 0 and take row 0 at 1 ps, so that a
    // power-on reset in row 0 is an edge on every reset input.
    rst_n = 1'b1;
    presetn = 1'b1;
    test_mode = in_rows[0].test_mode;
    clocks.started = 1'b1;
    #1;
    apply_row(in_rows[0]);
    compare_from = 1;

    // Flops hold random values until the reset synchronizers have filled, so
    // checks start when the power-on reset is released.
    if (in_rows[0].rst_n === 1'b1) arm_checks();
    fork
      if (in_rows[0].rst_n !== 1'b1) begin
        @(posedge rst_n);
        compare_from = $time;
        arm_checks();
      end
      for (int t = 0; t < case_cycles; t++) begin
        @(posedge clk);
        apply_row(in_rows[t]);
      end
    join_none

    for (int t = 0; t < case_cycles; t++) begin
      at_negedge_of(t);
      compare_row(t);
    end
    @(posedge clk);
    #1;
    compare_rises(cycle_time(case_cycles));
    disable fork;
    if (mismatches > MISMATCH_LIMIT) $display("... %0d mismatches in all", mismatches);
    if (mismatches > 0) fail($sformatf("%0d mismatches", mismatches));
  endtask
