  // HAND-ASSEMBLED STREAMS
  // Expected words are zero unless a test supplies them, so without them each
  // compared unload word is its own syndrome.
  int build_active;
  int build_length;
  int build_width;
  bit build_diag;
  bit build_pending;
  word_t dictionary[256];
  word_t expected_shifts[$];
  logic [OUTW-1:0] expected_words[$];
  logic [63:0] expected_records[$];

  // Items of the stream being built, for the schedule prediction
  localparam int PLAN_NONE = 0;  // issues no command, or one that skips the slice queue
  localparam int PLAN_START = 1;
  localparam int PLAN_SLICE = 2;
  localparam int PLAN_MASK = 3;
  localparam int PLAN_CAPTURE = 4;
  localparam int PLAN_END = 5;
  int plan_sizes[$];
  int plan_kinds[$];
  bit plan_ended;
  bit plan_flush;  // the end-of-stream command carries a flush

  function automatic void plan_item(input int size, input int kind);
    plan_sizes.push_back(size);
    plan_kinds.push_back(kind);
  endfunction

  function automatic word_t active_mask(input int active);
    word_t mask;
    mask = '0;
    for (int j = 0; j < active; j++) mask[j] = 1'b1;
    return mask;
  endfunction

  function automatic void stream_mode(input int active, input int length, input int width,
                                      input bit diag);
    build_active = active;
    build_length = length;
    build_width = width;
    build_diag = diag;
    build_pending = 1'b0;
    u_tester.stream_bits.delete();
    u_chains.set_geometry(length, active);
    plan_sizes.delete();
    plan_kinds.delete();
    plan_ended = 1'b0;
    plan_flush = 1'b0;
  endfunction

  function automatic void push_field(input logic [31:0] value, input int width);
    for (int b = width - 1; b >= 0; b--) u_tester.stream_bits.push_back(value[b]);
  endfunction

  logic [OUTW-1:0] flush_words[$];  // expected words of the flush, zero when empty

  function automatic void push_expected();
    logic [OUTW-1:0] word;
    if (build_diag && build_pending) begin
      word = flush_words.size() > 0 ? flush_words.pop_front() : '0;
      push_field(32'(word), OUTW);
    end
  endfunction

  // Fault-free unload words of a pattern, from the capture function of the chain model.
  function automatic void predict_flush(input word_t slices[$], input word_t unmasked);
    for (int k = 0; k < build_length; k++) begin
      word_t bits;
      word_t response;
      bits = slices[k] & active_mask(build_active);
      response = '0;
      for (int j = 0; j < build_active; j++) begin
        response[j] = bits[j] ^ bits[(j+1)%build_active] ^ bits[(j+3)%build_active] ^
            (((5 * j + 3 * k) % 7) == 0);
      end
      flush_words.push_back(compact(response & unmasked));
    end
  endfunction

  function automatic void cw_dict_write(input int index, input word_t data);
    push_field(32'b1111_011, 7);
    push_field(index, 8);
    for (int j = 0; j < build_active; j++) u_tester.stream_bits.push_back(data[j]);
    dictionary[index] = data & active_mask(build_active);
    plan_item(15, PLAN_NONE);
    for (int left = build_active; left > 0; left -= 16) plan_item(left > 16 ? 16 : left, PLAN_NONE);
  endfunction

  function automatic void cw_pattern_start();
    push_field(32'b1111_000_0, 8);
    plan_item(8, PLAN_START);
  endfunction

  function automatic void cw_hit(input int index);
    push_field(0, 1);
    push_field(index, build_width);
    push_expected();
    expected_shifts.push_back(dictionary[index]);
    plan_item(1 + build_width + ((build_diag && build_pending) ? OUTW : 0), PLAN_SLICE);
  endfunction

  function automatic void cw_capture();
    push_field(32'b1111_001, 7);
    build_pending = 1'b1;
    plan_item(7, PLAN_CAPTURE);
  endfunction

  // The flush leaves zero slices, one per unload cycle.
  function automatic void cw_end(input bit flush);
    if (!build_pending) flush_words.delete();
    push_field(32'b1111_100, 7);
    plan_item(7, PLAN_NONE);
    if (build_pending) begin
      for (int k = 0; k < build_length; k++) begin
        push_expected();
        if (flush) expected_shifts.push_back('0);
        if (build_diag) plan_item(OUTW, PLAN_SLICE);
      end
    end
    plan_flush = build_pending && !build_diag;
    plan_ended = 1'b1;
    build_pending = 1'b0;
  endfunction

  function automatic void cw_reserved();
    push_field(32'b1111_101, 7);
    plan_item(7, PLAN_NONE);
  endfunction

  function automatic void fill_dictionary(input int entries);
    for (int i = 0; i < entries; i++) begin
      word_t data;
      for (int b = 0; b < NCH; b += 32) begin
        logic [31:0] chunk;
        chunk = $urandom;
        for (int k = 0; k < 32 && b + k < NCH; k++) data[b+k] = chunk[k];
      end
      cw_dict_write(i, data);
    end
  endfunction

  // Words and records of one unload, from the responses the chain model captured.
  function automatic void predict_unload(input int capture_index, input int pattern_number,
                                         input bit compared);
    for (int k = 0; k < build_length; k++) begin
      logic [OUTW-1:0] word;
      int index;
      longint key;
      index = capture_index * MAX_LEN + k;
      key = longint'(index);
      if (!u_chains.responses.exists(key)) begin
        mismatch($sformatf("no response captured for capture %0d cycle %0d", capture_index, k));
        return;
      end
      word = compact(u_chains.responses[key] & active_mask(build_active));
      expected_words.push_back(word);
      if (compared && build_diag && word != 0) begin
        expected_records.push_back(fail_record(word, build_active, pattern_number, k));
      end
    end
  endfunction

  task automatic send_stream(input int channels, input bit hold_enable);
    u_tester.hold_enable = hold_enable;
    fork
      u_tester.send(channels);
    join_none
    #0;
  endtask

  task automatic wait_sent();
    while (u_tester.sending || u_tester.stream_bits.size() > 0) @(posedge clk);
  endtask

  // Polls STATUS until the stream, the sequencer and the decoder are idle.
  task automatic wait_quiet(input string where);
    logic [31:0] status;
    int polls;
    wait_sent();
    polls = 0;
    do begin
      repeat (4) @(posedge clk);
      reg_read(REG_STATUS, status);
      polls++;
      // Words and syndromes of the last shifts are still in the compactor pipeline.
      if (!(status[0] || status[5:4] != 2'd0 || status[6])) begin
        repeat (8) @(posedge clk);
        reg_read(REG_STATUS, status);
      end
    end while ((status[0] || status[5:4] != 2'd0 || status[6]) && polls < 20000);
    if (polls >= 20000) mismatch($sformatf("%s: codec never idle, STATUS 0x%08h", where, status));
  endtask

  function automatic void check_shifts(input string where);
    if (shift_log.size() != expected_shifts.size()) begin
      mismatch($sformatf("%s: %0d shifts expected, %0d seen", where, expected_shifts.size(),
                         shift_log.size()));
    end
    for (int i = 0; i < shift_log.size() && i < expected_shifts.size(); i++) begin
      if ((shift_log[i] & active_mask(NCH)) !== expected_shifts[i]) begin
        mismatch($sformatf("%s: scan_in of shift %0d expected 0x%0h seen 0x%0h", where, i,
                           expected_shifts[i], shift_log[i]));
      end
    end
  endfunction

  function automatic void check_words(input string where);
    if (u_tester.words.size() != expected_words.size()) begin
      mismatch($sformatf("%s: %0d output words expected, %0d seen", where, expected_words.size(),
                         u_tester.words.size()));
    end
    for (int i = 0; i < u_tester.words.size() && i < expected_words.size(); i++) begin
      if (u_tester.words[i] !== expected_words[i]) begin
        mismatch($sformatf("%s: tst_out word %0d expected 0x%0h seen 0x%0h", where, i,
                           expected_words[i], u_tester.words[i]));
      end
    end
  endfunction

  // Pops every record and compares it with the expected list in order.
  task automatic drain_records(input string where);
    logic [31:0] head0;
    logic [31:0] head1;
    int count;
    count = 0;
    forever begin
      reg_read(REG_LOG_HEAD0, head0);
      if (!head0[31]) break;
      reg_read(REG_LOG_HEAD1, head1);
      if (expected_records.size() == 0) begin
        mismatch($sformatf("%s: unexpected record {0x%08h, 0x%08h}", where, head0, head1));
      end else begin
        logic [63:0] expected;
        expected = expected_records.pop_front();
        if ((head0 & HEAD0_MASK) !== expected[63:32] || (head1 & HEAD1_MASK) !== expected[31:0]) begin
          mismatch($sformatf("%s: record %0d expected {0x%08h, 0x%08h} seen {0x%08h, 0x%08h}",
                             where, count, expected[63:32], expected[31:0], head0 & HEAD0_MASK,
                             head1 & HEAD1_MASK));
        end
      end
      count++;
    end
    if (expected_records.size() != 0) begin
      mismatch($sformatf("%s: %0d expected records never read", where, expected_records.size()));
    end
  endtask

  task automatic expect_irq(input string where, input bit expected);
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (irq !== expected) mismatch($sformatf("%s: irq expected %b seen %b", where, expected, irq));
    @(posedge clk);
  endtask

  task automatic expect_error(input string name, input bit write, input logic [11:0] address,
                              input logic [31:0] data, input bit expected_error);
    logic [31:0] read_data;
    bit error;
    u_apb.transfer(write, address, data, 4'hF, read_data, error);
    if (error !== expected_error) begin
      mismatch($sformatf("%s: PSLVERR expected %b seen %b", name, expected_error, error));
    end
    if (!write && expected_error && read_data !== 32'h0) begin
      mismatch($sformatf("%s: read data 0x%08h with PSLVERR", name, read_data));
    end
  endtask

  function automatic logic [31:0] mode0_value(input int active, input int length);
    return 32'(active) | (32'(length - 1) << 16);
  endfunction

  function automatic logic [31:0] mode1_value(input int channels, input int width, input int depth,
                                              input int cadence, input bit diag);
    return 32'(channels - 1) | (32'(width - 2) << 4) | (32'(depth - 1) << 8) |
        (32'(cadence - 1) << 16) | (32'(diag) << 24);
  endfunction

  // SPECIFIED SCHEDULE
  // Cycles of the stream just built if it opens in cycle 0 with the codec
  // idle, from the sampling, decode, credit and sequencer rules of the
  // interface, with the tester sending whenever tst_ready is high. Every
  // capture must find its pattern full and complete its handshake within the
  // window.
  int plan_shifts[$];  // cycles in which chain_shift_en is high
  int plan_words[$];  // cycles in which tst_out_valid is high
  int plan_begins[$];  // cycles in which a capture begins

  function automatic void predict_schedule(input int channels, input int cadence, input int window);
    int remaining;
    int occupancy;
    int next;
    int credits;
    bit credit_return;
    bit closing;
    bit closed;
    int entry_kinds[$];
    int entry_arrivals[$];
    int since;
    int count;
    bit pattern_open;
    bit pending;
    int capture_pop;
    int flush_left;
    bit idle;

    plan_shifts.delete();
    plan_words.delete();
    plan_begins.delete();
    if (!plan_ended) begin
      mismatch("schedule asked for a stream without an end of stream");
      return;
    end
    remaining = 0;
    foreach (plan_sizes[i]) remaining += plan_sizes[i];
    occupancy = 0;
    next = 0;
    credits = 6;
    credit_return = 1'b0;
    closing = 1'b0;
    closed = 1'b0;
    since = 8;
    count = 0;
    pattern_open = 1'b0;
    pending = 1'b0;
    capture_pop = -1;
    flush_left = build_length;
    idle = 1'b0;
    for (int cycle = 1; !idle; cycle++) begin
      bit sample;
      bit used;
      bit shift;
      int consumed;
      int popped;

      // front end and decoder
      sample = !closed && remaining > 0 && occupancy + channels <= 64;
      used = 1'b0;
      consumed = 0;
      if (closing) begin
        entry_kinds.push_back(PLAN_END);
        entry_arrivals.push_back(cycle + 4);
        closing = 1'b0;
        closed = 1'b1;
      end else if (!closed && occupancy >= plan_sizes[next]) begin
        if (plan_kinds[next] == PLAN_NONE || credits > 0 || credit_return) begin
          consumed = plan_sizes[next];
          if (plan_kinds[next] != PLAN_NONE) begin
            entry_kinds.push_back(plan_kinds[next]);
            entry_arrivals.push_back(cycle + 4);
            used = 1'b1;
          end
          next++;
          closing = next == plan_sizes.size();
        end
      end

      // sequencer
      shift = 1'b0;
      popped = -1;
      if (capture_pop >= 0) begin
        if (cycle == capture_pop) begin
          popped = PLAN_CAPTURE;
          pattern_open = 1'b0;
          pending = 1'b1;
          count = 0;
          capture_pop = -1;
        end
      end else if (entry_kinds.size() > 0 && entry_arrivals[0] <= cycle) begin
        case (entry_kinds[0])
          PLAN_START: begin
            if (pattern_open) mismatch("schedule asked for a pattern closed by a pattern start");
            pattern_open = 1'b1;
            count = 0;
            popped = PLAN_START;
          end
          PLAN_MASK: popped = PLAN_MASK;
          PLAN_SLICE: begin
            if (since >= cadence) begin
              shift = 1'b1;
              popped = PLAN_SLICE;
            end
          end
          PLAN_CAPTURE: begin
            if (count != build_length) begin
              mismatch("schedule asked for a short or long pattern");
              return;
            end
            plan_begins.push_back(cycle);
            capture_pop = cycle + window;
          end
          default: begin
            if (pattern_open) mismatch("schedule asked for a pattern left open at the end");
            if (pending && plan_flush) begin
              if (since >= cadence) begin
                shift = 1'b1;
                flush_left--;
                if (flush_left == 0) popped = PLAN_END;
              end
            end else begin
              popped = PLAN_END;
            end
          end
        endcase
      end
      if (popped >= 0) begin
        entry_kinds.pop_front();
        entry_arrivals.pop_front();
      end
      if (shift) begin
        plan_shifts.push_back(cycle + 1);
        if (pending) plan_words.push_back(cycle + 4);
        count++;
      end
      if (popped == PLAN_END) begin
        pending = 1'b0;
        idle = 1'b1;
      end

      // end of cycle
      credits = credits - int'(used) + int'(credit_return);
      credit_return = popped >= 0 && popped != PLAN_END;
      since = shift ? 1 : (since < 8 ? since + 1 : 8);
      if (sample) begin
        occupancy += channels;
        remaining -= channels;
      end
      occupancy -= consumed;
      if (cycle > 1_000_000) begin
        mismatch("schedule prediction does not finish");
        return;
      end
    end
  endfunction

  // Compares cycle lists of the pins with the schedule.
  function automatic void check_cycles(input string where, input string what, input int expected[$],
                                       input int seen[$]);
    if (seen.size() != expected.size()) begin
      mismatch($sformatf("%s: %0d cycles of %s expected, %0d seen", where, expected.size(), what,
                         seen.size()));
    end
    for (int i = 0; i < seen.size() && i < expected.size(); i++) begin
      if (seen[i] != expected[i]) begin
        mismatch($sformatf("%s: %s %0d in cycle %0d, expected %0d", where, what, i, seen[i],
                           expected[i]));
      end
    end
  endfunction

  function automatic string cycle_list(input int cycles[$]);
    string text;
    text = "";
    foreach (cycles[i]) begin
      if (i > 0) text = {text, " "};
      text = {text, $sformatf("%0d", cycles[i])};
    end
    return text;
  endfunction

  // Pins of the stream that opens in cycle 0, watched from the middle of
  // each cycle until schedule_watch is cleared.
  bit schedule_watch;
  int seen_shifts[$];
  int seen_words[$];
  int seen_requests[$];  // cycles in which occ_capture_req rises

  task automatic watch_schedule();
    int cycle;
    bit previous;
    seen_shifts.delete();
    seen_words.delete();
    seen_requests.delete();
    previous = occ_capture_req === 1'b1;
    for (cycle = 0; schedule_watch; cycle++) begin
      @(negedge clk);
      if (chain_shift_en === 1'b1) seen_shifts.push_back(cycle);
      if (tst_out_valid === 1'b1) seen_words.push_back(cycle);
      if (occ_capture_req === 1'b1 && !previous) seen_requests.push_back(cycle);
      previous = occ_capture_req === 1'b1;
      @(posedge clk);
    end
  endtask

  // REGISTERS
  task automatic test_registers();
    logic [31:0] id_value;
    logic [11:0] unmapped[4] = '{12'h03C, 12'h040, 12'h100, 12'hFFC};
    logic [11:0] read_only[8] = '{REG_ID, REG_LOG_STATUS, REG_LOG_HEAD0, REG_LOG_HEAD1,
                                  REG_LOG_PEEK0, REG_LOG_PEEK1, REG_OVERFLOW, REG_IRQ_STATUS};
    bit error;

    reset_all();
    id_value = 32'h10 | (32'(M) << 8) | (32'(NCH) << 16);

    // reset values
    expect_reg("ID", REG_ID, 32'h01FF_0FFF, id_value);
    expect_reg("CTRL", REG_CTRL, 32'hFFFF_FFFF, 32'h0);
    expect_reg("MODE0", REG_MODE0, 32'h1FFF_01FF, mode0_value(NCH, 1));
    expect_reg("MODE1", REG_MODE1, 32'h0107_FF7F, mode1_value(16, 8, 256, 1, 1'b0));
    expect_reg("MODE2", REG_MODE2, 32'h0000_03FF, 32'd64);
    expect_reg("STATUS", REG_STATUS, 32'hFFFF_F077, 32'h0);
    expect_reg("ERR", REG_ERR, 32'h0000_007F, 32'h0);
    expect_reg("IRQ_EN", REG_IRQ_EN, 32'h0000_037F, 32'h0);
    expect_reg("LOG_STATUS", REG_LOG_STATUS, 32'h0000_017F, 32'h0);
    expect_reg("LOG_HEAD0", REG_LOG_HEAD0, 32'h8000_0000, 32'h0);
    expect_reg("LOG_HEAD1 after an empty LOG_HEAD0", REG_LOG_HEAD1, 32'hFFFF_FFFF, 32'h0);
    expect_reg("LOG_PEEK0", REG_LOG_PEEK0, 32'h8000_0000, 32'h0);
    expect_reg("OVERFLOW", REG_OVERFLOW, 32'hFFFF_FFFF, 32'h0);
    expect_reg("IRQ_STATUS", REG_IRQ_STATUS, 32'h0000_037F, 32'h0);
    @(negedge clk);
    if (irq !== 1'b0) mismatch($sformatf("irq after reset is %b", irq));
    @(posedge clk);

    // byte address bits 1:0 ignored
    expect_reg("ID at 0x001", 12'h001, 32'h01FF_0FFF, id_value);
    expect_reg("ID at 0x003", 12'h003, 32'h01FF_0FFF, id_value);
    expect_reg("MODE2 at 0x012", 12'h012, 32'h0000_03FF, 32'd64);

    // unmapped addresses
    foreach (unmapped[i]) begin
      expect_error($sformatf("read of unmapped 0x%03h", unmapped[i]), 1'b0, unmapped[i], 0, 1'b1);
      expect_error($sformatf("write of unmapped 0x%03h", unmapped[i]), 1'b1, unmapped[i],
                   32'hFFFF_FFFF, 1'b1);
    end

    // read-only registers ignore writes without error
    foreach (read_only[i]) begin
      expect_error($sformatf("write of read-only 0x%03h", read_only[i]), 1'b1, read_only[i],
                   32'hFFFF_FFFF, 1'b0);
    end
    expect_error("write of STATUS", 1'b1, REG_STATUS, 32'hFFFF_FFFF, 1'b0);
    expect_reg("ID after a write", REG_ID, 32'h01FF_0FFF, id_value);
    expect_reg("STATUS after a write", REG_STATUS, 32'hFFFF_F077, 32'h0);
    expect_reg("OVERFLOW after a write", REG_OVERFLOW, 32'hFFFF_FFFF, 32'h0);
    expect_reg("LOG_STATUS after a write", REG_LOG_STATUS, 32'h0000_017F, 32'h0);

    // write-only control
    expect_error("write of CTRL", 1'b1, REG_CTRL, 32'h7, 1'b0);
    expect_reg("CTRL after a write", REG_CTRL, 32'hFFFF_FFFF, 32'h0);

    // read-write modes
    reg_write(REG_MODE0, mode0_value(N_MIN, 6845));
    expect_reg("MODE0 written", REG_MODE0, 32'h1FFF_01FF, mode0_value(N_MIN, 6845));
    reg_write(REG_MODE0, mode0_value(NCH, 8192));
    expect_reg("MODE0 at the limits", REG_MODE0, 32'h1FFF_01FF, mode0_value(NCH, 8192));
    expect_error("MODE0 with N below the range", 1'b1, REG_MODE0, mode0_value(N_MIN - 1, 5), 1'b1);
    expect_error("MODE0 with N above the range", 1'b1, REG_MODE0, mode0_value(NCH + 1, 5), 1'b1);
    expect_reg("MODE0 after refused writes", REG_MODE0, 32'h1FFF_01FF, mode0_value(NCH, 8192));

    reg_write(REG_MODE1, mode1_value(6, 5, 129, 8, 1'b1));
    expect_reg("MODE1 written", REG_MODE1, 32'h0107_FF7F, mode1_value(6, 5, 129, 8, 1'b1));
    expect_error("MODE1 with index width code 7", 1'b1, REG_MODE1, mode1_value(6, 9, 129, 8, 1'b1),
                 1'b1);
    expect_reg("MODE1 after a refused write", REG_MODE1, 32'h0107_FF7F,
               mode1_value(6, 5, 129, 8, 1'b1));

    reg_write(REG_MODE2, 32'd16);
    expect_reg("MODE2 at the minimum", REG_MODE2, 32'h0000_03FF, 32'd16);
    expect_error("MODE2 below the minimum", 1'b1, REG_MODE2, 32'd15, 1'b1);
    expect_reg("MODE2 after a refused write", REG_MODE2, 32'h0000_03FF, 32'd16);
    reg_write(REG_MODE2, 32'd1023);
    expect_reg("MODE2 at the maximum", REG_MODE2, 32'h0000_03FF, 32'd1023);

    reg_write(REG_IRQ_EN, 32'hFFFF_FFFF);
    expect_reg("IRQ_EN written", REG_IRQ_EN, 32'h0000_037F, 32'h0000_037F);
    reg_write(REG_IRQ_EN, 32'h0);

    // byte strobes
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
    u_apb.write_strobe(REG_MODE1, 32'h0100_3A02, 4'b0010, error);
    if (error) mismatch("MODE1 byte 1 write completed with PSLVERR");
    expect_reg("MODE1 after a byte 1 write", REG_MODE1, 32'h0107_FF7F,
               mode1_value(16, 8, 59, 1, 1'b0));
    u_apb.write_strobe(REG_MODE1, 32'h0103_0000, 4'b1100, error);
    if (error) mismatch("MODE1 bytes 2 and 3 write completed with PSLVERR");
    expect_reg("MODE1 after a bytes 2 and 3 write", REG_MODE1, 32'h0107_FF7F,
               mode1_value(16, 8, 59, 4, 1'b1));
    u_apb.write_strobe(REG_MODE1, 32'hFFFF_FF7F, 4'b0000, error);
    if (error) mismatch("MODE1 write without strobes completed with PSLVERR");
    expect_reg("MODE1 after a write without strobes", REG_MODE1, 32'h0107_FF7F,
               mode1_value(16, 8, 59, 4, 1'b1));
    // index width code 7 through the low byte only
    u_apb.write_strobe(REG_MODE1, 32'h0000_007F, 4'b0001, error);
    if (!error) mismatch("MODE1 byte 0 write of index width code 7 completed without PSLVERR");
    expect_reg("MODE1 after a refused byte write", REG_MODE1, 32'h0107_FF7F,
               mode1_value(16, 8, 59, 4, 1'b1));

    reg_write(REG_MODE0, mode0_value(NCH, 1));
    u_apb.write_strobe(REG_MODE0, 32'h0002_0000 | 32'(N_MIN), 4'b0100, error);
    if (error) mismatch("MODE0 byte 2 write completed with PSLVERR");
    expect_reg("MODE0 after a byte 2 write", REG_MODE0, 32'h1FFF_01FF, mode0_value(NCH, 3));
    // N below the range through the low byte only
    u_apb.write_strobe(REG_MODE0, 32'h0000_0000, 4'b0001, error);
    if (NCH > 255) begin
      if (error) mismatch("MODE0 byte 0 write leaving N = 256 completed with PSLVERR");
      expect_reg("MODE0 after a byte 0 write", REG_MODE0, 32'h1FFF_01FF, mode0_value(256, 3));
    end else begin
      if (!error) mismatch("MODE0 byte 0 write leaving N = 0 completed without PSLVERR");
      expect_reg("MODE0 after a refused byte write", REG_MODE0, 32'h1FFF_01FF,
                 mode0_value(NCH, 3));
    end

    // reset returns every register
    reset_all();
    expect_reg("MODE0 after reset", REG_MODE0, 32'h1FFF_01FF, mode0_value(NCH, 1));
    expect_reg("MODE1 after reset", REG_MODE1, 32'h0107_FF7F, mode1_value(16, 8, 256, 1, 1'b0));
    expect_reg("MODE2 after reset", REG_MODE2, 32'h0000_03FF, 32'd64);
    expect_reg("IRQ_EN after reset", REG_IRQ_EN, 32'h0000_037F, 32'h0);
  endtask

  // DIAGNOSIS STREAM
  // One pattern of hits and a compared flush.
  task automatic run_diag_stream(input string where, input int pattern_number,
                                 input bit check_output);
    int capture_index;
    expected_shifts.delete();
    expected_words.delete();
    shift_log.delete();
    u_tester.words.delete();
    reg_write(REG_MODE0, mode0_value(NCH, 8));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b1));
    stream_mode(NCH, 8, 8, 1'b1);
    fill_dictionary(4);
    cw_pattern_start();
    for (int k = 0; k < 8; k++) cw_hit(k % 4);
    cw_capture();
    cw_end(1'b1);
    send_stream(16, 1'b0);
    wait_quiet(where);
    capture_index = u_chains.pattern - 1;
    predict_unload(capture_index, pattern_number, 1'b1);
    if (check_output) begin
      check_shifts(where);
      check_words(where);
    end
  endtask

  // INTERRUPT AND STICKY ERRORS
  task automatic test_interrupt();
    reset_all();
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    reg_write(REG_IRQ_EN, 32'h0);

    stream_mode(NCH, 1, 8, 1'b0);
    cw_reserved();
    cw_end(1'b1);
    send_stream(16, 1'b0);
    wait_quiet("reserved opcode stream");
    expect_reg("ERR after a reserved opcode", REG_ERR, 32'h7F, ERR_ORDER);
    expect_irq("order error, no enable", 1'b0);

    reg_write(REG_IRQ_EN, ERR_ORDER);
    expect_irq("order error enabled", 1'b1);
    expect_reg("IRQ_STATUS with the order error enabled", REG_IRQ_STATUS, ERR_ORDER, ERR_ORDER);
    reg_write(REG_IRQ_EN, 32'h1);
    expect_irq("other error enabled", 1'b0);
    reg_write(REG_IRQ_EN, ERR_ORDER);
    expect_irq("order error enabled again", 1'b1);

    reg_write(REG_ERR, 32'h0);
    expect_reg("ERR after writing zero", REG_ERR, 32'h7F, ERR_ORDER);
    reg_write(REG_ERR, 32'h77);
    expect_reg("ERR after clearing other bits", REG_ERR, 32'h7F, ERR_ORDER);
    reg_write(REG_ERR, ERR_ORDER);
    expect_reg("ERR after clearing the order bit", REG_ERR, 32'h7F, 32'h0);
    expect_irq("order error cleared", 1'b0);

    // log not empty
    reg_write(REG_IRQ_EN, 32'h100);
    run_diag_stream("diagnosis stream", 0, 1'b1);
    if (expected_records.size() == 0) mismatch("diagnosis stream predicts no record");
    expect_irq("log not empty", 1'b1);
    expect_reg("IRQ_STATUS with records", REG_IRQ_STATUS, 32'h100, 32'h100);
    expect_reg("LOG_STATUS with records", REG_LOG_STATUS, 32'h17F, 32'(expected_records.size()));
    drain_records("diagnosis stream");
    expect_irq("log drained", 1'b0);
    expect_reg("ERR after the diagnosis stream", REG_ERR, 32'h7F, 32'h0);
  endtask

  // LOG POP RULE
  task automatic test_log_pop();
    logic [31:0] data;
    logic [31:0] peek1;
    logic [63:0] first;
    int count;

    reset_all();
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    run_diag_stream("first stream", 0, 1'b1);
    count = expected_records.size();
    if (count < 3) mismatch($sformatf("first stream predicts only %0d records", count));
    expect_reg("LOG_STATUS", REG_LOG_STATUS, 32'h17F, 32'(count));

    reg_read(REG_LOG_HEAD1, data);
    check_value("LOG_HEAD1 with no LOG_HEAD0", 0, 64'(data));
    expect_reg("LOG_STATUS after a lone LOG_HEAD1", REG_LOG_STATUS, 32'h17F, 32'(count));

    reg_read(REG_LOG_PEEK0, data);
    check_value("LOG_PEEK0 valid", 1, 64'(data[31]));
    reg_read(REG_LOG_HEAD1, data);
    check_value("LOG_HEAD1 after LOG_PEEK0", 0, 64'(data));
    expect_reg("LOG_STATUS after LOG_PEEK0 and LOG_HEAD1", REG_LOG_STATUS, 32'h17F, 32'(count));

    first = expected_records.pop_front();
    expect_reg("LOG_HEAD0 of the first record", REG_LOG_HEAD0, HEAD0_MASK, first[63:32]);
    reg_read(REG_LOG_PEEK1, peek1);
    check_value("LOG_PEEK1 of the first record", 64'(first[31:0]), 64'(peek1 & HEAD1_MASK));
    expect_reg("LOG_HEAD1 of the first record", REG_LOG_HEAD1, HEAD1_MASK, first[31:0]);
    expect_reg("LOG_STATUS after one pop", REG_LOG_STATUS, 32'h17F, 32'(count - 1));
    reg_read(REG_LOG_HEAD1, data);
    check_value("second LOG_HEAD1 after one LOG_HEAD0", 0, 64'(data));
    expect_reg("LOG_STATUS after a second LOG_HEAD1", REG_LOG_STATUS, 32'h17F, 32'(count - 1));

    // a clear disarms the pop
    reg_read(REG_LOG_HEAD0, data);
    check_value("LOG_HEAD0 valid before the clear", 1, 64'(data[31]));
    reg_write(REG_CTRL, 32'h1);
    expect_reg("LOG_STATUS after a clear", REG_LOG_STATUS, 32'h17F, 32'h0);
    expected_records.delete();

    // an empty LOG_HEAD0 never arms the pop, even if a record arrives before LOG_HEAD1
    reg_read(REG_LOG_HEAD0, data);
    check_value("LOG_HEAD0 of the empty log", 0, 64'(data[31]));
    log_shifts = 1'b0;
    u_tester.record_words = 1'b0;
    run_diag_stream("second stream", 1, 1'b0);
    count = expected_records.size();
    expect_reg("LOG_STATUS after the second stream", REG_LOG_STATUS, 32'h17F, 32'(count));
    reg_read(REG_LOG_HEAD1, data);
    check_value("LOG_HEAD1 after an empty LOG_HEAD0", 0, 64'(data));
    expect_reg("LOG_STATUS after that LOG_HEAD1", REG_LOG_STATUS, 32'h17F, 32'(count));
    drain_records("second stream");
  endtask

  // CODEC RESET ALONE IN MID-TRAFFIC
  task automatic test_codec_reset();
    logic [31:0] saved[6];
    logic [11:0] kept[6] = '{REG_MODE0, REG_MODE1, REG_MODE2, REG_IRQ_EN, REG_ERR,
                             REG_LOG_STATUS};
    logic [31:0] data;
    bit error;
    int capture_index;
    int base;
    int first_ready;
    logic [31:0] overflow;

    reset_all();
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    reg_write(REG_IRQ_EN, IRQ_ALL);

    // stream O: a fast failing flush overflows the syndrome queue
    reg_write(REG_MODE0, mode0_value(NCH, 64));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b1));
    stream_mode(NCH, 64, 8, 1'b1);
    fill_dictionary(4);
    cw_pattern_start();
    for (int k = 0; k < 64; k++) cw_hit((k * 3) % 4);
    cw_capture();
    cw_end(1'b1);
    send_stream(16, 1'b0);
    wait_quiet("stream O");
    predict_unload(u_chains.pattern - 1, 0, 1'b1);
    check_shifts("stream O");
    check_words("stream O");
    reg_read(REG_OVERFLOW, overflow);
    reg_read(REG_LOG_STATUS, data);
    check_value("stream O: records plus OVERFLOW", 64'(expected_records.size()),
                64'(data[6:0]) + 64'(overflow));
    if (overflow == 0) mismatch("stream O: OVERFLOW is 0");
    reg_write(REG_CTRL, 32'h1);
    expected_records.delete();

    // stream A: two patterns with compared unloads, and an order error
    reg_write(REG_MODE0, mode0_value(NCH, 16));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 8, 1'b1));
    reg_write(REG_MODE2, 32'd100);
    stream_mode(NCH, 16, 8, 1'b1);
    cw_reserved();
    fill_dictionary(4);
    cw_pattern_start();
    for (int k = 0; k < 16; k++) cw_hit(k % 4);
    cw_capture();
    cw_pattern_start();
    for (int k = 0; k < 16; k++) cw_hit((k + 1) % 4);
    cw_capture();
    cw_end(1'b1);
    send_stream(16, 1'b0);
    wait_quiet("stream A");
    capture_index = u_chains.pattern - 2;
    predict_unload(capture_index, 1, 1'b1);
    predict_unload(capture_index + 1, 2, 1'b1);
    check_shifts("stream A");
    check_words("stream A");
    expect_reg("STATUS pattern count after stream A", REG_STATUS, 32'hFFFF_F000, 32'd3 << 12);
    expect_reg("LOG_STATUS after stream A", REG_LOG_STATUS, 32'h17F,
               32'(expected_records.size()));
    foreach (kept[i]) reg_read(kept[i], saved[i]);
    check_value("ERR after stream A", 64'(ERR_ORDER), 64'(saved[4]));

    // stream B is cut by the reset during its load
    base = shift_log.size();
    stream_mode(NCH, 16, 8, 1'b1);
    cw_pattern_start();
    for (int k = 0; k < 16; k++) cw_hit(3 - (k % 4));
    cw_capture();
    cw_end(1'b1);
    send_stream(16, 1'b1);
    while (shift_log.size() < base + 5) @(posedge clk);
    rst_n <= 1'b0;
    u_tester.abandon(1'b1);
    repeat (3) @(posedge clk);
    expected_shifts.delete();
    for (int i = 0; i < shift_log.size(); i++) expected_shifts.push_back(shift_log[i]);

    // in reset: outputs quiet, registers kept, codec accesses refused
    fork
      begin
        for (int c = 0; c < 30; c++) begin
          @(negedge clk);
          if (tst_ready !== 1'b0 || chain_shift_en !== 1'b0 || tst_out_valid !== 1'b0) begin
            mismatch($sformatf("codec reset cycle %0d: tst_ready %b chain_shift_en %b tst_out_valid %b",
                               c + 3, tst_ready, chain_shift_en, tst_out_valid));
          end
        end
      end
      begin
        foreach (kept[i]) begin
          u_apb.read(kept[i], data, error);
          if (error || data !== saved[i]) begin
            mismatch($sformatf("0x%03h in codec reset: expected 0x%08h seen 0x%08h PSLVERR %b",
                               kept[i], saved[i], data, error));
          end
        end
        expect_error("STATUS read in codec reset", 1'b0, REG_STATUS, 0, 1'b1);
        expect_error("CTRL pattern counter clear in codec reset", 1'b1, REG_CTRL, 32'h4, 1'b1);
        expect_reg("OVERFLOW in codec reset", REG_OVERFLOW, 32'hFFFF_FFFF, overflow);
      end
    join
    @(posedge clk);

    // stream C waits on tst_en high and opens as the reset ends
    while (u_tester.sending) @(posedge clk);
    u_tester.words.delete();
    expected_words.delete();
    stream_mode(NCH, 16, 8, 1'b1);
    cw_pattern_start();
    for (int k = 0; k < 16; k++) cw_hit((k + 2) % 4);
    cw_capture();
    cw_end(1'b1);
    send_stream(16, 1'b0);
    rst_n <= 1'b1;
    first_ready = -1;
    for (int c = 0; c < 12; c++) begin
      @(negedge clk);
      if (tst_ready === 1'b1 && first_ready < 0) first_ready = c;
    end
    check_value("first cycle of tst_ready after the codec reset is released", 4, 64'(first_ready));
    wait_quiet("stream C");
    capture_index = u_chains.pattern - 1;
    predict_unload(capture_index, 0, 1'b1);
    check_shifts("stream C");
    check_words("stream C");
    expect_reg("STATUS pattern count after stream C", REG_STATUS, 32'hFFFF_F000, 32'd1 << 12);
    expect_reg("ERR after the codec reset", REG_ERR, 32'h7F, ERR_ORDER);
    expect_reg("MODE0 after the codec reset", REG_MODE0, 32'hFFFF_FFFF, saved[0]);
    expect_reg("MODE1 after the codec reset", REG_MODE1, 32'hFFFF_FFFF, saved[1]);
    expect_reg("OVERFLOW after the codec reset", REG_OVERFLOW, 32'hFFFF_FFFF, overflow);
    expect_reg("LOG_STATUS after stream C", REG_LOG_STATUS, 32'h17F,
               32'(expected_records.size()));
    drain_records("streams A and C");

    traffic_codec_reset(1, overflow);
  endtask

  // APB RESET ALONE IN MID-TRAFFIC
  task automatic test_apb_reset();
    logic [31:0] data;
    int capture_index;
    int base;
    int count;

    reset_all();
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    reg_write(REG_MODE0, mode0_value(NCH, 16));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 8, 1'b1));
    reg_write(REG_MODE2, 32'd100);
    reg_write(REG_IRQ_EN, IRQ_ALL);

    // stream A fills the log
    stream_mode(NCH, 16, 8, 1'b1);
    fill_dictionary(4);
    cw_pattern_start();
    for (int k = 0; k < 16; k++) cw_hit(k % 4);
    cw_capture();
    cw_end(1'b1);
    send_stream(16, 1'b0);
    wait_quiet("stream A");
    capture_index = u_chains.pattern - 1;
    predict_unload(capture_index, 0, 1'b1);
    count = expected_records.size();
    expect_reg("LOG_STATUS after stream A", REG_LOG_STATUS, 32'h17F, 32'(count));
    if (count == 0) mismatch("stream A predicts no record");
    expected_records.delete();

    // stream B runs across the register reset, which falls in its first load
    base = shift_log.size();
    stream_mode(NCH, 16, 8, 1'b1);
    cw_pattern_start();
    for (int k = 0; k < 16; k++) cw_hit(3 - (k % 4));
    cw_capture();
    cw_reserved();
    cw_pattern_start();
    for (int k = 0; k < 16; k++) cw_hit((k + 2) % 4);
    cw_capture();
    cw_end(1'b1);
    send_stream(16, 1'b0);
    while (shift_log.size() < base + 6) begin
      reg_read(REG_MODE0, data);
      check_value("MODE0 during stream B", 64'(mode0_value(NCH, 16)), 64'(data));
    end
    presetn <= 1'b0;
    repeat (6) @(posedge clk);
    presetn <= 1'b1;
    repeat (3) @(posedge clk);
    expect_reg("MODE0 in the first cycle after the APB reset", REG_MODE0, 32'h1FFF_01FF,
               mode0_value(NCH, 1));
    expect_reg("MODE1 after the APB reset", REG_MODE1, 32'h0107_FF7F,
               mode1_value(16, 8, 256, 1, 1'b0));
    expect_reg("MODE2 after the APB reset", REG_MODE2, 32'h3FF, 32'd64);
    expect_reg("IRQ_EN after the APB reset", REG_IRQ_EN, 32'h37F, 32'h0);
    expect_reg("LOG_STATUS after the APB reset", REG_LOG_STATUS, 32'h17F, 32'h0);
    expect_reg("OVERFLOW after the APB reset", REG_OVERFLOW, 32'hFFFF_FFFF, 32'h0);
    wait_quiet("stream B");
    capture_index = u_chains.pattern - 2;
    predict_unload(capture_index, 1, 1'b1);
    predict_unload(capture_index + 1, 2, 1'b1);
    check_shifts("stream B");
    check_words("stream B");
    expect_reg("ERR after stream B", REG_ERR, 32'h7F, ERR_ORDER);
    expect_reg("STATUS pattern count after stream B", REG_STATUS, 32'hFFFF_F000, 32'd3 << 12);
    drain_records("stream B");

    traffic_apb_reset(3);
  endtask

  // RESET UNDER TRAFFIC
  // The run seed picks the reset point, so seeds 1 to 4 reach every point.
  typedef enum int {
    POINT_SHIFT,
    POINT_CAPTURE,
    POINT_UNLOAD,
    POINT_LOG_READ
  } reset_point_e;

  localparam int SLICE_ENTRIES = 6;
  localparam int MASK_ENTRY_A = 6;
  localparam int MASK_ENTRY_B = 7;
  localparam int BURST = 6;  // failing unload cycles in a row, more than the decoder drains

  int run_seed;
  reset_point_e reset_point;
  word_t x_chains;
  word_t traffic_unmasked[$];  // one per pattern
  logic [OUTW-1:0] fault_free[$];  // L per pattern
  int burst_pattern;
  int burst_cycle;
  int failing_cycles;  // unload cycles given an unmasked failure
  int record_words[$];  // word that produced each expected record
  logic [63:0] records_read[$];
  int flip_capture;
  longint request_clocks[$];  // clock_count of every rising occ_capture_req
  bit counting_requests;
  longint pin_fall_clock;  // clock_count in the cycle in which the pin fell
  longint pin_rise_clock;
  bit pin_released;

  function automatic void pick_reset_point();
    if (!$value$plusargs("verilator+seed+%d", run_seed)) run_seed = 1;
    reset_point = reset_point_e'(run_seed % 4);
  endfunction

  function automatic string point_name();
    case (reset_point)
      POINT_SHIFT: return "shift";
      POINT_CAPTURE: return "capture";
      POINT_UNLOAD: return "unload";
      default: return "log read";
    endcase
  endfunction

  function automatic word_t one_chain(input int chain);
    word_t bits;
    bits = '0;
    bits[chain] = 1'b1;
    return bits;
  endfunction

  function automatic int pick_chain(input word_t allowed);
    int chain;
    do chain = $urandom_range(build_active - 1, 0); while (!allowed[chain]);
    return chain;
  endfunction

  function automatic void cw_mask(input int kind, input int value);
    push_field(32'b1111_010, 7);
    push_field(32'(kind), 2);
    if (kind == 1) push_field(32'(value), 8);
    else if (kind == 2) push_field(32'(value), M);
    plan_item(kind == 1 ? 17 : (kind == 2 ? 9 + M : 9), kind == 3 ? PLAN_NONE : PLAN_MASK);
  endfunction

  // Mask kind 1 selects a dictionary entry, kind 2 observes one chain.
  function automatic void traffic_pattern(input int kind, input int value);
    word_t loaded[$];
    word_t unmasked;
    cw_pattern_start();
    cw_mask(kind, value);
    for (int k = 0; k < build_length; k++) begin
      int entry;
      entry = $urandom_range(SLICE_ENTRIES - 1, 0);
      cw_hit(entry);
      loaded.push_back(dictionary[entry]);
    end
    cw_capture();
    unmasked = (kind == 1) ? ~dictionary[value] : one_chain(value);
    unmasked &= active_mask(build_active);
    traffic_unmasked.push_back(unmasked);
    predict_flush(loaded, unmasked);
    foreach (flush_words[k]) fault_free.push_back(flush_words[k]);
  endfunction

  // The first stream writes the dictionary. The stream after a codec reset
  // hits the entries kept through it.
  function automatic void traffic_stream(input bit first, input int observed);
    traffic_unmasked.delete();
    fault_free.delete();
    flush_words.delete();
    expected_shifts.delete();
    if (first) begin
      word_t mask_a;
      word_t mask_b;
      cw_reserved();
      fill_dictionary(SLICE_ENTRIES);
      mask_a = x_chains;
      mask_b = x_chains;
      for (int j = 0; j < build_active; j++) begin
        if ($urandom_range(3, 0) == 0) mask_a[j] = 1'b1;
        if ($urandom_range(7, 0) == 0) mask_b[j] = 1'b1;
      end
      if ($countones(active_mask(build_active) & ~mask_a) < 4) mask_a = x_chains;
      if ($countones(active_mask(build_active) & ~mask_b) < 4) mask_b = x_chains;
      cw_dict_write(MASK_ENTRY_A, mask_a);
      cw_dict_write(MASK_ENTRY_B, mask_b);
      traffic_pattern(1, MASK_ENTRY_A);
      traffic_pattern(2, observed);
      traffic_pattern(1, MASK_ENTRY_B);
    end else begin
      traffic_pattern(2, observed);
      traffic_pattern(1, MASK_ENTRY_A);
    end
    cw_end(1'b1);
  endfunction

  function automatic void add_flip(input int capture_index, input int cycle, input int chain);
    u_chains.flips[u_chains.flip_count] = {4'd4, 18'd0, 20'(capture_index), 13'(cycle), 9'(chain)};
    u_chains.flip_count++;
  endfunction

  // The X sources stay on in every unload cycle, failing ones included.
  function automatic void traffic_flips(input int first_capture);
    failing_cycles = 0;
    for (int p = 0; p < traffic_unmasked.size(); p++) begin
      word_t unmasked;
      word_t masked;
      int cycles[$];
      int capture_index;
      int chain;
      int other;
      capture_index = first_capture + p;
      unmasked = traffic_unmasked[p];
      masked = active_mask(build_active) & ~unmasked;
      for (int k = 0; k < build_length; k++) cycles.push_back(k);
      cycles.shuffle();
      if (p == burst_pattern) begin
        // burst of one and two failing chains
        for (int k = burst_cycle; k < burst_cycle + BURST; k++) begin
          chain = pick_chain(unmasked);
          add_flip(capture_index, k, chain);
          if (k % 2 == 1) add_flip(capture_index, k, pick_chain(unmasked & ~one_chain(chain)));
          add_flip(capture_index, k, pick_chain(masked));
        end
        failing_cycles += BURST;
      end else if ($countones(unmasked) == 1) begin
        // observed chain and a masked one
        chain = pick_chain(unmasked);
        add_flip(capture_index, cycles[0], chain);
        add_flip(capture_index, cycles[1], chain);
        add_flip(capture_index, cycles[2], pick_chain(masked));
        failing_cycles += 2;
      end else begin
        // two, three, masked only and one
        chain = pick_chain(unmasked);
        other = pick_chain(unmasked & ~one_chain(chain));
        add_flip(capture_index, cycles[0], chain);
        add_flip(capture_index, cycles[0], other);
        add_flip(capture_index, cycles[1], chain);
        add_flip(capture_index, cycles[1], other);
        add_flip(capture_index, cycles[1],
                 pick_chain(unmasked & ~one_chain(chain) & ~one_chain(other)));
        add_flip(capture_index, cycles[2], pick_chain(masked));
        add_flip(capture_index, cycles[3], pick_chain(unmasked));
        failing_cycles += 3;
      end
    end
  endfunction

  // Words and records of every pattern captured so far, against the fault-free words.
  function automatic void predict_traffic(input int first_capture, input int first_number);
    expected_words.delete();
    expected_records.delete();
    record_words.delete();
    for (int p = 0; p < traffic_unmasked.size(); p++) begin
      for (int k = 0; k < build_length; k++) begin
        longint key;
        logic [OUTW-1:0] word;
        logic [OUTW-1:0] difference;
        key = longint'(first_capture + p) * MAX_LEN + k;
        if (!u_chains.responses.exists(key)) return;
        word = compact(u_chains.responses[key] & traffic_unmasked[p]);
        difference = word ^ fault_free[p*build_length+k];
        if (difference != 0) begin
          expected_records.push_back(fail_record(difference, build_active, first_number + p, k));
          record_words.push_back(expected_words.size());
        end
        expected_words.push_back(word);
      end
    end
  endfunction

  // What left the codec before the reset must start the predicted lists.
  function automatic void check_prefix(input string where);
    if (shift_log.size() > expected_shifts.size()) begin
      mismatch($sformatf("%s: %0d shifts seen, only %0d in the stream", where, shift_log.size(),
                         expected_shifts.size()));
    end
    for (int i = 0; i < shift_log.size() && i < expected_shifts.size(); i++) begin
      if ((shift_log[i] & active_mask(NCH)) !== expected_shifts[i]) begin
        mismatch($sformatf("%s: scan_in of shift %0d expected 0x%0h seen 0x%0h", where, i,
                           expected_shifts[i], shift_log[i]));
      end
    end
    if (u_tester.words.size() > expected_words.size()) begin
      mismatch($sformatf("%s: %0d words seen, only %0d predicted", where, u_tester.words.size(),
                         expected_words.size()));
    end
    for (int i = 0; i < u_tester.words.size() && i < expected_words.size(); i++) begin
      if (u_tester.words[i] !== expected_words[i]) begin
        mismatch($sformatf("%s: tst_out word %0d expected 0x%0h seen 0x%0h", where, i,
                           expected_words[i], u_tester.words[i]));
      end
    end
  endfunction

  task automatic collect_records();
    logic [31:0] head0;
    logic [31:0] head1;
    records_read.delete();
    forever begin
      reg_read(REG_LOG_HEAD0, head0);
      if (!head0[31] || records_read.size() > 64) break;
      reg_read(REG_LOG_HEAD1, head1);
      records_read.push_back({head0 & HEAD0_MASK, head1 & HEAD1_MASK});
    end
  endtask

  // Modes, X sources and the observed chain, kept for the stream after a reset.
  task automatic traffic_setup(input int window, output int observed);
    int active;
    int length;
    int cadence;
    active = (M == 4) ? NCH : NCH - $urandom_range(31, 0);
    length = $urandom_range(20, 12);
    cadence = $urandom_range(2, 1);
    reg_write(REG_MODE0, mode0_value(active, length));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, cadence, 1'b1));
    reg_write(REG_MODE2, 32'(window));
    stream_mode(active, length, 8, 1'b1);
    x_chains = '0;
    for (int i = 0; i < ((M == 4) ? 2 : 4); i++) begin
      x_chains[pick_chain(active_mask(active) & ~x_chains)] = 1'b1;
    end
    observed = pick_chain(active_mask(active) & ~x_chains);
    u_chains.clear_faults();
    u_chains.x_source = x_chains;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    shift_log.delete();
    u_tester.words.delete();
    burst_pattern = 0;
    burst_cycle = $urandom_range(length - BURST, 0);
    $display("INFO %s: seed %0d, reset point %s, N %0d, L %0d, cadence %0d, burst at cycle %0d",
             test_name, run_seed, point_name(), active, length, cadence, burst_cycle);
  endtask

  // Returns on the edge where the reset pin is to fall.
  task automatic wait_reset_point(input int first_capture, input int delay);
    int target;
    case (reset_point)
      POINT_SHIFT: begin
        target = $urandom_range(build_length - 2, 1);
        while (shift_log.size() < target) @(posedge clk);
      end
      POINT_CAPTURE: begin
        while (u_chains.pattern < first_capture + 1) @(posedge clk);
        while (occ_capture_req !== 1'b0) @(posedge clk);
        while (occ_capture_req !== 1'b1) @(posedge clk);
        repeat (delay) @(posedge clk);
      end
      POINT_UNLOAD: begin
        while (u_tester.words.size() < burst_cycle + BURST) @(posedge clk);
        repeat ($urandom_range(2, 0)) @(posedge clk);
      end
      default: begin
        logic [31:0] count;
        int polls;
        target = 2 * build_length + $urandom_range(build_length - 2, 1);
        while (shift_log.size() < target) @(posedge clk);
        polls = 0;
        do begin
          reg_read(REG_LOG_STATUS, count);
          polls++;
        end while (count[6:0] == 0 && polls < 200);
      end
    endcase
  endtask

  task automatic count_requests();
    bit previous;
    previous = occ_capture_req === 1'b1;
    while (counting_requests) begin
      @(negedge clk);
      if (occ_capture_req === 1'b1 && !previous) request_clocks.push_back(clock_count);
      previous = occ_capture_req === 1'b1;
    end
  endtask

  // A capture that begins in the last cycle before the reset can raise its
  // request in the first cycle of it, so that cycle still counts.
  function automatic int requests_before_reset();
    int count;
    count = 0;
    foreach (request_clocks[i]) if (request_clocks[i] <= pin_fall_clock + 3) count++;
    return count;
  endfunction

  // From the third cycle after the pin falls to the third after it rises.
  task automatic watch_reset(input bit codec);
    forever begin
      @(negedge clk);
      if (pin_released && clock_count - pin_rise_clock >= 3) break;
      if (pready !== 1'b1) mismatch($sformatf("pready is %b", pready));
      if (codec && clock_count - pin_fall_clock >= 3 &&
          (tst_ready !== 1'b0 || chain_shift_en !== 1'b0 || tst_out_valid !== 1'b0)) begin
        mismatch($sformatf("codec reset cycle %0d: tst_ready %b chain_shift_en %b tst_out_valid %b",
                           clock_count - pin_fall_clock, tst_ready, chain_shift_en, tst_out_valid));
      end
    end
  endtask

  // Codec reset alone. Records logged before it stay in the log, and a clean
  // stream that opens as it ends gives the predicted shifts, words and records.
  task automatic traffic_codec_reset(input int pattern_base, input logic [31:0] overflow);
    int observed;
    int first_capture;
    int captures;
    int popped;
    int kept;
    int lost;
    int duration;
    int first_ready;
    bit handshake_seen;
    bit request_at_read;
    logic [31:0] data;
    logic [31:0] status;
    logic [63:0] logged[$];
    bit error;

    pick_reset_point();
    traffic_setup(200, observed);
    u_occ.latency = (reset_point == POINT_CAPTURE) ? $urandom_range(40, 1) : 0;
    first_capture = u_chains.pattern;
    captures = u_occ.captures;
    traffic_stream(1'b1, observed);
    traffic_flips(first_capture);
    request_clocks.delete();
    counting_requests = 1'b1;
    fork
      count_requests();
    join_none
    send_stream(16, 1'b1);
    wait_reset_point(first_capture, $urandom_range(u_occ.latency, 0));

    // log read split by the reset
    popped = 0;
    if (reset_point == POINT_LOG_READ) begin
      logic [31:0] head0;
      predict_traffic(first_capture, pattern_base);
      reg_read(REG_LOG_HEAD0, head0);
      if (!head0[31] || expected_records.size() == 0) begin
        mismatch("codec reset: no record to read at the log read point");
      end else if ((head0 & HEAD0_MASK) !== expected_records[0][63:32]) begin
        mismatch($sformatf("codec reset: LOG_HEAD0 expected 0x%08h seen 0x%08h",
                           expected_records[0][63:32], head0 & HEAD0_MASK));
      end
    end

    // pin falls
    rst_n <= 1'b0;
    pin_fall_clock = clock_count + 1;
    pin_released = 1'b0;
    u_tester.abandon(1'b1);
    fork
      watch_reset(1'b1);
    join_none
    if (reset_point == POINT_LOG_READ) begin
      repeat ($urandom_range(3, 0)) @(posedge clk);
      u_apb.read(REG_LOG_HEAD1, data, error);
      if (error || (data & HEAD1_MASK) !== expected_records[0][31:0]) begin
        mismatch($sformatf("codec reset: LOG_HEAD1 expected 0x%08h seen 0x%08h PSLVERR %b",
                           expected_records[0][31:0], data & HEAD1_MASK, error));
      end
      popped = 1;
    end
    while (clock_count + 1 - pin_fall_clock < 3) @(posedge clk);

    // stream so far
    predict_traffic(first_capture, pattern_base);
    check_prefix("before the codec reset");
    lost = 0;
    foreach (record_words[i]) if (record_words[i] < u_tester.words.size()) lost++;

    // register domain while the codec is in reset
    reg_read(REG_LOG_STATUS, data);
    kept = int'(data[6:0]);
    lost -= popped + kept;
    if (popped + kept > expected_records.size()) begin
      mismatch($sformatf("codec reset: %0d records in the log, %0d predicted", popped + kept,
                         expected_records.size()));
      kept = expected_records.size() - popped;
    end
    for (int i = popped; i < popped + kept; i++) logged.push_back(expected_records[i]);
    if (reset_point == POINT_UNLOAD && lost < 1) begin
      mismatch("codec reset: no failing word was left in the syndrome queue or the decoder");
    end
    expect_error("STATUS read in codec reset", 1'b0, REG_STATUS, 0, 1'b1);
    expect_error("CTRL write of every action in codec reset", 1'b1, REG_CTRL, 32'h7, 1'b1);
    expect_reg("LOG_STATUS after the refused CTRL write", REG_LOG_STATUS, 32'h17F, 32'(kept));
    expect_reg("OVERFLOW after the refused CTRL write", REG_OVERFLOW, 32'hFFFF_FFFF, overflow);
    expect_reg("ERR in codec reset", REG_ERR, 32'h7F, ERR_ORDER);
    $display("INFO %s: %0d records kept, %0d failing words not logged, %0d captures raised",
             test_name, popped + kept, lost, requests_before_reset());

    // stream U waits with tst_en high
    while (u_tester.sending) @(posedge clk);
    stream_mode(build_active, build_length, 8, 1'b1);
    burst_pattern = 1;
    burst_cycle = $urandom_range(build_length - BURST, 0);
    traffic_stream(1'b0, pick_chain(active_mask(build_active) & ~x_chains));
    duration = 16 + $urandom_range(7, 0);
    while (clock_count + 1 - pin_fall_clock < duration) @(posedge clk);
    expect_reg("LOG_STATUS at the end of the codec reset", REG_LOG_STATUS, 32'h17F, 32'(kept));

    // pin rises
    shift_log.delete();
    u_tester.words.delete();
    rst_n <= 1'b1;
    pin_rise_clock = clock_count + 1;
    pin_released = 1'b1;
    counting_requests = 1'b0;
    handshake_seen = occ_capture_req === 1'b1 || occ_capture_ack === 1'b1;
    send_stream(16, 1'b0);
    flip_capture = -1;
    fork
      begin
        while (occ_capture_req !== 1'b0 || occ_capture_ack !== 1'b0) @(posedge clk);
        flip_capture = u_chains.pattern;
        u_chains.flip_count = 0;
        traffic_flips(flip_capture);
      end
    join_none
    first_ready = -1;
    request_at_read = 1'b0;
    fork
      for (int c = 0; c < 12; c++) begin
        @(negedge clk);
        if (tst_ready === 1'b1 && first_ready < 0) first_ready = c;
        if (c <= 3 && (occ_capture_req === 1'b1 || occ_capture_ack === 1'b1)) handshake_seen = 1'b1;
        if (c == 3) request_at_read = occ_capture_req === 1'b1;
      end
      begin
        repeat (2) @(posedge clk);
        u_apb.read(REG_STATUS, status, error);
      end
    join

    // first cycle after the reset
    check_value("first cycle of tst_ready after the codec reset", 4, 64'(first_ready));
    if (error) mismatch("STATUS read in the first cycle after the codec reset: PSLVERR");
    check_value("STATUS in the first cycle after the codec reset, open and busy bits", 0,
                64'(status & 32'h47));
    check_value("STATUS pattern count in the first cycle after the codec reset", 0,
                64'(status[31:12]));
    if (status[5:4] == 2'd3 && !handshake_seen) begin
      mismatch("STATUS sequencer state 3 with no handshake left from the reset");
    end else if (status[5:4] != 2'd3 && status[5:4] != 2'd0) begin
      mismatch($sformatf("STATUS sequencer state %0d before the stream opened", status[5:4]));
    end else if (status[5:4] == 2'd0 && request_at_read) begin
      mismatch("STATUS sequencer state 0 while the handshake left from the reset runs");
    end

    // stream U against its prediction
    wait_quiet("stream after the codec reset");
    if (flip_capture < 0) mismatch("handshake left from the codec reset never completed");
    predict_traffic(flip_capture, 0);
    check_value("failing cycles of the stream after the codec reset", failing_cycles,
                64'(expected_records.size()));
    check_shifts("stream after the codec reset");
    check_words("stream after the codec reset");
    for (int i = logged.size() - 1; i >= 0; i--) expected_records.push_front(logged[i]);
    drain_records("records across the codec reset");
    expect_reg("ERR after the codec reset under traffic", REG_ERR, 32'h7F, ERR_ORDER);
    expect_reg("OVERFLOW after the codec reset under traffic", REG_OVERFLOW, 32'hFFFF_FFFF,
               overflow);
    expect_reg("STATUS pattern count after the stream", REG_STATUS, 32'hFFFF_F000, 32'd2 << 12);
    check_value("captures across the codec reset", 64'(requests_before_reset() + 2),
                64'(u_occ.captures - captures));
  endtask

  // The capture timeout of the second pattern falls inside the register reset.
  task automatic slow_second_capture(input int first_capture, input int window);
    while (u_chains.pattern < first_capture + 1 || occ_capture_req !== 1'b0 ||
           occ_capture_ack !== 1'b0) begin
      @(posedge clk);
    end
    u_occ.latency = window;
    while (occ_capture_req !== 1'b1) @(posedge clk);
    @(posedge clk);
    u_occ.latency = 0;
  endtask

  // Register reset alone. The stream runs on with its captured mode, and the
  // records read afterwards are the predicted list less those logged before.
  task automatic traffic_apb_reset(input int pattern_base);
    int observed;
    int first_capture;
    int captures;
    int window;
    int logged_before;
    int words_at_reset;
    int latest;
    int start;
    int duration;
    int index;
    longint request_clock;
    longint timeout_clock;
    bit request_late;
    logic [31:0] data;
    logic [31:0] head0;
    bit error;
    logic [11:0] first_address[7] = '{REG_MODE0, REG_MODE1, REG_MODE2, REG_IRQ_EN, REG_ERR,
                                      REG_LOG_STATUS, REG_OVERFLOW};
    logic [31:0] first_mask[7] = '{32'h1FFF_01FF, 32'h0107_FF7F, 32'h3FF, 32'h37F, 32'h7F,
                                   32'h17F, 32'hFFFF_FFFF};
    logic [31:0] first_value[7];

    pick_reset_point();
    window = (reset_point == POINT_CAPTURE) ? 16 : 200;
    traffic_setup(window, observed);
    u_occ.latency = 0;
    first_capture = u_chains.pattern;
    captures = u_occ.captures;
    traffic_stream(1'b1, observed);
    traffic_flips(first_capture);
    if (reset_point == POINT_CAPTURE) begin
      fork
        slow_second_capture(first_capture, window);
      join_none
    end
    send_stream(16, 1'b0);
    wait_reset_point(first_capture, 0);
    request_clock = clock_count;

    // last reads before the pin falls
    reg_read(REG_LOG_STATUS, data);
    logged_before = int'(data[6:0]);
    if (reset_point == POINT_LOG_READ) begin
      predict_traffic(first_capture, pattern_base);
      reg_read(REG_LOG_HEAD0, head0);
      if (!head0[31] || expected_records.size() == 0) begin
        mismatch("APB reset: no record to read at the log read point");
      end else if ((head0 & HEAD0_MASK) !== expected_records[0][63:32]) begin
        mismatch($sformatf("APB reset: LOG_HEAD0 expected 0x%08h seen 0x%08h",
                           expected_records[0][63:32], head0 & HEAD0_MASK));
      end
    end

    // pin falls
    presetn <= 1'b0;
    pin_fall_clock = clock_count + 1;
    pin_released = 1'b0;
    fork
      watch_reset(1'b0);
    join_none
    timeout_clock = request_clock + window;
    request_late = 1'b0;
    if (reset_point == POINT_CAPTURE) begin
      fork
        begin
          while (clock_count < timeout_clock) @(negedge clk);
          request_late = occ_capture_req === 1'b1;
        end
      join_none
    end
    repeat (3) @(posedge clk);
    words_at_reset = u_tester.words.size();

    // transfers in reset
    expect_error("MODE0 write in APB reset", 1'b1, REG_MODE0, mode0_value(N_MIN, 3), 1'b1);
    expect_error("ID read in APB reset", 1'b0, REG_ID, 0, 1'b1);
    expect_error("LOG_STATUS read in APB reset", 1'b0, REG_LOG_STATUS, 0, 1'b1);
    expect_error("CTRL write in APB reset", 1'b1, REG_CTRL, 32'h7, 1'b1);
    duration = ((reset_point == POINT_CAPTURE) ? 18 : 12) + $urandom_range(5, 0);
    while (clock_count + 1 - pin_fall_clock < duration) @(posedge clk);

    // pin rises, first access in the first cycle after the reset
    presetn <= 1'b1;
    pin_rise_clock = clock_count + 1;
    pin_released = 1'b1;
    repeat (2) @(posedge clk);
    foreach (first_value[i]) first_value[i] = 32'h0;
    first_value[0] = mode0_value(NCH, 1);
    first_value[1] = mode1_value(16, 8, 256, 1, 1'b0);
    first_value[2] = 32'd64;
    if (reset_point == POINT_LOG_READ) begin
      u_apb.read(REG_LOG_HEAD1, data, error);
      if (error || data !== 32'h0) begin
        mismatch($sformatf("LOG_HEAD1 in the first cycle after the APB reset: 0x%08h PSLVERR %b",
                           data, error));
      end
    end else begin
      index = run_seed % 7;
      u_apb.read(first_address[index], data, error);
      if (error || (data & first_mask[index]) !== first_value[index]) begin
        mismatch($sformatf("0x%03h in the first cycle after the APB reset: expected 0x%08h seen 0x%08h PSLVERR %b",
                           first_address[index], first_value[index], data & first_mask[index],
                           error));
      end
    end
    for (int i = 0; i < 7; i++) begin
      if (first_address[i] != REG_LOG_STATUS) begin
        expect_reg($sformatf("0x%03h after the APB reset", first_address[i]), first_address[i],
                   first_mask[i], first_value[i]);
      end
    end
    @(negedge clk);
    if (irq !== 1'b0) mismatch($sformatf("irq after the APB reset is %b", irq));
    @(posedge clk);

    // the stream ran on
    wait_quiet("stream across the APB reset");
    predict_traffic(first_capture, pattern_base);
    check_value("failing cycles of the stream across the APB reset", failing_cycles,
                64'(expected_records.size()));
    check_shifts("stream across the APB reset");
    check_words("stream across the APB reset");
    collect_records();
    latest = 0;
    foreach (record_words[i]) if (record_words[i] < words_at_reset) latest++;
    start = expected_records.size() - records_read.size();
    $display("INFO %s: %0d records logged before the reset, %0d read after it", test_name,
             start, records_read.size());
    if (start < logged_before || start > latest) begin
      mismatch($sformatf("APB reset: %0d of %0d records read, expected the last %0d to %0d",
                         records_read.size(), expected_records.size(),
                         expected_records.size() - latest,
                         expected_records.size() - logged_before));
    end else begin
      foreach (records_read[i]) begin
        if (records_read[i] !== expected_records[start+i]) begin
          mismatch($sformatf("APB reset: record %0d expected {0x%08h, 0x%08h} seen {0x%08h, 0x%08h}",
                             start + i, expected_records[start+i][63:32],
                             expected_records[start+i][31:0], records_read[i][63:32],
                             records_read[i][31:0]));
        end
      end
    end
    if (reset_point == POINT_CAPTURE) begin
      if (!request_late) mismatch("second capture completed inside its window");
      if (timeout_clock < pin_fall_clock + 3 || timeout_clock > pin_rise_clock + 2) begin
        mismatch("capture timeout outside the register reset");
      end
    end
    expect_reg("ERR after the APB reset under traffic", REG_ERR, 32'h7F, 32'h0);
    expect_reg("OVERFLOW after the APB reset under traffic", REG_OVERFLOW, 32'hFFFF_FFFF, 32'h0);
    expect_reg("STATUS pattern count after the stream", REG_STATUS, 32'hFFFF_F000,
               32'(pattern_base + 3) << 12);
    check_value("captures across the APB reset", 3, 64'(u_occ.captures - captures));
  endtask

  // CAPTURE HANDSHAKE INTERRUPTED
  // One-channel streams with two-bit indices, so the tester stops on a codeword boundary.
  task automatic capture_stream(input bit complete);
    stream_mode(N_MIN < 15 ? 15 : N_MIN, 4, 2, 1'b0);
    fill_dictionary(4);
    cw_pattern_start();
    for (int k = 0; k < 4; k++) cw_hit(k);
    cw_capture();
    if (complete) cw_end(1'b1);
  endtask

  task automatic test_capture(input bit use_reset, input int latency);
    int active;
    logic [31:0] status;
    bit error;
    bit old_busy;

    reset_all();
    u_occ.latency = latency;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    active = N_MIN < 15 ? 15 : N_MIN;
    u_chains.set_geometry(4, active);
    reg_write(REG_MODE0, mode0_value(active, 4));
    reg_write(REG_MODE1, mode1_value(1, 2, 256, 1, 1'b0));
    reg_write(REG_MODE2, 32'd64);

    if (!use_reset) begin
      // the stream ends right after the capture codeword
      capture_stream(1'b0);
      send_stream(1, 1'b0);
      wait_quiet("aborted stream");
      if (u_occ.captures != 1) mismatch($sformatf("%0d captures after the abort", u_occ.captures));
      check_shifts("aborted stream");
      check_words("aborted stream");
      expect_reg("ERR after the abort", REG_ERR, 32'h7F, ERR_ABORTED);
      expect_reg("STATUS pattern count after the abort", REG_STATUS, 32'hFFFF_F000, 32'd1 << 12);
    end else begin
      // the codec is reset while the request is up
      capture_stream(1'b1);
      expected_shifts.delete();
      for (int k = 0; k < 4; k++) expected_shifts.push_back(dictionary[k]);
      send_stream(1, 1'b1);
      while (occ_capture_req !== 1'b1) @(negedge clk);
      @(posedge clk);
      rst_n <= 1'b0;
      u_tester.abandon(1'b1);
      repeat (4) @(posedge clk);
      while (u_tester.sending) @(posedge clk);
      stream_mode(active, 4, 2, 1'b0);
      cw_pattern_start();
      for (int k = 0; k < 4; k++) cw_hit(3 - k);
      cw_capture();
      cw_end(1'b1);
      send_stream(1, 1'b0);
      rst_n <= 1'b1;
      repeat (3) @(posedge clk);
      old_busy = occ_capture_req === 1'b1 || occ_capture_ack === 1'b1;
      u_apb.read(REG_STATUS, status, error);
      if (error) mismatch("STATUS read in the first cycle after the codec reset: PSLVERR");
      if (latency >= 20 && !old_busy) mismatch("the old handshake ended inside the codec reset");
      if (old_busy && status[5:4] != 2'd3) begin
        mismatch($sformatf("STATUS sequencer state %0d while the old handshake runs", status[5:4]));
      end
      wait_quiet("stream after the reset");
      predict_unload(u_chains.pattern - 1, 0, 1'b0);
      if (u_occ.captures != 2) mismatch($sformatf("%0d captures, expected 2", u_occ.captures));
      check_shifts("stream after the reset");
      check_words("stream after the reset");
      expect_reg("ERR after the reset", REG_ERR, 32'h7F, 32'h0);
      expect_reg("STATUS pattern count after the reset", REG_STATUS, 32'hFFFF_F000, 32'd1 << 12);
    end

    // a normal stream follows
    stream_mode(active, 4, 2, 1'b0);
    cw_pattern_start();
    for (int k = 0; k < 4; k++) cw_hit((k + 1) % 4);
    cw_capture();
    cw_end(1'b1);
    send_stream(1, 1'b0);
    wait_quiet("following stream");
    predict_unload(u_chains.pattern - 1, 0, 1'b0);
    check_shifts("following stream");
    check_words("following stream");
    if (occ_capture_req !== 1'b0 || occ_capture_ack !== 1'b0) mismatch("handshake left open");
  endtask

  // TWO FAILING CHAINS
  // Chains 7 and 8 fail together and chain 2 alone; the flush carries the
  // fault-free words, so only the injected flips reach the fail log.
  task automatic test_two_chains();
    word_t slices[$];
    logic [OUTW-1:0] difference;

    reset_all();
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    reg_write(REG_MODE0, mode0_value(NCH, 8));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b1));
    stream_mode(NCH, 8, 8, 1'b1);
    fill_dictionary(4);
    cw_pattern_start();
    for (int k = 0; k < 8; k++) begin
      cw_hit(k % 4);
      slices.push_back(dictionary[k%4]);
    end
    cw_capture();
    predict_flush(slices, active_mask(build_active));
    cw_end(1'b1);
    u_chains.flips[0] = {4'd4, 18'd0, 20'(u_chains.pattern), 13'd3, 9'd7};
    u_chains.flips[1] = {4'd4, 18'd0, 20'(u_chains.pattern), 13'd3, 9'd8};
    u_chains.flips[2] = {4'd4, 18'd0, 20'(u_chains.pattern), 13'd5, 9'd2};
    u_chains.flip_count = 3;
    send_stream(16, 1'b0);
    wait_quiet("two-chain stream");
    predict_unload(u_chains.pattern - 1, 0, 1'b0);
    check_shifts("two-chain stream");
    check_words("two-chain stream");
    difference = compact(word_t'(1) << 7 | word_t'(1) << 8);
    if (M == 4) check_value("syndrome of chains 7 and 8", {alpha_power[5], alpha_power[11]},
                            64'({5'd0, difference[OUTW-1:M], 5'd0, difference[M-1:0]}));
    expected_records.push_back({1'b1, 2'd2, 9'd0, 20'd0, 1'b0, 9'd8, 9'd7, 13'd3});
    expected_records.push_back({1'b1, 2'd1, 9'd0, 20'd0, 1'b0, 9'd0, 9'd2, 13'd5});
    drain_records("two-chain stream");
    expect_reg("ERR after the two-chain stream", REG_ERR, 32'h7F, 32'h0);
  endtask

  // OPEN RESET POINTS
  // Each test below places a reset pin on an exact cycle of the interface
  // schedule, so the outcome it checks is the one the specification gives.
  function automatic void read_seed();
    if (!$value$plusargs("verilator+seed+%d", run_seed)) run_seed = 1;
  endfunction

  function automatic word_t random_word(input int active);
    word_t data;
    for (int b = 0; b < NCH; b += 32) begin
      logic [31:0] chunk;
      chunk = $urandom;
      for (int k = 0; k < 32 && b + k < NCH; k++) data[b+k] = chunk[k];
    end
    return data & active_mask(active);
  endfunction

  function automatic int sent_bits(input int total);
    return total - u_tester.stream_bits.size();
  endfunction

  // Words of the latest capture under the given unmasked chains.
  function automatic void predict_masked(input word_t unmasked);
    for (int k = 0; k < build_length; k++) begin
      longint key;
      key = longint'(u_chains.pattern - 1) * MAX_LEN + k;
      if (!u_chains.responses.exists(key)) begin
        mismatch($sformatf("no response captured for cycle %0d", k));
        return;
      end
      expected_words.push_back(compact(u_chains.responses[key] & unmasked));
    end
  endfunction

  // DICTIONARY WRITE CUT BY A CODEC RESET
  // On one channel the decoder always waits for bits, so the command of a write
  // is issued in the cycle after its last bit is sampled. Round r drops the pin
  // so that the command of the second write falls r cycles after the cycle in
  // which the pin is first sampled low; in round 3 its last bits are still in
  // the funnel when the reset takes effect.
  task automatic test_dict_write_reset();
    int entries[3];
    word_t old_words[3];
    word_t new_words[3];
    word_t seen;
    int last_bit;
    int total;
    int target;

    read_seed();
    reset_all();
    log_shifts = 1'b1;
    for (int round = 0; round < 4; round++) begin
      string where;
      where = $sformatf("round %0d", round);
      entries[0] = $urandom_range(255, 0);
      do entries[1] = $urandom_range(255, 0); while (entries[1] == entries[0]);
      do entries[2] = $urandom_range(255, 0);
      while (entries[2] == entries[0] || entries[2] == entries[1]);
      foreach (old_words[i]) begin
        old_words[i] = random_word(NCH);
        new_words[i] = ~old_words[i] & active_mask(NCH);
      end

      // old words at full rate
      reg_write(REG_MODE0, mode0_value(NCH, 3));
      reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
      stream_mode(NCH, 3, 8, 1'b0);
      foreach (entries[i]) cw_dict_write(entries[i], old_words[i]);
      cw_end(1'b0);
      send_stream(16, 1'b0);
      wait_quiet({where, ", old words"});

      // new words on one channel, cut by the reset
      reg_write(REG_MODE1, mode1_value(1, 8, 256, 1, 1'b0));
      stream_mode(NCH, 3, 8, 1'b0);
      cw_dict_write(entries[0], new_words[0]);
      cw_dict_write(entries[1], new_words[1]);
      last_bit = u_tester.stream_bits.size() - 1;
      cw_dict_write(entries[2], new_words[2]);
      cw_end(1'b0);
      total = u_tester.stream_bits.size();
      target = last_bit + 1 - round;
      send_stream(1, 1'b0);
      do @(posedge clk); while (sent_bits(total) < target);
      if (sent_bits(total) != target) begin
        mismatch($sformatf("%s: %0d bits sent when the pin fell, expected %0d", where,
                           sent_bits(total), target));
      end
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      u_tester.abandon(1'b0);
      repeat (6) @(posedge clk);
      reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
      rst_n <= 1'b1;
      while (u_tester.sending) @(posedge clk);

      // read back
      shift_log.delete();
      stream_mode(NCH, 3, 8, 1'b0);
      cw_pattern_start();
      foreach (entries[i]) cw_hit(entries[i]);
      cw_capture();
      cw_end(1'b1);
      send_stream(16, 1'b0);
      wait_quiet({where, ", read back"});
      if (shift_log.size() != 6) begin
        mismatch($sformatf("%s: %0d shifts in the read back, expected 6", where,
                           shift_log.size()));
        continue;
      end
      check_value({where, ": first write, issued long before the reset"}, 0,
                  64'(|((shift_log[0] & active_mask(NCH)) ^ new_words[0])));
      seen = shift_log[1] & active_mask(NCH);
      if (round == 0) begin
        check_value({where, ": second write, issued in the cycle the pin was sampled low"}, 0,
                    64'(|(seen ^ new_words[1])));
      end else if (round == 3) begin
        check_value({where, ": second write, bits still in the funnel"}, 0,
                    64'(|(seen ^ old_words[1])));
      end else if (seen !== old_words[1] && seen !== new_words[1]) begin
        mismatch($sformatf("%s: second write left a mix of its old and new words, 0x%0h", where,
                           seen));
      end else begin
        $display("INFO %s: %0s, write issued %0d cycles before the codec reset kept the %0s word",
                 test_name, where, 3 - round, seen === new_words[1] ? "new" : "old");
      end
      check_value({where, ": third write, never issued"}, 0,
                  64'(|((shift_log[2] & active_mask(NCH)) ^ old_words[2])));
      for (int i = 3; i < 6; i++) check_value({where, ": flush shift"}, 0, 64'(|shift_log[i]));
    end
    expect_reg("ERR after the cut writes", REG_ERR, 32'h7F, 32'h0);
  endtask

  // OVERFLOW ACROSS A REGISTER RESET
  // Every unload word of a fast flush fails, and the whole unload falls inside
  // the register reset, so the queue fills behind the stalled decoder.
  task automatic overflow_stream(input string where);
    reg_write(REG_MODE0, mode0_value(NCH, 64));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b1));
    reg_write(REG_MODE2, 32'd64);
    stream_mode(NCH, 64, 8, 1'b1);
    shift_log.delete();
    u_tester.words.delete();
    expected_shifts.delete();
    expected_words.delete();
    expected_records.delete();
    fill_dictionary(4);
    cw_pattern_start();
    for (int k = 0; k < 64; k++) cw_hit((k * 3 + 1) % 4);
    cw_capture();
    cw_end(1'b1);
    send_stream(16, 1'b0);
  endtask

  task automatic test_overflow_apb_reset();
    logic [31:0] data;
    logic [31:0] overflow;
    bit error;
    int failing;
    int next;

    reset_all();
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;

    // drops in reset
    overflow_stream("stream in reset");
    while (occ_capture_req !== 1'b1) @(posedge clk);
    presetn <= 1'b0;
    while (u_tester.words.size() < 64) @(posedge clk);
    repeat (4) @(posedge clk);
    presetn <= 1'b1;
    repeat (2) @(posedge clk);
    u_apb.read(REG_OVERFLOW, data, error);
    if (error || data !== 32'h0) begin
      mismatch($sformatf("OVERFLOW in the first cycle after the APB reset: 0x%08h PSLVERR %b",
                         data, error));
    end
    wait_quiet("stream in reset");
    predict_unload(u_chains.pattern - 1, 0, 1'b1);
    check_shifts("stream in reset");
    check_words("stream in reset");
    failing = expected_records.size();
    collect_records();
    $display("INFO %s: %0d failing words, %0d records after the APB reset", test_name, failing,
             records_read.size());
    if (records_read.size() < 32 || records_read.size() >= failing) begin
      mismatch($sformatf("%0d records after the APB reset, expected 32 to %0d", records_read.size(),
                         failing - 1));
    end
    foreach (records_read[i]) begin
      if (i < failing && records_read[i] !== expected_records[i]) begin
        mismatch($sformatf("record %0d after the APB reset: expected {0x%08h, 0x%08h} seen {0x%08h, 0x%08h}",
                           i, expected_records[i][63:32], expected_records[i][31:0],
                           records_read[i][63:32], records_read[i][31:0]));
      end
    end
    expect_reg("OVERFLOW after the stream in reset", REG_OVERFLOW, 32'hFFFF_FFFF, 32'h0);

    // drops after the reset are counted
    overflow_stream("stream after reset");
    wait_quiet("stream after reset");
    predict_unload(u_chains.pattern - 1, 1, 1'b1);
    check_shifts("stream after reset");
    check_words("stream after reset");
    failing = expected_records.size();
    collect_records();
    reg_read(REG_OVERFLOW, overflow);
    check_value("records plus OVERFLOW after the reset", 64'(failing),
                64'(records_read.size()) + 64'(overflow));
    if (overflow == 0) mismatch("no drop counted after the APB reset");
    next = 0;
    foreach (records_read[i]) begin
      while (next < failing && expected_records[next] !== records_read[i]) next++;
      if (next == failing) begin
        mismatch($sformatf("record %0d {0x%08h, 0x%08h} is not among the failing words in order", i,
                           records_read[i][63:32], records_read[i][31:0]));
        break;
      end
      next++;
    end
    expect_reg("ERR after the overflow streams", REG_ERR, 32'h7F, 32'h0);
  endtask

  // ENTRIES THAT NEED NO SHIFT UNDER A LEFTOVER HANDSHAKE
  // A pattern start and 30 mask selects pop while the handshake from before the
  // reset runs, so the whole stream is sampled before it completes. Without
  // those pops the decoder would stop after six commands and the funnel would
  // hold the tester back.
  task automatic test_resume_pops();
    int active;
    int observed;
    int total;
    int polls;
    logic [31:0] status;

    reset_all();
    u_occ.latency = 60;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    active = NCH;
    reg_write(REG_MODE0, mode0_value(active, 4));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
    reg_write(REG_MODE2, 32'd200);

    // stream cut by the codec reset with its request up
    stream_mode(active, 4, 8, 1'b0);
    fill_dictionary(4);
    cw_pattern_start();
    for (int k = 0; k < 4; k++) cw_hit(k);
    cw_capture();
    cw_end(1'b1);
    send_stream(16, 1'b1);
    while (occ_capture_req !== 1'b1) @(posedge clk);
    rst_n <= 1'b0;
    u_tester.abandon(1'b0);
    while (u_tester.sending) @(posedge clk);
    repeat (8) @(posedge clk);

    // stream U of pops, then its pattern
    stream_mode(active, 4, 8, 1'b0);
    expected_shifts.delete();
    expected_words.delete();
    cw_pattern_start();
    for (int i = 0; i < 29; i++) begin
      if ($urandom_range(1, 0) == 1) cw_mask(0, 0);
      else cw_mask(2, $urandom_range(active - 1, 0));
    end
    observed = $urandom_range(active - 1, 0);
    cw_mask(2, observed);
    for (int k = 0; k < 4; k++) cw_hit((k + 2) % 4);
    cw_capture();
    cw_end(1'b1);
    total = u_tester.stream_bits.size();
    send_stream(16, 1'b0);
    rst_n <= 1'b1;
    shift_log.delete();
    u_tester.words.delete();
    repeat (3) @(posedge clk);
    if (occ_capture_req !== 1'b1 && occ_capture_ack !== 1'b1) begin
      mismatch("the handshake left from the codec reset ended inside it");
    end

    polls = 0;
    while (occ_capture_req === 1'b1 || occ_capture_ack === 1'b1) begin
      if (polls == 8) begin
        reg_read(REG_STATUS, status);
        check_value("STATUS sequencer state under the leftover handshake", 3, 64'(status[5:4]));
      end else begin
        @(posedge clk);
      end
      polls++;
      if (shift_log.size() != 0) begin
        mismatch("shift made while the handshake left from the reset runs");
        break;
      end
    end
    check_value("stream bits left when the leftover handshake completed", 0,
                64'(u_tester.stream_bits.size()));
    $display("INFO %s: %0d stream bits sampled under the leftover handshake", test_name, total);

    wait_quiet("stream U");
    predict_masked(one_chain(observed) & active_mask(active));
    check_shifts("stream U");
    check_words("stream U");
    check_value("captures", 2, 64'(u_occ.captures));
    expect_reg("ERR after stream U", REG_ERR, 32'h7F, 32'h0);
  endtask

  // HANDSHAKE AND THE TWO RESETS
  // A clock controller that never answers keeps the request up. Each reset
  // alone leaves it up, and both together drop it three clocks after the pin
  // that completes the overlap is sampled low.
  bit request_watch;
  bit request_expected;

  task automatic watch_request();
    while (request_watch) begin
      @(negedge clk);
      if (request_watch && occ_capture_req !== request_expected) begin
        mismatch($sformatf("occ_capture_req %b in cycle %0d, expected %b", occ_capture_req,
                           clock_count, request_expected));
      end
    end
  endtask

  task automatic test_handshake_reset();
    int active;
    int stagger;
    bit codec_first;
    logic [31:0] status;

    read_seed();
    codec_first = (run_seed % 2) == 1;
    stagger = $urandom_range(5, 0);
    reset_all();
    u_occ.latency = 5000;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    active = N_MIN < 15 ? 15 : N_MIN;
    reg_write(REG_MODE0, mode0_value(active, 4));
    reg_write(REG_MODE1, mode1_value(1, 2, 256, 1, 1'b0));
    reg_write(REG_MODE2, 32'd64);
    capture_stream(1'b1);
    send_stream(1, 1'b1);
    while (occ_capture_req !== 1'b1) @(posedge clk);
    request_expected = 1'b1;
    request_watch = 1'b1;
    fork
      watch_request();
    join_none

    // codec reset alone
    rst_n <= 1'b0;
    u_tester.hold_enable = 1'b0;
    u_tester.abandon(1'b0);
    repeat (12) @(posedge clk);
    rst_n <= 1'b1;
    while (u_tester.sending) @(posedge clk);
    repeat (8) @(posedge clk);
    reg_read(REG_STATUS, status);
    check_value("STATUS sequencer state after the codec reset alone", 3, 64'(status[5:4]));

    // register reset alone
    presetn <= 1'b0;
    repeat (12) @(posedge clk);
    presetn <= 1'b1;
    repeat (8) @(posedge clk);
    reg_read(REG_STATUS, status);
    check_value("STATUS sequencer state after the APB reset alone", 3, 64'(status[5:4]));

    // both, overlapping after a stagger
    $display("INFO %s: %0s falls first, the other pin %0d clocks later", test_name,
             codec_first ? "rst_n" : "presetn", stagger);
    if (codec_first) rst_n <= 1'b0;
    else presetn <= 1'b0;
    repeat (stagger) @(posedge clk);
    rst_n   <= 1'b0;
    presetn <= 1'b0;
    repeat (3) @(posedge clk);
    request_expected = 1'b0;
    repeat (8) @(posedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;
    repeat (12) @(posedge clk);
    request_watch = 1'b0;
    if (occ_capture_ack !== 1'b0) mismatch("occ_capture_ack high after both resets");
    reg_read(REG_STATUS, status);
    check_value("STATUS sequencer state after both resets", 0, 64'(status[5:4]));

    // a normal stream follows
    u_occ.latency = 0;
    reg_write(REG_MODE0, mode0_value(active, 4));
    reg_write(REG_MODE1, mode1_value(1, 2, 256, 1, 1'b0));
    shift_log.delete();
    u_tester.words.delete();
    expected_shifts.delete();
    expected_words.delete();
    capture_stream(1'b1);
    send_stream(1, 1'b0);
    wait_quiet("stream after both resets");
    predict_unload(u_chains.pattern - 1, 0, 1'b0);
    check_shifts("stream after both resets");
    check_words("stream after both resets");
    check_value("captures", 1, 64'(u_occ.captures));
    if (occ_capture_req !== 1'b0 || occ_capture_ack !== 1'b0) mismatch("handshake left open");
  endtask

  // LOG_HEAD0 ARMING ACROSS A REGISTER RESET
  task automatic test_log_arm_reset();
    logic [31:0] data;
    int count;

    reset_all();
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    run_diag_stream("stream before the reset", 0, 1'b1);
    if (expected_records.size() == 0) mismatch("stream before the reset predicts no record");
    else expect_reg("LOG_HEAD0 before the reset", REG_LOG_HEAD0, HEAD0_MASK,
                    expected_records[0][63:32]);
    expected_records.delete();
    presetn <= 1'b0;
    repeat (8) @(posedge clk);
    presetn <= 1'b1;
    repeat (3) @(posedge clk);
    expect_reg("LOG_STATUS after the APB reset", REG_LOG_STATUS, 32'h17F, 32'h0);

    // records arrive after the reset
    run_diag_stream("stream after the reset", 1, 1'b1);
    count = expected_records.size();
    if (count == 0) mismatch("stream after the reset predicts no record");
    expect_reg("LOG_STATUS after the second stream", REG_LOG_STATUS, 32'h17F, 32'(count));
    reg_read(REG_LOG_HEAD1, data);
    check_value("LOG_HEAD1 armed only before the reset", 0, 64'(data));
    expect_reg("LOG_STATUS after that LOG_HEAD1", REG_LOG_STATUS, 32'h17F, 32'(count));
    drain_records("stream after the reset");
  endtask

  // MODES CAPTURED AROUND A REGISTER RESET
  // The seed picks the open cycle: the last cycle before the reset, its first
  // cycle, a later cycle in it, or the first cycle after it. Every mode field
  // differs between the written and the reset values.
  task automatic test_mode_apb_reset();
    localparam int RESET_LENGTH = 12;
    int choice;
    int open_offset;
    int active;
    int channels;
    int window;
    int rise;
    int gap;
    bit written;
    word_t slices[$];

    read_seed();
    choice = run_seed % 4;
    reset_all();
    u_occ.latency = 0;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;

    // dictionary under the reset modes
    stream_mode(NCH, 1, 8, 1'b0);
    fill_dictionary(8);
    cw_end(1'b0);
    send_stream(16, 1'b0);
    wait_quiet("dictionary stream");

    active = (M == 4) ? 9 : 100;
    reg_write(REG_MODE0, mode0_value(active, 5));
    reg_write(REG_MODE1, mode1_value(4, 3, 200, 2, 1'b1));
    reg_write(REG_MODE2, 32'd100);

    case (choice)
      0: open_offset = 2;
      1: open_offset = 3;
      2: open_offset = 3 + $urandom_range(RESET_LENGTH - 1, 1);
      default: open_offset = RESET_LENGTH + 3;
    endcase
    written = open_offset < 3;
    $display("INFO %s: stream opens %0d cycles after the pin falls, %0s values", test_name,
             open_offset, written ? "written" : "reset");

    shift_log.delete();
    u_tester.words.delete();
    expected_shifts.delete();
    expected_words.delete();
    if (written) begin
      stream_mode(active, 5, 3, 1'b1);
      cw_pattern_start();
      for (int k = 0; k < 5; k++) begin
        int entry;
        entry = $urandom_range(7, 0);
        cw_hit(entry);
        slices.push_back(dictionary[entry] & active_mask(active));
      end
      cw_capture();
      predict_flush(slices, active_mask(active));
      cw_end(1'b1);
      foreach (expected_shifts[i]) expected_shifts[i] &= active_mask(active);
      channels = 4;
      window = 100;
    end else begin
      stream_mode(NCH, 1, 8, 1'b0);
      cw_pattern_start();
      cw_hit($urandom_range(7, 0));
      cw_capture();
      cw_end(1'b1);
      channels = 16;
      window = 64;
    end

    rise = -1;
    gap = -1;
    fork
      begin
        while (occ_capture_req !== 1'b1) @(negedge clk);
        rise = int'(clock_count);
        do @(negedge clk); while (chain_shift_en !== 1'b1);
        gap = int'(clock_count) - rise;
      end
    join_none

    // pin falls in cycle 0
    for (int c = 0; c <= RESET_LENGTH + 3; c++) begin
      if (c == 0) presetn <= 1'b0;
      if (c == RESET_LENGTH) presetn <= 1'b1;
      if (c == open_offset) send_stream(channels, 1'b0);
      @(posedge clk);
    end

    wait_quiet("stream around the APB reset");
    predict_unload(u_chains.pattern - 1, 0, 1'b0);
    check_shifts("stream around the APB reset");
    check_words("stream around the APB reset");
    check_value("cycles from occ_capture_req to the first unload shift", 64'(window + 1), 64'(gap));
    expect_reg("ERR after the stream", REG_ERR, 32'h7F, 32'h0);
    expect_reg("LOG_STATUS after the stream", REG_LOG_STATUS, 32'h17F, 32'h0);
  endtask

  // CAPTURE AT THE EDGE OF A CODEC RESET
  // At cadence 4 the capture begins four cycles after the third shift is on
  // the pins. Round 0 makes that the last cycle before the reset, so the
  // request rises in its first cycle. Round 1 drops the pin one cycle earlier,
  // so the capture would begin in reset and no request is raised.
  task automatic test_capture_edge(input int latency);
    int active;
    int captures;
    int first_request;
    logic [31:0] status;
    bit error;

    reset_all();
    u_occ.latency = latency;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    active = NCH;
    reg_write(REG_MODE0, mode0_value(active, 4));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 4, 1'b0));
    reg_write(REG_MODE2, 32'd64);
    stream_mode(active, 4, 8, 1'b0);
    fill_dictionary(4);
    cw_end(1'b0);
    send_stream(16, 1'b0);
    wait_quiet("dictionary stream");

    for (int round = 0; round < 2; round++) begin
      string where;
      where = $sformatf("round %0d", round);
      captures = u_occ.captures;
      shift_log.delete();
      stream_mode(active, 4, 8, 1'b0);
      cw_pattern_start();
      for (int k = 0; k < 4; k++) cw_hit(k);
      cw_capture();
      cw_end(1'b1);
      send_stream(16, 1'b1);
      while (shift_log.size() < 3) @(posedge clk);
      repeat (1 - round) @(posedge clk);
      rst_n <= 1'b0;
      first_request = -1;
      for (int c = 0; c < 12; c++) begin
        @(negedge clk);
        if (occ_capture_req === 1'b1 && first_request < 0) first_request = c;
        if (c == 3) u_tester.abandon(1'b0);
      end
      check_value({where, ": first cycle of occ_capture_req after the pin falls"},
                  round == 0 ? 3 : 64'hFFFF_FFFF_FFFF_FFFF, 64'(first_request));
      while (u_tester.sending) @(posedge clk);

      // the next stream opens as the reset ends
      shift_log.delete();
      u_tester.words.delete();
      expected_shifts.delete();
      expected_words.delete();
      stream_mode(active, 4, 8, 1'b0);
      cw_pattern_start();
      for (int k = 0; k < 4; k++) cw_hit((k + round + 1) % 4);
      cw_capture();
      cw_end(1'b1);
      send_stream(16, 1'b0);
      @(posedge clk);
      rst_n <= 1'b1;
      repeat (3) @(posedge clk);
      if (round == 0 && latency >= 20) begin
        if (occ_capture_req !== 1'b1 && occ_capture_ack !== 1'b1) begin
          mismatch({where, ": handshake over inside the reset"});
        end
        u_apb.read(REG_STATUS, status, error);
        if (error) mismatch({where, ": STATUS read after the codec reset: PSLVERR"});
        check_value({where, ": STATUS sequencer state under the leftover handshake"}, 3,
                    64'(status[5:4]));
      end
      wait_quiet({where, ", stream after the reset"});
      predict_unload(u_chains.pattern - 1, 0, 1'b0);
      check_shifts({where, ", stream after the reset"});
      check_words({where, ", stream after the reset"});
      check_value({where, ": captures"}, round == 0 ? 2 : 1, 64'(u_occ.captures - captures));
      expect_reg({where, ": ERR"}, REG_ERR, 32'h7F, 32'h0);
    end
  endtask

  // RESET SWEEPS
  // Each sweep counts cycles from the open cycle of the stream it cuts. The
  // stream is started just after a rising edge, so that cycle is cycle 0, and a
  // pin set in the middle of cycle t is first sampled by the edge that ends it.
  int item_sizes[$];
  int item_cycles[$];
  bit sample_plan[$];

  function automatic string after_t(input int offset);
    return $sformatf("%s%0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  function automatic void push_item(input int size);
    item_sizes.push_back(size);
  endfunction

  function automatic void push_dict_write_items(input int active);
    push_item(15);
    for (int left = active; left > 0; left -= 16) push_item(left > 16 ? 16 : left);
  endfunction

  // Funnel occupancy by the sampling and decode rules, for a stream whose items
  // issue no credited command.
  function automatic void predict_funnel(input int channels, input int total_bits);
    int occupancy;
    int remaining;
    int next;
    occupancy = 0;
    remaining = total_bits;
    next = 0;
    item_cycles.delete();
    sample_plan.delete();
    sample_plan.push_back(1'b0);
    for (int cycle = 1; next < item_sizes.size() || remaining > 0; cycle++) begin
      bit sample;
      int consumed;
      sample = remaining > 0 && occupancy + channels <= 64;
      consumed = 0;
      if (next < item_sizes.size() && occupancy >= item_sizes[next]) begin
        consumed = item_sizes[next];
        item_cycles.push_back(cycle);
        next++;
      end
      sample_plan.push_back(sample);
      if (sample) begin
        occupancy += channels;
        remaining -= channels;
      end
      occupancy -= consumed;
      if (cycle > 100000) begin
        mismatch("funnel prediction does not finish");
        return;
      end
    end
  endfunction

  // DICTIONARY WRITE SWEEP
  // The pin is placed so that the command of the second write is issued from
  // three cycles before to five cycles after the cycle t that first samples it
  // low. Every write is judged by its own command cycle: up to t it is kept,
  // at t + 1 and t + 2 it may be kept or lost, and later it is lost.
  task automatic test_dict_write_reset_sweep();
    int channel_counts[3] = '{1, 4, 16};
    int entries[3];
    word_t old_words[3];
    word_t new_words[3];
    int issue[3];
    int last_chunk[3];
    int pin;
    int total;
    int previous;
    int kept_late;
    int lost_late;

    reset_all();
    log_shifts = 1'b1;
    kept_late = 0;
    lost_late = 0;
    foreach (channel_counts[c]) begin
      for (int offset = -3; offset <= 5; offset++) begin
        string where;
        int channels;
        channels = channel_counts[c];
        where = $sformatf("%0d channels, second command at t%s", channels, after_t(offset));
        entries[0] = $urandom_range(255, 0);
        do entries[1] = $urandom_range(255, 0); while (entries[1] == entries[0]);
        do entries[2] = $urandom_range(255, 0);
        while (entries[2] == entries[0] || entries[2] == entries[1]);
        foreach (old_words[i]) begin
          old_words[i] = random_word(NCH);
          new_words[i] = ~old_words[i] & active_mask(NCH);
        end

        // old words at full rate
        reg_write(REG_MODE0, mode0_value(NCH, 3));
        reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
        stream_mode(NCH, 3, 8, 1'b0);
        foreach (entries[i]) cw_dict_write(entries[i], old_words[i]);
        cw_end(1'b0);
        send_stream(16, 1'b0);
        wait_quiet({where, ", old words"});

        // new words, cut by the reset
        reg_write(REG_MODE1, mode1_value(channels, 8, 256, 1, 1'b0));
        stream_mode(NCH, 3, 8, 1'b0);
        item_sizes.delete();
        foreach (entries[i]) begin
          cw_dict_write(entries[i], new_words[i]);
          push_dict_write_items(NCH);
          last_chunk[i] = item_sizes.size() - 1;
        end
        cw_end(1'b0);
        push_item(7);
        total = u_tester.stream_bits.size();
        predict_funnel(channels, total);
        if (item_cycles.size() != item_sizes.size()) continue;
        foreach (issue[i]) issue[i] = item_cycles[last_chunk[i]];
        pin = issue[1] - offset;

        @(posedge clk);
        send_stream(channels, 1'b0);
        previous = u_tester.samples;
        for (int cycle = 0; cycle <= pin + 2; cycle++) begin
          bit expected_sample;
          @(negedge clk);
          if (cycle == pin) rst_n <= 1'b0;
          @(posedge clk);
          expected_sample = cycle < sample_plan.size() ? sample_plan[cycle] : 1'b0;
          if ((u_tester.samples != previous) != expected_sample) begin
            mismatch($sformatf("%s: tester sample in cycle %0d is %0d, expected %0d", where, cycle,
                               u_tester.samples != previous, expected_sample));
          end
          previous = u_tester.samples;
        end
        u_tester.abandon(1'b0);
        repeat (6) @(posedge clk);
        reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
        rst_n <= 1'b1;
        while (u_tester.sending) @(posedge clk);

        // read back
        shift_log.delete();
        stream_mode(NCH, 3, 8, 1'b0);
        cw_pattern_start();
        foreach (entries[i]) cw_hit(entries[i]);
        cw_capture();
        cw_end(1'b1);
        send_stream(16, 1'b0);
        wait_quiet({where, ", read back"});
        if (shift_log.size() != 6) begin
          mismatch($sformatf("%s: %0d shifts in the read back, expected 6", where,
                             shift_log.size()));
          continue;
        end
        foreach (entries[i]) begin
          word_t seen;
          int relative;
          relative = issue[i] - pin;
          seen = shift_log[i] & active_mask(NCH);
          if (relative <= 0 && seen !== new_words[i]) begin
            mismatch($sformatf("%s: write %0d issued at t%s lost, entry holds 0x%0h", where, i,
                               after_t(relative), seen));
          end else if (relative >= 3 && seen !== old_words[i]) begin
            mismatch($sformatf("%s: write %0d issued at t%s applied in reset, entry holds 0x%0h",
                               where, i, after_t(relative), seen));
          end else if (seen !== old_words[i] && seen !== new_words[i]) begin
            mismatch($sformatf("%s: write %0d issued at t%s left a mix of its words, 0x%0h",
                               where, i, after_t(relative), seen));
          end else if (relative > 0 && relative < 3) begin
            if (seen === new_words[i]) kept_late++;
            else lost_late++;
            $display("INFO %s: %0s, write %0d issued at t%s kept the %0s word", test_name, where,
                     i, after_t(relative), seen === new_words[i] ? "new" : "old");
          end
        end
        for (int i = 3; i < 6; i++) check_value({where, ": flush shift"}, 0, 64'(|shift_log[i]));
      end
    end
    $display("INFO %s: writes issued at t+1 or t+2: %0d kept, %0d lost", test_name, kept_late,
             lost_late);
    expect_reg("ERR after the cut writes", REG_ERR, 32'h7F, 32'h0);
  endtask

  // CAPTURE EDGE SWEEP
  // The schedule of the stream gives the cycle a in which the capture begins,
  // one cycle before occ_capture_req rises. A run without reset at each
  // latency must follow it on every shift, request and word. The pin is then
  // placed so that a falls from three cycles before to three cycles after the
  // last cycle before the reset, at cadences 1, 2, 4 and 8 and with a fast and
  // a slow controller.
  task automatic edge_stream(input int first_hit);
    stream_mode(NCH, 4, 8, 1'b0);
    cw_pattern_start();
    for (int k = 0; k < 4; k++) cw_hit((k + first_hit) % 4);
    cw_capture();
    cw_end(1'b1);
  endtask

  task automatic test_capture_edge_sweep();
    int cadences[4] = '{1, 2, 4, 8};
    int latencies[2] = '{0, 20};
    int begin_cycle;
    int pin;
    int captures;
    int first_request;
    int cut_seen[$];
    int load_shifts[$];
    int kept_shifts[$];
    int full_shifts[$];
    int full_words[$];
    int requests[$];
    word_t cut_shifts[$];
    logic [31:0] status;
    bit error;

    reset_all();
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    reg_write(REG_MODE0, mode0_value(NCH, 4));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
    reg_write(REG_MODE2, 32'd64);
    stream_mode(NCH, 4, 8, 1'b0);
    fill_dictionary(4);
    cw_end(1'b0);
    send_stream(16, 1'b0);
    wait_quiet("dictionary stream");

    foreach (cadences[c]) begin
      string base;
      base = $sformatf("cadence %0d", cadences[c]);
      reg_write(REG_MODE1, mode1_value(16, 8, 256, cadences[c], 1'b0));

      // specified schedule
      edge_stream(0);
      predict_schedule(16, cadences[c], 64);
      if (plan_begins.size() != 1 || plan_shifts.size() != 8 || plan_words.size() != 4) begin
        mismatch($sformatf("%s: schedule has %0d captures, %0d shifts and %0d words", base,
                           plan_begins.size(), plan_shifts.size(), plan_words.size()));
        continue;
      end
      begin_cycle = plan_begins[0];
      full_shifts = plan_shifts;
      full_words = plan_words;
      load_shifts = plan_shifts[0:3];
      $display("INFO %s: %s, shifts in cycles %s, capture begins in cycle %0d, words in cycles %s",
               test_name, base, cycle_list(full_shifts), begin_cycle, cycle_list(full_words));

      foreach (latencies[l]) begin
        string plain;
        plain = $sformatf("%s, latency %0d, run without reset", base, latencies[l]);
        u_occ.latency = latencies[l];

        // run without reset
        shift_log.delete();
        u_tester.words.delete();
        expected_shifts.delete();
        expected_words.delete();
        edge_stream(l + 1);
        @(posedge clk);
        send_stream(16, 1'b0);
        schedule_watch = 1'b1;
        fork
          watch_schedule();
        join_none
        repeat (full_words[3] + 8) @(posedge clk);
        schedule_watch = 1'b0;
        wait_quiet(plain);
        check_cycles(plain, "shift", full_shifts, seen_shifts);
        check_cycles(plain, "output word", full_words, seen_words);
        requests.delete();
        requests.push_back(begin_cycle + 1);
        check_cycles(plain, "rise of occ_capture_req", requests, seen_requests);
        predict_unload(u_chains.pattern - 1, 0, 1'b0);
        check_shifts(plain);
        check_words(plain);
        expect_reg({plain, ": ERR"}, REG_ERR, 32'h7F, 32'h0);

        for (int late = -3; late <= 3; late++) begin
          string where;
          where = $sformatf("%s, latency %0d, capture at t%s", base, latencies[l],
                            after_t(late + 2));
          pin = begin_cycle - 2 - late;
          captures = u_occ.captures;

          // stream cut by the codec reset
          shift_log.delete();
          expected_shifts.delete();
          edge_stream(late + 4);
          cut_shifts = expected_shifts;
          cut_seen.delete();
          first_request = -1;
          @(posedge clk);
          send_stream(16, 1'b1);
          for (int cycle = 0; cycle <= pin + 12; cycle++) begin
            @(negedge clk);
            if (cycle == pin) rst_n <= 1'b0;
            if (cycle == pin + 3) u_tester.abandon(1'b0);
            if (chain_shift_en === 1'b1) cut_seen.push_back(cycle);
            if (occ_capture_req === 1'b1 && first_request < 0) first_request = cycle;
            @(posedge clk);
          end
          check_value({where, ": cycle in which occ_capture_req rises"},
                      late <= 0 ? 64'(begin_cycle + 1) : 64'hFFFF_FFFF_FFFF_FFFF,
                      64'(first_request));
          expected_shifts.delete();
          kept_shifts.delete();
          foreach (load_shifts[k]) begin
            if (load_shifts[k] <= pin + 2) begin
              expected_shifts.push_back(cut_shifts[k]);
              kept_shifts.push_back(load_shifts[k]);
            end
          end
          check_shifts({where, ", stream cut by the reset"});
          check_cycles(where, "load shift", kept_shifts, cut_seen);
          while (u_tester.sending) @(posedge clk);

          // the next stream opens as the reset ends
          shift_log.delete();
          u_tester.words.delete();
          expected_shifts.delete();
          expected_words.delete();
          edge_stream(late + 5);
          send_stream(16, 1'b0);
          @(posedge clk);
          rst_n <= 1'b1;
          repeat (3) @(posedge clk);
          if (late <= 0 && latencies[l] >= 20) begin
            if (occ_capture_req !== 1'b1 && occ_capture_ack !== 1'b1) begin
              mismatch({where, ": handshake over inside the reset"});
            end
            u_apb.read(REG_STATUS, status, error);
            if (error) mismatch({where, ": STATUS read after the codec reset: PSLVERR"});
            check_value({where, ": STATUS sequencer state under the leftover handshake"}, 3,
                        64'(status[5:4]));
          end
          wait_quiet({where, ", stream after the reset"});
          predict_unload(u_chains.pattern - 1, 0, 1'b0);
          check_shifts({where, ", stream after the reset"});
          check_words({where, ", stream after the reset"});
          check_value({where, ": captures"}, late <= 0 ? 2 : 1, 64'(u_occ.captures - captures));
          expect_reg({where, ": ERR"}, REG_ERR, 32'h7F, 32'h0);
        end
      end
    end
  endtask

  // MODE CAPTURE SWEEP
  // The pin falls in cycle 0 and rises in cycle 12, so cycle 2 is the last
  // cycle before the register reset and cycle 15 the first one after it. The
  // stream opens in every cycle from -1 to 5 and from 12 to 18.
  int mode_request;
  int mode_gap;

  task automatic watch_mode_gap();
    while (occ_capture_req !== 1'b1) @(negedge clk);
    mode_request = int'(clock_count);
    do @(negedge clk); while (chain_shift_en !== 1'b1);
    mode_gap = int'(clock_count) - mode_request;
  endtask

  task automatic test_mode_apb_reset_sweep();
    localparam int RESET_LENGTH = 12;
    int opens[$];
    int active;
    int channels;
    int window;
    bit written;
    word_t slices[$];

    reset_all();
    u_occ.latency = 0;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;

    // dictionary under the reset modes
    stream_mode(NCH, 1, 8, 1'b0);
    fill_dictionary(8);
    cw_end(1'b0);
    send_stream(16, 1'b0);
    wait_quiet("dictionary stream");

    for (int c = -1; c <= 5; c++) opens.push_back(c);
    for (int c = RESET_LENGTH; c <= RESET_LENGTH + 6; c++) opens.push_back(c);
    active = (M == 4) ? 9 : 100;
    foreach (opens[i]) begin
      string where;
      where = $sformatf("stream opens in cycle %0d", opens[i]);
      written = opens[i] <= 2;
      reg_write(REG_MODE0, mode0_value(active, 5));
      reg_write(REG_MODE1, mode1_value(4, 3, 200, 2, 1'b1));
      reg_write(REG_MODE2, 32'd100);

      shift_log.delete();
      u_tester.words.delete();
      expected_shifts.delete();
      expected_words.delete();
      slices.delete();
      flush_words.delete();
      if (written) begin
        stream_mode(active, 5, 3, 1'b1);
        cw_pattern_start();
        for (int k = 0; k < 5; k++) begin
          int entry;
          entry = $urandom_range(7, 0);
          cw_hit(entry);
          slices.push_back(dictionary[entry] & active_mask(active));
        end
        cw_capture();
        predict_flush(slices, active_mask(active));
        cw_end(1'b1);
        foreach (expected_shifts[k]) expected_shifts[k] &= active_mask(active);
        channels = 4;
        window = 100;
      end else begin
        stream_mode(NCH, 1, 8, 1'b0);
        cw_pattern_start();
        cw_hit($urandom_range(7, 0));
        cw_capture();
        cw_end(1'b1);
        channels = 16;
        window = 64;
      end

      mode_request = -1;
      mode_gap = -1;
      fork
        watch_mode_gap();
      join_none

      @(posedge clk);
      if (opens[i] < 0) send_stream(channels, 1'b0);
      @(posedge clk);
      for (int cycle = 0; cycle <= RESET_LENGTH + 6; cycle++) begin
        if (cycle == opens[i]) send_stream(channels, 1'b0);
        @(negedge clk);
        if (cycle == 0) presetn <= 1'b0;
        if (cycle == RESET_LENGTH) presetn <= 1'b1;
        @(posedge clk);
      end

      wait_quiet({where, ", stream"});
      predict_unload(u_chains.pattern - 1, 0, 1'b0);
      check_shifts(where);
      check_words(where);
      check_value({where, ": cycles from occ_capture_req to the first unload shift"},
                  64'(window + 1), 64'(mode_gap));
      expect_reg({where, ": ERR"}, REG_ERR, 32'h7F, 32'h0);
      expect_reg({where, ": LOG_STATUS"}, REG_LOG_STATUS, 32'h17F, 32'h0);
    end
  endtask

  // HANDSHAKE RESET SWEEP
  // The first pin falls in cycle 0 and the second after a stagger of 0 to 5
  // cycles, so t is the stagger. The request must stay up through t + 2 and be
  // low from t + 3, with either pin first.
  task automatic test_handshake_reset_sweep();
    int active;
    logic [31:0] status;

    reset_all();
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    active = N_MIN < 15 ? 15 : N_MIN;
    for (int order = 0; order < 2; order++) begin
      for (int stagger = 0; stagger <= 5; stagger++) begin
        string where;
        bit request_seen;
        where = $sformatf("%0s first, stagger %0d", order == 0 ? "rst_n" : "presetn", stagger);
        u_occ.latency = 5000;
        reg_write(REG_MODE0, mode0_value(active, 4));
        reg_write(REG_MODE1, mode1_value(16, 2, 256, 1, 1'b0));
        reg_write(REG_MODE2, 32'd64);
        capture_stream(1'b1);
        send_stream(16, 1'b1);
        request_seen = 1'b0;
        for (int cycle = 0; cycle < 2000 && !request_seen; cycle++) begin
          @(posedge clk);
          request_seen = occ_capture_req === 1'b1;
        end
        if (!request_seen) begin
          mismatch({where, ": occ_capture_req never rose"});
          continue;
        end
        repeat (2) @(posedge clk);

        for (int cycle = 0; cycle <= stagger + 12; cycle++) begin
          bit expected;
          @(negedge clk);
          if (cycle == 0 && order == 0) rst_n <= 1'b0;
          if (cycle == 0 && order == 1) presetn <= 1'b0;
          if (cycle == stagger) begin
            rst_n   <= 1'b0;
            presetn <= 1'b0;
          end
          if (cycle == stagger + 8) begin
            rst_n   <= 1'b1;
            presetn <= 1'b1;
          end
          if (cycle == 3) begin
            u_tester.hold_enable = 1'b0;
            u_tester.abandon(1'b0);
          end
          expected = cycle < stagger + 3;
          if (occ_capture_req !== expected) begin
            mismatch($sformatf("%s: occ_capture_req %b in cycle t%s, expected %b", where,
                               occ_capture_req, after_t(cycle - stagger), expected));
          end
          @(posedge clk);
        end
        while (u_tester.sending) @(posedge clk);
        repeat (8) @(posedge clk);
        if (occ_capture_req !== 1'b0 || occ_capture_ack !== 1'b0) begin
          mismatch({where, ": handshake still open after both resets"});
        end
        reg_read(REG_STATUS, status);
        check_value({where, ": STATUS sequencer state after both resets"}, 0, 64'(status[5:4]));
      end
    end

    // a normal stream follows
    u_occ.latency = 0;
    reg_write(REG_MODE0, mode0_value(active, 4));
    reg_write(REG_MODE1, mode1_value(16, 2, 256, 1, 1'b0));
    shift_log.delete();
    u_tester.words.delete();
    expected_shifts.delete();
    expected_words.delete();
    capture_stream(1'b1);
    send_stream(16, 1'b0);
    wait_quiet("stream after the sweep");
    predict_unload(u_chains.pattern - 1, 0, 1'b0);
    check_shifts("stream after the sweep");
    check_words("stream after the sweep");
    check_value("captures", 1, 64'(u_occ.captures));
    if (occ_capture_req !== 1'b0 || occ_capture_ack !== 1'b0) mismatch("handshake left open");
  endtask

  // OVERFLOW SWEEP ACROSS A REGISTER RESET
  // A fill stream sets the order error and leaves the log full, the decoder
  // holding a record and the syndrome queue full, and nothing leaves the
  // queue until the register reset is over. A probe stream then carries one
  // failing word, pushed in cycle p of its schedule. The pin falls so that p
  // runs from t - 4 to t + 4, or rises so that p runs from u - 3 to u + 6,
  // where t and u are the cycles that first sample the pin low and high.
  // Up to u + 3 the push is dropped, and it is counted from u + 2. Later it
  // can be logged or dropped, so only the sum of the two is checked there,
  // because the interface gives no cycle in which the decoder takes its first
  // syndrome after the reset.
  localparam int FILL_LENGTH = 120;
  localparam int PROBE_LENGTH = 4;
  localparam int PROBE_CYCLE = 2;
  localparam int PROBE_WINDOW = 32;
  localparam int PULSE = 12;  // cycles from the fall of presetn to its rise

  logic [31:0] timed_data[int];  // by the cycle of the access phase
  bit timed_error[int];

  // Back-to-back reads from the start of cycle 0, the first access phase in
  // cycle first.
  task automatic timed_reads(input int first, input logic [11:0] addresses[4]);
    repeat (first - 1) @(posedge clk);
    foreach (addresses[i]) begin
      logic [31:0] data;
      bit error;
      u_apb.read(addresses[i], data, error);
      timed_data[first+2*i] = data;
      timed_error[first+2*i] = error;
    end
  endtask

  function automatic void check_timed(input string where, input string name, input int cycle,
                                      input bit error, input logic [31:0] expected);
    if (!timed_error.exists(cycle)) begin
      mismatch($sformatf("%s: no %s read in cycle %0d", where, name, cycle));
    end else if (timed_error[cycle] !== error || timed_data[cycle] !== expected) begin
      mismatch($sformatf("%s: %s read in cycle %0d gave 0x%08h PSLVERR %b, expected 0x%08h PSLVERR %b",
                         where, name, cycle, timed_data[cycle], timed_error[cycle], expected, error));
    end
  endfunction

  // Waits until the stream is closed and the sequencer idle, with the
  // diagnosis decoder left as it is.
  task automatic wait_stream_done(input string where);
    logic [31:0] status;
    int polls;
    wait_sent();
    polls = 0;
    do begin
      repeat (4) @(posedge clk);
      reg_read(REG_STATUS, status);
      polls++;
    end while ((status[0] || status[5:4] != 2'd0) && polls < 20000);
    if (polls >= 20000) mismatch($sformatf("%s: stream never ended, STATUS 0x%08h", where, status));
    repeat (8) @(posedge clk);
  endtask

  task automatic test_overflow_apb_reset_sweep();
    logic [63:0] fill_records[$];
    logic [63:0] probe_record;
    logic [OUTW-1:0] probe_difference;
    logic [31:0] data;
    word_t slices[$];
    int probe;
    int fall;
    int rise;
    int last;
    int fill_overflow;
    int held;
    int counted;
    int final_overflow;
    bit probe_logged;

    reset_all();
    u_occ.latency = 0;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
    stream_mode(NCH, 4, 8, 1'b0);
    fill_dictionary(4);
    cw_end(1'b0);
    send_stream(16, 1'b0);
    wait_quiet("dictionary stream");

    for (int edge_index = 0; edge_index < 2; edge_index++) begin
      for (int offset = (edge_index == 0 ? -4 : -3); offset <= (edge_index == 0 ? 4 : 6);
           offset++) begin
        string where;
        where = $sformatf("p at %0s%s", edge_index == 0 ? "t" : "u", after_t(offset));
        reg_write(REG_CTRL, 32'h7);

        // fill at cadence 8, no faster than the decoder
        reg_write(REG_MODE0, mode0_value(NCH, FILL_LENGTH));
        reg_write(REG_MODE1, mode1_value(16, 8, 256, 8, 1'b1));
        reg_write(REG_MODE2, 32'd64);
        shift_log.delete();
        u_tester.words.delete();
        expected_shifts.delete();
        expected_words.delete();
        expected_records.delete();
        flush_words.delete();
        stream_mode(NCH, FILL_LENGTH, 8, 1'b1);
        cw_reserved();
        cw_pattern_start();
        for (int k = 0; k < FILL_LENGTH; k++) cw_hit(k % 4);
        cw_capture();
        cw_end(1'b1);
        send_stream(16, 1'b0);
        wait_stream_done({where, ", fill stream"});
        predict_unload(u_chains.pattern - 1, 0, 1'b1);
        check_shifts({where, ", fill stream"});
        check_words({where, ", fill stream"});
        fill_records = expected_records;
        if (fill_records.size() < 100) begin
          mismatch($sformatf("%s: only %0d failing words in the fill stream", where,
                             fill_records.size()));
          continue;
        end
        expect_reg({where, ": ERR after the fill"}, REG_ERR, 32'h7F, ERR_ORDER);
        expect_reg({where, ": LOG_STATUS after the fill"}, REG_LOG_STATUS, 32'h17F, 32'h140);
        expect_reg({where, ": LOG_PEEK0 after the fill"}, REG_LOG_PEEK0, HEAD0_MASK,
                   fill_records[0][63:32]);
        expect_reg({where, ": LOG_PEEK1 after the fill"}, REG_LOG_PEEK1, HEAD1_MASK,
                   fill_records[0][31:0]);
        reg_read(REG_OVERFLOW, data);
        fill_overflow = int'(data);
        if (fill_overflow == 0) mismatch({where, ": no drop counted in the fill stream"});
        reg_write(REG_CTRL, 32'h2);
        expect_reg({where, ": OVERFLOW after its clear"}, REG_OVERFLOW, 32'hFFFF_FFFF, 32'h0);

        // probe stream, one failing word
        reg_write(REG_MODE0, mode0_value(NCH, PROBE_LENGTH));
        reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b1));
        reg_write(REG_MODE2, 32'(PROBE_WINDOW));
        shift_log.delete();
        u_tester.words.delete();
        expected_shifts.delete();
        expected_words.delete();
        expected_records.delete();
        slices.delete();
        stream_mode(NCH, PROBE_LENGTH, 8, 1'b1);
        cw_pattern_start();
        for (int k = 0; k < PROBE_LENGTH; k++) begin
          cw_hit((k + offset + 4) % 4);
          slices.push_back(dictionary[(k+offset+4)%4]);
        end
        cw_capture();
        flush_words.delete();
        predict_flush(slices, active_mask(NCH));
        probe_difference = compact(one_chain($urandom_range(NCH - 1, 0)));
        flush_words[PROBE_CYCLE] ^= probe_difference;
        probe_record = fail_record(probe_difference, NCH, 1, PROBE_CYCLE);
        cw_end(1'b1);
        predict_schedule(16, 1, PROBE_WINDOW);
        if (plan_words.size() != PROBE_LENGTH || plan_begins.size() != 1) begin
          mismatch($sformatf("%s: probe schedule has %0d words and %0d captures", where,
                             plan_words.size(), plan_begins.size()));
          continue;
        end
        probe = plan_words[PROBE_CYCLE];
        if (edge_index == 0 && offset == -4) begin
          $display("INFO %s: probe shifts in cycles %s, capture begins in cycle %0d, words in cycles %s",
                   test_name, cycle_list(plan_shifts), plan_begins[0], cycle_list(plan_words));
        end
        if (edge_index == 0) begin
          fall = probe - offset;
          rise = fall + PULSE;
        end else begin
          rise = probe - offset;
          fall = rise - PULSE;
        end
        last = plan_words[PROBE_LENGTH-1] > rise + 8 ? plan_words[PROBE_LENGTH-1] + 8 : rise + 16;
        timed_data.delete();
        timed_error.delete();

        // pins from the stream's open cycle
        @(posedge clk);
        send_stream(16, 1'b0);
        schedule_watch = 1'b1;
        fork
          watch_schedule();
          timed_reads(fall - 4, '{REG_ERR, REG_OVERFLOW, REG_OVERFLOW, REG_OVERFLOW});
          timed_reads(rise + 1, '{REG_OVERFLOW, REG_OVERFLOW, REG_OVERFLOW, REG_ERR});
        join_none
        for (int cycle = 0; cycle <= last; cycle++) begin
          @(negedge clk);
          if (cycle == fall) presetn <= 1'b0;
          if (cycle == rise) presetn <= 1'b1;
          @(posedge clk);
        end
        schedule_watch = 1'b0;
        wait_quiet({where, ", probe stream"});

        // probe stream as scheduled
        check_cycles(where, "shift", plan_shifts, seen_shifts);
        check_cycles(where, "output word", plan_words, seen_words);
        plan_begins[0] += 1;
        check_cycles(where, "rise of occ_capture_req", plan_begins, seen_requests);
        predict_unload(u_chains.pattern - 1, 1, 1'b0);
        check_shifts({where, ", probe stream"});
        check_words({where, ", probe stream"});

        // OVERFLOW around the edges
        check_timed(where, "ERR", fall - 4, 1'b0, ERR_ORDER);
        check_timed(where, "OVERFLOW", fall - 2, 1'b0, 32'(probe <= fall - 4));
        check_timed(where, "OVERFLOW", fall, 1'b0, 32'(probe <= fall - 2));
        check_timed(where, "OVERFLOW", fall + 2, 1'b0, 32'(probe <= fall));
        check_timed(where, "OVERFLOW", rise + 1, 1'b1, 32'h0);
        check_timed(where, "OVERFLOW", rise + 3, 1'b0, 32'h0);
        check_timed(where, "OVERFLOW", rise + 5, 1'b0, 32'(probe >= rise + 2 && probe <= rise + 3));
        check_timed(where, "ERR", rise + 7, 1'b0, 32'h0);

        // records and count after the stream
        collect_records();
        reg_read(REG_OVERFLOW, data);
        final_overflow = int'(data);
        probe_logged = records_read.size() > 0 && records_read[$] === probe_record;
        held = records_read.size() - int'(probe_logged);
        counted = probe >= rise + 2 ? 1 : 0;
        if (probe <= rise + 3) begin
          check_value({where, ": OVERFLOW after the probe stream"}, 64'(counted),
                      64'(final_overflow));
          if (probe_logged) mismatch({where, ": the dropped probe word was logged"});
        end else begin
          check_value({where, ": probe records plus OVERFLOW"}, 1,
                      64'(probe_logged) + 64'(final_overflow));
          $display("INFO %s: %0s, probe word pushed in cycle u+%0d %0s", test_name, where,
                   probe - rise, probe_logged ? "logged" : "dropped and counted");
        end
        check_value({where, ": fill records kept through the reset plus drops plus 64"},
                    64'(fill_records.size()), 64'(held) + 64'(fill_overflow) + 64);
        if (held < 33) begin
          mismatch($sformatf("%s: %0d fill records after the reset, expected the held one and a full queue",
                             where, held));
        end
        for (int i = 0; i < held; i++) begin
          if (64 + i >= fill_records.size() || records_read[i] !== fill_records[64+i]) begin
            mismatch($sformatf("%s: record %0d after the reset {0x%08h, 0x%08h} is not fill record %0d",
                               where, i, records_read[i][63:32], records_read[i][31:0], 64 + i));
            break;
          end
        end
        $display("INFO %s: %0s, %0d failing fill words, %0d dropped, %0d kept through the reset",
                 test_name, where, fill_records.size(), fill_overflow, held);
        expect_reg({where, ": ERR after the probe stream"}, REG_ERR, 32'h7F, 32'h0);
        expect_reg({where, ": STATUS pattern count"}, REG_STATUS, 32'hFFFF_F000, 32'd2 << 12);
        expect_reg({where, ": LOG_STATUS after the reads"}, REG_LOG_STATUS, 32'h17F, 32'h0);
      end
    end
  endtask

  // PATTERN COUNTER CLEAR SWEEP
  // A CTRL write has its access phase A from t - 1 to t + 4 and at u + 2 and
  // u + 3, where the pin falls in cycle t and rises in cycle u. The write is
  // refused only if A finds the register domain in reset, or the codec in reset
  // with bit 2 set, so up to t + 2 a register reset alone must leave the
  // counter cleared. Under a codec reset the counter restarts at 0 whatever the
  // write did, so bits 0 and 1 and the refusal are what that case can show. A
  // second transfer reads the affected register in A + 2.
  localparam int CLEAR_FALL = 4;
  localparam int CLEAR_PULSE = 6;
  localparam int CLEAR_COUNT = 3;  // captures before the write

  function automatic bit clear_in_reset(input int cycle);
    return cycle >= CLEAR_FALL + 3 && cycle <= CLEAR_FALL + CLEAR_PULSE + 2;
  endfunction

  task automatic count_stream(input int captures);
    reg_write(REG_MODE0, mode0_value(NCH, 1));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
    reg_write(REG_MODE2, 32'd16);
    stream_mode(NCH, 1, 8, 1'b0);
    for (int p = 0; p < captures; p++) begin
      cw_pattern_start();
      cw_hit(p % 4);
      cw_capture();
    end
    cw_end(1'b1);
    send_stream(16, 1'b0);
    wait_quiet("count stream");
  endtask

  task automatic test_pattern_clear_reset_sweep();
    int offsets[$];
    logic [31:0] values[6] = '{32'h4, 32'h5, 32'h6, 32'h7, 32'h1, 32'h2};
    logic [31:0] data;
    logic [31:0] read_data;
    logic [11:0] read_address;
    logic [31:0] read_mask;
    logic [31:0] read_expected;
    bit write_error;
    bit read_error;
    int records;
    int overflow;
    int failing;
    int number;

    reset_all();
    u_occ.latency = 0;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    reg_write(REG_MODE0, mode0_value(NCH, 1));
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
    stream_mode(NCH, 1, 8, 1'b0);
    fill_dictionary(4);
    cw_end(1'b0);
    send_stream(16, 1'b0);
    wait_quiet("dictionary stream");

    for (int offset = -1; offset <= 4; offset++) offsets.push_back(offset);
    offsets.push_back(CLEAR_PULSE + 2);
    offsets.push_back(CLEAR_PULSE + 3);

    for (int pins = 0; pins < 3; pins++) begin
      bit register_reset;
      bit codec_reset;
      register_reset = pins != 1;
      codec_reset = pins != 0;
      foreach (offsets[i]) begin
        foreach (values[v]) begin
          string where;
          int access;
          int read_cycle;
          bit refused;
          bit log_cleared;
          bit overflow_cleared;
          int count_after;

          access = CLEAR_FALL + offsets[i];
          read_cycle = access + 2;
          where = $sformatf("%0s, CTRL 0x%0h at %0s", pins == 0 ? "presetn" : pins == 1 ? "rst_n" :
                            "both pins", values[v], offsets[i] > CLEAR_PULSE ?
                            {"u", after_t(offsets[i] - CLEAR_PULSE)} : {"t", after_t(offsets[i])});

          // counter at 3, log and overflow count not empty
          reg_write(REG_CTRL, 32'h7);
          expect_reg({where, ": STATUS after the first clear"}, REG_STATUS, 32'hFFFF_F000, 32'h0);
          count_stream(CLEAR_COUNT - 1);
          overflow_stream(where);
          wait_quiet({where, ", overflow stream"});
          predict_unload(u_chains.pattern - 1, CLEAR_COUNT - 1, 1'b1);
          failing = expected_records.size();
          reg_read(REG_LOG_STATUS, data);
          records = int'(data[6:0]);
          reg_read(REG_OVERFLOW, data);
          overflow = int'(data);
          check_value({where, ": records plus OVERFLOW"}, 64'(failing), 64'(records + overflow));
          if (records == 0 || records >= 64 || overflow == 0) begin
            mismatch($sformatf("%s: %0d records and OVERFLOW %0d before the write", where, records,
                               overflow));
          end
          expect_reg({where, ": STATUS before the write"}, REG_STATUS, 32'hFFFF_F000,
                     32'(CLEAR_COUNT) << 12);

          // by the specification
          refused = clear_in_reset(access) && (register_reset || values[v][2]);
          log_cleared = !refused && values[v][0];
          overflow_cleared = !refused && values[v][1];
          count_after = codec_reset || (!refused && values[v][2]) ? 0 : CLEAR_COUNT;
          case (values[v])
            32'h1, 32'h5: begin
              read_address = REG_LOG_STATUS;
              read_mask = 32'h17F;
              read_expected = log_cleared || (register_reset && read_cycle > CLEAR_FALL + 2) ?
                  0 : records;
            end
            32'h2, 32'h6: begin
              read_address = REG_OVERFLOW;
              read_mask = 32'hFFFF_FFFF;
              read_expected = overflow_cleared || (register_reset && read_cycle > CLEAR_FALL + 2) ?
                  0 : overflow;
            end
            default: begin
              read_address = REG_STATUS;
              read_mask = 32'hFFFF_F000;
              read_expected = !refused || (codec_reset && read_cycle > CLEAR_FALL + 2) ?
                  0 : 32'(CLEAR_COUNT) << 12;
            end
          endcase

          // write and read around the pulse
          @(posedge clk);
          fork
            begin
              repeat (access - 1) @(posedge clk);
              u_apb.transfer(1'b1, REG_CTRL, values[v], 4'hF, data, write_error);
              u_apb.read(read_address, read_data, read_error);
            end
            for (int cycle = 0; cycle <= CLEAR_FALL + CLEAR_PULSE + 8; cycle++) begin
              @(negedge clk);
              if (cycle == CLEAR_FALL) begin
                if (register_reset) presetn <= 1'b0;
                if (codec_reset) rst_n <= 1'b0;
              end
              if (cycle == CLEAR_FALL + CLEAR_PULSE) begin
                presetn <= 1'b1;
                rst_n   <= 1'b1;
              end
              @(posedge clk);
            end
          join
          repeat (4) @(posedge clk);

          check_value({where, ": PSLVERR of the write"}, 64'(refused), 64'(write_error));
          if (clear_in_reset(read_cycle) && (register_reset || read_address == REG_STATUS)) begin
            check_value({where, ": PSLVERR of the read in A + 2"}, 1, 64'(read_error));
            check_value({where, ": data of the refused read in A + 2"}, 0, 64'(read_data));
          end else begin
            check_value({where, ": PSLVERR of the read in A + 2"}, 0, 64'(read_error));
            check_value($sformatf("%s: 0x%03h read in A + 2", where, read_address),
                        64'(read_expected & read_mask), 64'(read_data & read_mask));
          end

          // after the reset
          expect_reg({where, ": STATUS pattern count after the reset"}, REG_STATUS, 32'hFFFF_F000,
                     32'(count_after) << 12);
          expect_reg({where, ": LOG_STATUS after the reset"}, REG_LOG_STATUS, 32'h17F,
                     register_reset || log_cleared ? 0 : records);
          expect_reg({where, ": OVERFLOW after the reset"}, REG_OVERFLOW, 32'hFFFF_FFFF,
                     register_reset || overflow_cleared ? 0 : overflow);

          // number of the next pattern
          reg_write(REG_CTRL, 32'h3);
          expected_records.delete();
          run_diag_stream({where, ", next stream"}, count_after, 1'b1);
          number = -1;
          if (expected_records.size() == 0) mismatch({where, ": next stream predicts no record"});
          else begin
            reg_read(REG_LOG_PEEK0, data);
            number = int'(data[19:0]);
            check_value({where, ": pattern number of the next record"}, 64'(count_after),
                        64'(number));
          end
          drain_records({where, ", next stream"});
          reg_read(REG_STATUS, data);
          check_value({where, ": STATUS pattern count after the next stream"},
                      64'(count_after + 1), 64'(data[31:12]));
          $display("INFO %s: %0s, PSLVERR %b, 0x%03h in A + 2 0x%08h PSLVERR %b, next pattern %0d, count %0d",
                   test_name, where, write_error, read_address, read_data, read_error, number,
                   data[31:12]);
          expect_reg({where, ": ERR"}, REG_ERR, 32'h7F, 32'h0);
        end
      end
    end
  endtask

  // OVERFLOW DROP AT THE EDGE OF A CODEC RESET
  // The fill stream of the register reset sweep leaves the syndrome queue full
  // behind a full log, and the codec reset alone keeps the log full. The probe
  // word is dropped in cycle p from t - 3 to t + 3. Its overflow event reaches
  // the register block in p + 1, so a drop up to t is counted, the event of a
  // drop in t + 1 is gated in t + 2, one in t + 2 meets the reset, and from
  // t + 3 the probe word is never pushed.
  task automatic test_overflow_codec_reset_sweep();
    logic [63:0] fill_records[$];
    logic [OUTW-1:0] probe_difference;
    logic [31:0] data;
    word_t slices[$];
    int kept_words[$];
    int probe;
    int fall;
    int fill_overflow;

    reset_all();
    u_occ.latency = 0;
    u_chains.keep_responses = 1'b1;
    log_shifts = 1'b1;
    u_tester.record_words = 1'b1;
    reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b0));
    stream_mode(NCH, 4, 8, 1'b0);
    fill_dictionary(4);
    cw_end(1'b0);
    send_stream(16, 1'b0);
    wait_quiet("dictionary stream");

    for (int offset = -3; offset <= 3; offset++) begin
      string where;
      where = $sformatf("p at t%s", after_t(offset));
      reg_write(REG_CTRL, 32'h7);
      reg_write(REG_ERR, 32'h7F);

      // fill
      reg_write(REG_MODE0, mode0_value(NCH, FILL_LENGTH));
      reg_write(REG_MODE1, mode1_value(16, 8, 256, 8, 1'b1));
      reg_write(REG_MODE2, 32'd64);
      shift_log.delete();
      u_tester.words.delete();
      expected_shifts.delete();
      expected_words.delete();
      expected_records.delete();
      flush_words.delete();
      stream_mode(NCH, FILL_LENGTH, 8, 1'b1);
      cw_pattern_start();
      for (int k = 0; k < FILL_LENGTH; k++) cw_hit(k % 4);
      cw_capture();
      cw_end(1'b1);
      send_stream(16, 1'b0);
      wait_stream_done({where, ", fill stream"});
      predict_unload(u_chains.pattern - 1, 0, 1'b1);
      check_words({where, ", fill stream"});
      fill_records = expected_records;
      if (fill_records.size() < 100) begin
        mismatch($sformatf("%s: only %0d failing words in the fill stream", where,
                           fill_records.size()));
        continue;
      end
      expect_reg({where, ": LOG_STATUS after the fill"}, REG_LOG_STATUS, 32'h17F, 32'h140);
      reg_read(REG_OVERFLOW, data);
      fill_overflow = int'(data);
      if (fill_overflow == 0) mismatch({where, ": no drop counted in the fill stream"});
      reg_write(REG_CTRL, 32'h2);
      expect_reg({where, ": OVERFLOW after its clear"}, REG_OVERFLOW, 32'hFFFF_FFFF, 32'h0);

      // probe stream, one failing word
      reg_write(REG_MODE0, mode0_value(NCH, PROBE_LENGTH));
      reg_write(REG_MODE1, mode1_value(16, 8, 256, 1, 1'b1));
      reg_write(REG_MODE2, 32'(PROBE_WINDOW));
      shift_log.delete();
      u_tester.words.delete();
      expected_shifts.delete();
      expected_words.delete();
      expected_records.delete();
      slices.delete();
      stream_mode(NCH, PROBE_LENGTH, 8, 1'b1);
      cw_pattern_start();
      for (int k = 0; k < PROBE_LENGTH; k++) begin
        cw_hit((k + offset + 4) % 4);
        slices.push_back(dictionary[(k+offset+4)%4]);
      end
      cw_capture();
      flush_words.delete();
      predict_flush(slices, active_mask(NCH));
      probe_difference = compact(one_chain($urandom_range(NCH - 1, 0)));
      flush_words[PROBE_CYCLE] ^= probe_difference;
      cw_end(1'b1);
      predict_schedule(16, 1, PROBE_WINDOW);
      if (plan_words.size() != PROBE_LENGTH || plan_begins.size() != 1) begin
        mismatch($sformatf("%s: probe schedule has %0d words and %0d captures", where,
                           plan_words.size(), plan_begins.size()));
        continue;
      end
      probe = plan_words[PROBE_CYCLE];
      fall = probe - offset;

      @(posedge clk);
      send_stream(16, 1'b0);
      schedule_watch = 1'b1;
      fork
        watch_schedule();
      join_none
      for (int cycle = 0; cycle <= fall + 8; cycle++) begin
        @(negedge clk);
        if (cycle == fall) rst_n <= 1'b0;
        if (cycle == fall + 3) u_tester.abandon(1'b0);
        @(posedge clk);
      end
      schedule_watch = 1'b0;
      rst_n <= 1'b1;
      while (u_tester.sending) @(posedge clk);
      repeat (40) @(posedge clk);

      // words up to the reset as scheduled
      kept_words.delete();
      foreach (plan_words[k]) if (plan_words[k] <= fall + 2) kept_words.push_back(plan_words[k]);
      check_cycles(where, "output word", kept_words, seen_words);
      reg_read(REG_OVERFLOW, data);
      check_value({where, ": OVERFLOW after the codec reset"}, 64'(probe <= fall),
                  64'(data));
      expect_reg({where, ": LOG_STATUS after the codec reset"}, REG_LOG_STATUS, 32'h17F, 32'h140);
      expect_reg({where, ": LOG_PEEK0 after the codec reset"}, REG_LOG_PEEK0, HEAD0_MASK,
                 fill_records[0][63:32]);
      expect_reg({where, ": ERR after the codec reset"}, REG_ERR, 32'h7F, 32'h0);
      $display("INFO %s: %0s, probe word in cycle %0d, pin sampled low in cycle %0d, OVERFLOW %0d",
               test_name, where, probe, fall, data);
    end
    reg_write(REG_CTRL, 32'h7);
  endtask

  task automatic run_directed(input string name);
    if (name == "registers") test_registers();
    else if (name == "interrupt") test_interrupt();
    else if (name == "log_pop") test_log_pop();
    else if (name == "two_chains") test_two_chains();
    else if (name == "codec_reset") test_codec_reset();
    else if (name == "apb_reset") test_apb_reset();
    else if (name == "capture_abort_lat0") test_capture(1'b0, 0);
    else if (name == "capture_abort_lat1") test_capture(1'b0, 1);
    else if (name == "capture_abort_lat20") test_capture(1'b0, 20);
    else if (name == "capture_reset_lat0") test_capture(1'b1, 0);
    else if (name == "capture_reset_lat1") test_capture(1'b1, 1);
    else if (name == "capture_reset_lat20") test_capture(1'b1, 20);
    else if (name == "dict_write_reset") test_dict_write_reset();
    else if (name == "overflow_apb_reset") test_overflow_apb_reset();
    else if (name == "resume_pops") test_resume_pops();
    else if (name == "handshake_reset") test_handshake_reset();
    else if (name == "log_arm_reset") test_log_arm_reset();
    else if (name == "mode_apb_reset") test_mode_apb_reset();
    else if (name == "capture_edge_lat0") test_capture_edge(0);
    else if (name == "capture_edge_lat1") test_capture_edge(1);
    else if (name == "capture_edge_lat20") test_capture_edge(20);
    else if (name == "dict_write_reset_sweep") test_dict_write_reset_sweep();
    else if (name == "capture_edge_sweep") test_capture_edge_sweep();
    else if (name == "mode_apb_reset_sweep") test_mode_apb_reset_sweep();
    else if (name == "handshake_reset_sweep") test_handshake_reset_sweep();
    else if (name == "overflow_apb_reset_sweep") test_overflow_apb_reset_sweep();
    else if (name == "pattern_clear_reset_sweep") test_pattern_clear_reset_sweep();
    else if (name == "overflow_codec_reset_sweep") test_overflow_codec_reset_sweep();
    else mismatch($sformatf("unknown test %s", name));
  endtask
