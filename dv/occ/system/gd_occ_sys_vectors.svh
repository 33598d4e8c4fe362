  // VECTOR FILES
  logic [      63:0] trace_lines [TRACE_MAX];
  logic [SCAN_W-1:0] shift_lines [SHIFT_MAX];
  logic [      63:0] record_lines[RECORD_MAX];
  logic [      95:0] mode_lines  [MODES_MAX];

  typedef enum int {
    OP_MODE,
    OP_HEAD0,
    OP_HEAD1,
    OP_STATUS,
    OP_ERR,
    OP_OVERFLOW,
    OP_LOG_STATUS
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    bit          write;
    logic [11:0] address;
    logic [31:0] data;
  } apb_op_t;

  function automatic bit load_file(input string file_name, input int expected_lines,
                                   input int capacity);
    int lines;
    lines = u_chains.count_lines(file_name);
    if (lines < 0) begin
      mismatch($sformatf("cannot open %s", file_name));
      return 1'b0;
    end
    if (expected_lines > capacity) begin
      mismatch($sformatf("%s needs %0d lines, the testbench holds %0d", file_name, expected_lines,
                         capacity));
      return 1'b0;
    end
    if (lines != expected_lines) begin
      mismatch($sformatf("%s has %0d lines, the summary says %0d", file_name, lines,
                         expected_lines));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic apb_op_t make_op(input op_kind_e kind, input bit write,
                                      input logic [11:0] address, input logic [31:0] data);
    apb_op_t op;
    op.kind = kind;
    op.write = write;
    op.address = address;
    op.data = data;
    return op;
  endfunction

  int vectors_cut = -1;  // clocks from the clock stop to the end of a cut run, -1 for none

  // VECTOR-DRIVEN TEST
  task automatic run_vectors(input string folder);
    logic [31:0] summary[16];
    int trace_count;
    int shift_count;
    int record_count;
    int mode_count;
    bit sum_rule;
    bit drain_during_run;
    int drain_period;
    int items;

    // RUN STATE
    int cycle;
    int shifts_seen;
    int records_read;
    int record_index;
    int next_mode;
    int pending_modes[$];  // written, waiting for their stream to open
    bit pending_seen_low;
    apb_op_t ops[$];
    apb_op_t current;
    int apb_phase;  // 0 idle, 1 setup, 2 access
    bit want_head1;
    logic [31:0] head0;
    int next_head0;
    int record_start;
    bit finished;
    int post_state;  // 0 drain, 1 last empty read, 2 final reads due, 3 final reads issued
    logic [31:0] final_err;
    logic [31:0] final_overflow;
    logic [31:0] final_log_status;

    // LOAD
    if (!load_file({folder, "/summary.hex"}, 9, 16)) return;
    $readmemh({folder, "/summary.hex"}, summary, 0, 8);
    trace_count = int'(summary[0]);
    shift_count = int'(summary[1]);
    record_count = int'(summary[2]);
    mode_count = int'(summary[8]);
    sum_rule = summary[4] == 32'hFFFF_FFFF;
    drain_during_run = summary[7] != 0;
    drain_period = (summary[7] == 2) ? 9 : 8;
    if (summary[7] > 2) mismatch($sformatf("summary line 7 is %0d", summary[7]));
    if (trace_count < 1 || mode_count < 1) begin
      mismatch("summary gives no trace lines or no modes");
      return;
    end
    if (!load_file({folder, "/trace.hex"}, trace_count, TRACE_MAX)) return;
    if (!load_file({folder, "/modes.hex"}, mode_count, MODES_MAX)) return;
    if (!load_file({folder, "/scan_in.hex"}, shift_count, SHIFT_MAX)) return;
    if (!load_file({folder, "/records.hex"}, record_count, RECORD_MAX)) return;
    $readmemh({folder, "/trace.hex"}, trace_lines, 0, trace_count - 1);
    $readmemh({folder, "/modes.hex"}, mode_lines, 0, mode_count - 1);
    if (shift_count > 0) $readmemh({folder, "/scan_in.hex"}, shift_lines, 0, shift_count - 1);
    if (record_count > 0) $readmemh({folder, "/records.hex"}, record_lines, 0, record_count - 1);
    items = u_chains.load_items({folder, "/chains.hex"});
    if (items < 0) return;
    if (watchdog == 2_000_000) watchdog = 64'(trace_count) * 2 + 200_000;

    // RESET AND PROGRAM
    // Cycle 0 begins at the edge that ends the last mode write.
    reset_all();
    reg_write(REG_IRQ_EN, IRQ_ALL);
    write_modes(mode_lines[0]);
    u_chains.set_geometry(int'(mode_lines[0][28:16]) + 1, int'(mode_lines[0][8:0]));

    cycle = 0;
    shifts_seen = 0;
    records_read = 0;
    record_index = 0;
    next_mode = 1;
    pending_seen_low = 1'b0;
    apb_phase = 0;
    want_head1 = 1'b0;
    next_head0 = 0;
    record_start = 0;
    finished = 1'b0;
    post_state = 0;
    head0 = '0;

    while (!finished) begin
      // CUT BY A RESET
      // A cut run returns a few clocks after the clock stop, once no APB
      // transfer is half done, and leaves the checks of its end undone.
      if (vectors_cut == 0 && apb_phase != 1) begin
        u_tester.drive(1'b0, 16'h0);
        u_apb.drive_idle();
        return;
      end
      if (vectors_cut > 0 && clock_held != '0) vectors_cut--;

      // DRIVE AT THE RISING EDGE
      if (cycle < trace_count) begin
        u_tester.drive(trace_lines[cycle][16], trace_lines[cycle][15:0]);
        if (trace_lines[cycle][39]) begin
          if (next_mode >= mode_count) begin
            mismatch($sformatf("cycle %0d asks for modes line %0d of %0d", cycle, next_mode,
                               mode_count));
          end else begin
            ops.push_back(make_op(OP_MODE, 1'b1, REG_MODE0, mode_lines[next_mode][31:0]));
            ops.push_back(make_op(OP_MODE, 1'b1, REG_MODE1, mode_lines[next_mode][63:32]));
            ops.push_back(make_op(OP_MODE, 1'b1, REG_MODE2, mode_lines[next_mode][95:64]));
            if (pending_modes.size() == 0) pending_seen_low = 1'b0;
            pending_modes.push_back(next_mode);
            next_mode++;
          end
        end
      end else begin
        u_tester.drive(1'b0, 16'h0);
      end

      if (apb_phase == 1) begin
        u_apb.drive_access();
        apb_phase = 2;
      end else begin
        apb_phase = 0;
        if (ops.size() == 0) begin
          if (want_head1) begin
            ops.push_back(make_op(OP_HEAD1, 1'b0, REG_LOG_HEAD1, 0));
          end else if (cycle >= trace_count) begin
            if (post_state == 2) begin
              ops.push_back(make_op(OP_ERR, 1'b0, REG_ERR, 0));
              ops.push_back(make_op(OP_OVERFLOW, 1'b0, REG_OVERFLOW, 0));
              ops.push_back(make_op(OP_LOG_STATUS, 1'b0, REG_LOG_STATUS, 0));
              post_state = 3;
            end else if (post_state < 2) begin
              ops.push_back(make_op(OP_HEAD0, 1'b0, REG_LOG_HEAD0, 0));
            end
          end else if (drain_during_run && cycle >= next_head0) begin
            ops.push_back(make_op(OP_HEAD0, 1'b0, REG_LOG_HEAD0, 0));
          end
        end
        if (ops.size() > 0) begin
          current = ops.pop_front();
          if (current.kind == OP_HEAD0) record_start = cycle;
          u_apb.drive_setup(current.write, current.address, current.data, 4'hF);
          apb_phase = 1;
        end else begin
          u_apb.drive_idle();
        end
      end

      @(negedge clk);

      // CHECK IN THE MIDDLE OF THE CYCLE
      if (cycle < trace_count && trace_lines[cycle][38]) begin
        logic [63:0] line;
        line = trace_lines[cycle];
        if (tst_ready !== line[17]) begin
          mismatch($sformatf("cycle %0d tst_ready expected %b seen %b", cycle, line[17], tst_ready));
        end
        if (chain_shift_en !== line[18]) begin
          mismatch($sformatf("cycle %0d chain_shift_en expected %b seen %b", cycle, line[18],
                             chain_shift_en));
        end
        if (tst_out_valid !== line[19]) begin
          mismatch($sformatf("cycle %0d tst_out_valid expected %b seen %b", cycle, line[19],
                             tst_out_valid));
        end else if (line[19] && 18'(tst_out) !== line[37:20]) begin
          mismatch($sformatf("cycle %0d tst_out expected 0x%0h seen 0x%0h", cycle, line[37:20],
                             tst_out));
        end
      end

      if (chain_shift_en === 1'b1) begin
        if (shifts_seen >= shift_count) begin
          mismatch($sformatf("cycle %0d chain_shift_en: shift %0d beyond the %0d expected", cycle,
                             shifts_seen, shift_count));
        end else if (scan_in !== shift_lines[shifts_seen][NCH-1:0]) begin
          mismatch($sformatf("cycle %0d scan_in of shift %0d expected 0x%0h seen 0x%0h", cycle,
                             shifts_seen, shift_lines[shifts_seen][NCH-1:0], scan_in));
        end
        shifts_seen++;
      end

      // The chains take the next stream's length when that stream opens, which
      // is the first ready cycle after tst_en has been low.
      if (pending_modes.size() > 0) begin
        if (pending_seen_low && tst_ready === 1'b1) begin
          int line;
          line = pending_modes.pop_front();
          u_chains.set_geometry(int'(mode_lines[line][28:16]) + 1, int'(mode_lines[line][8:0]));
          pending_seen_low = 1'b0;
        end else if (tst_en === 1'b0) begin
          pending_seen_low = 1'b1;
        end
      end

      if (apb_phase == 2) begin
        logic [31:0] data;
        bit error;
        u_apb.sample(data, error);
        if (error) mismatch($sformatf("cycle %0d PSLVERR on 0x%03h", cycle, current.address));
        case (current.kind)
          OP_HEAD0: begin
            if (data[31]) begin
              head0 = data;
              want_head1 = 1'b1;
              post_state = 0;
            end else begin
              next_head0 = cycle + 3;
              if (cycle >= trace_count) begin
                if (post_state == 1) post_state = 2;
                else ops.push_back(make_op(OP_STATUS, 1'b0, REG_STATUS, 0));
              end
            end
          end
          OP_HEAD1: begin
            logic [63:0] seen;
            logic [63:0] mask;
            want_head1 = 1'b0;
            next_head0 = record_start + drain_period;
            seen = {head0, data};
            mask = {HEAD0_MASK, HEAD1_MASK};
            if (!sum_rule) begin
              if (record_index >= record_count) begin
                mismatch($sformatf("cycle %0d record %0d {0x%08h, 0x%08h} beyond the %0d expected",
                                   cycle, records_read, head0, data, record_count));
              end else if ((seen & mask) !== (record_lines[record_index] & mask)) begin
                mismatch($sformatf("cycle %0d record %0d expected 0x%016h seen 0x%016h", cycle,
                                   records_read, record_lines[record_index] & mask, seen & mask));
              end
              record_index++;
            end else begin
              // Records lost at the syndrome queue leave gaps in the expected list.
              while (record_index < record_count &&
                     (record_lines[record_index] & mask) !== (seen & mask)) begin
                record_index++;
              end
              if (record_index >= record_count) begin
                mismatch($sformatf("cycle %0d record %0d 0x%016h not in the expected order", cycle,
                                   records_read, seen & mask));
              end else begin
                record_index++;
              end
            end
            records_read++;
          end
          OP_STATUS: begin
            // Idle codec and decoder: one more empty head read ends the drain.
            if (data[0] == 1'b0 && data[5:4] == 2'd0 && data[6] == 1'b0) post_state = 1;
          end
          OP_ERR: final_err = data;
          OP_OVERFLOW: final_overflow = data;
          OP_LOG_STATUS: begin
            final_log_status = data;
            finished = 1'b1;
          end
          default: ;
        endcase
      end

      if (!finished) begin
        @(posedge clk);
        cycle++;
      end
    end

    // FINAL STATE
    if (shifts_seen != shift_count) mismatch($sformatf("%0d shifts expected, %0d seen", shift_count,
                                                       shifts_seen));
    if (next_mode != mode_count) mismatch($sformatf("%0d modes lines, %0d written", mode_count,
                                                    next_mode));
    check_value("ERR", 64'(summary[3]), 64'(final_err));
    check_value("LOG_STATUS after the drain", 64'h0, 64'(final_log_status));
    if (!sum_rule) begin
      check_value("records read", 64'(record_count), 64'(records_read));
      check_value("OVERFLOW", 64'(summary[4]), 64'(final_overflow));
    end else begin
      check_value("records read plus OVERFLOW", 64'(summary[5]),
                  64'(records_read) + 64'(final_overflow));
    end
    @(negedge clk);
    check_value("irq", 64'((final_err[6:0] != 0) || (final_overflow != 0)), 64'(irq));
  endtask
