  // CLOCK CONTROLLER SETTINGS OF A STAGE
  localparam integer OCC_SETUP_LINES = 9;
  localparam integer OCC_PULSE_MAX = 1 << 12;
  localparam integer OCC_JOIN_POLLS = 200;

  logic [31:0] occ_setup_lines[OCC_SETUP_LINES];
  logic [15:0] occ_pulse_lines[OCC_PULSE_MAX];
  int occ_expected_captures;
  int occ_latency_bound;
  int occ_captures_base;
  int occ_captures_seen;  // acknowledges of the stage
  int occ_last_latency;
  longint occ_shift_cycles;  // cycles with chain_shift_en high since power-up
  longint occ_shift_base;
  int occ_domain_base[NDOM];
  bit occ_stage_open;

  initial begin
    occ_expected_captures = 0;
    occ_latency_bound = 0;
    occ_captures_seen = 0;
    occ_last_latency = -1;
    occ_shift_cycles = 0;
    occ_stage_open = 1'b0;
  end

  task automatic occ_write(input logic [11:0] address, input logic [31:0] data);
    bit error;
    u_occ_apb.write(address, data, error);
    if (error)
      mismatch($sformatf("clock controller write 0x%08h to 0x%03h completed with PSLVERR", data,
                         address));
  endtask

  task automatic occ_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    u_occ_apb.read(address, data, error);
    if (error) mismatch($sformatf("clock controller read of 0x%03h completed with PSLVERR", address));
  endtask

  // JOINING
  // Every domain must join before the first shift, or its chains miss it.
  task automatic occ_join();
    logic [31:0] data;
    int polls;
    occ_read(OCC_ADDR_ID, data);
    check_value("clock controller ID", 64'({21'h0, 3'(NDOM), OCC_VERSION}), 64'(data & 32'h7FF));
    polls = 0;
    do begin
      occ_read(OCC_ADDR_STATUS, data);
      polls++;
    end while ((data[11:8] != 4'h0 || data[0] != 1'b1) && polls < OCC_JOIN_POLLS);
    if (data[11:8] != 4'h0 || data[0] != 1'b1)
      mismatch($sformatf("STATUS 0x%08h after %0d reads, the domains have not joined in test mode",
                         data, polls));
    check_value("held domains after joining", 64'h0, 64'(data[7:4]));
  endtask

  // SETUP
  // Cycle numbers in the files do not depend on these writes, which come
  // before the stage's own cycle 0.
  task automatic occ_setup(input string folder);
    logic [31:0] data;
    if (!load_file({folder, "/occ.hex"}, OCC_SETUP_LINES, OCC_SETUP_LINES)) return;
    $readmemh({folder, "/occ.hex"}, occ_setup_lines, 0, OCC_SETUP_LINES - 1);
    occ_expected_captures = int'(occ_setup_lines[6]);
    occ_latency_bound = int'(occ_setup_lines[7]);
    if (!load_file({folder, "/pulses.hex"}, occ_expected_captures, OCC_PULSE_MAX)) return;
    if (occ_expected_captures > 0)
      $readmemh({folder, "/pulses.hex"}, occ_pulse_lines, 0, occ_expected_captures - 1);
    if (occ_setup_lines[5] != 32'(cond_chain))
      mismatch($sformatf("the case puts the condition chain at 0x%0h, the testbench at %0d",
                         occ_setup_lines[5], cond_chain));
    if (int'(occ_setup_lines[8]) < period_ps[0] || int'(occ_setup_lines[8]) < period_ps[1] ||
        int'(occ_setup_lines[8]) < period_ps[2] || int'(occ_setup_lines[8]) < period_ps[3])
      mismatch($sformatf("the case allows domain periods up to %0d ps only", occ_setup_lines[8]));
    if (u_chains.load_map({folder, "/domains.hex"}) < 0) mismatch("domains.hex cannot be loaded");
    u_chains.cond_chain = cond_chain;

    occ_write(OCC_ADDR_CTRL, occ_setup_lines[0]);
    occ_write(OCC_ADDR_DOMAIN, occ_setup_lines[1]);
    occ_write(OCC_ADDR_COND, occ_setup_lines[2]);
    occ_write(OCC_ADDR_SETTLE, occ_setup_lines[3]);
    occ_write(OCC_ADDR_LIMIT, occ_setup_lines[4]);
    occ_write(OCC_ADDR_ERR, 32'hFF);
    occ_read(OCC_ADDR_DOMAIN, data);
    check_value("DOMAIN read back", 64'(occ_setup_lines[1]), 64'(data));
    occ_read(OCC_ADDR_CAPTURES, data);
    occ_captures_base = int'(data);
    occ_captures_seen = 0;
    occ_shift_base = occ_shift_cycles;
    for (int d = 0; d < NDOM; d++) begin
      occ_domain_base[d] = u_chains.shifts[d];
      u_chains.pulses[d] = 0;
    end
    occ_stage_open = 1'b1;
  endtask

  // END OF A STAGE
  // A domain lost in the stage must be held with its clock-lost bit set, and
  // it shifts only up to its clock stop.
  task automatic occ_finish(input int lost = -1);
    logic [31:0] data;
    logic [NDOM-1:0] held;
    held = lost >= 0 ? NDOM'(1) << lost : '0;
    repeat (4) @(posedge clk);
    occ_stage_open = 1'b0;
    check_value("acknowledges seen", 64'(occ_expected_captures), 64'(occ_captures_seen));
    occ_read(OCC_ADDR_ERR, data);
    check_value("clock controller ERR", 64'(held), 64'(data));
    occ_read(OCC_ADDR_CAPTURES, data);
    check_value("CAPTURES counted in the stage", 64'(occ_expected_captures),
                64'(data - 32'(occ_captures_base)));
    if (occ_captures_seen > 0) begin
      occ_read(OCC_ADDR_LATENCY, data);
      check_value("LATENCY of the last capture", 64'(occ_last_latency), 64'(data));
    end
    occ_read(OCC_ADDR_STATUS, data);
    check_value("STATUS busy, acknowledge, held, joining and scan enables",
                64'({~held, 4'h0, held, 4'h0}), 64'(data & 32'hFFF6));
    for (int d = 0; d < NDOM; d++) begin
      check_value($sformatf("domain %0d shifts in the stage", d),
                  64'((d == lost ? stop_shift_cycles : occ_shift_cycles) - occ_shift_base),
                  64'(u_chains.shifts[d] - occ_domain_base[d]));
      check_value($sformatf("domain %0d pulses after the last acknowledge", d), 64'h0,
                  64'(u_chains.pulses[d]));
    end
  endtask

  // CAPTURE MONITOR
  // The latency runs from the first cycle of the request to the first cycle
  // of the acknowledge. Each acknowledge closes the pulses of its capture.
  longint occ_request_cycle;
  bit occ_request_previous;
  bit occ_ack_previous;

  initial begin
    occ_request_cycle = 0;
    occ_request_previous = 1'b0;
    occ_ack_previous = 1'b0;
  end

  always @(negedge clk) begin
    if (powered) begin
      if (chain_shift_en === 1'b1) occ_shift_cycles++;
      if (occ_capture_req === 1'b1 && !occ_request_previous) occ_request_cycle = clock_count;
      if (occ_capture_ack === 1'b1 && !occ_ack_previous) begin
        int latency;
        latency = int'(clock_count - occ_request_cycle);
        occ_last_latency = latency;
        if (!occ_stage_open) begin
          mismatch($sformatf("clock %0d acknowledge outside a stage", clock_count));
        end else if (occ_captures_seen >= occ_expected_captures) begin
          mismatch($sformatf("clock %0d acknowledge %0d, %0d expected", clock_count,
                             occ_captures_seen, occ_expected_captures));
        end else begin
          logic [15:0] expected;
          expected = occ_pulse_lines[occ_captures_seen];
          for (int d = 0; d < NDOM; d++) begin
            if (u_chains.pulses[d] != int'(expected[4*d+:4]))
              mismatch($sformatf("capture %0d domain %0d: %0d pulses expected, %0d seen",
                                 occ_captures_seen, d, expected[4*d+:4], u_chains.pulses[d]));
            u_chains.pulses[d] = 0;
          end
          if (latency > occ_latency_bound)
            mismatch($sformatf("capture %0d latency %0d above the bound %0d", occ_captures_seen,
                               latency, occ_latency_bound));
        end
        occ_captures_seen++;
      end
    end
    occ_request_previous = occ_capture_req === 1'b1;
    occ_ack_previous = occ_capture_ack === 1'b1;
  end
