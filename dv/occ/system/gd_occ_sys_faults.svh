  // STOPPED CLOCK WATCH
  // While watched, the domain must keep dom_clk_out high and its scan enable low.
  int held_watch;

  initial held_watch = -1;

  always @(negedge clk) begin
    if (held_watch >= 0 && (dom_clk_out[held_watch] !== 1'b1 || dom_scan_en[held_watch] !== 1'b0))
      mismatch($sformatf("clock %0d domain %0d stopped: dom_clk_out %b, dom_scan_en %b",
                         clock_count, held_watch, dom_clk_out[held_watch], dom_scan_en[held_watch]));
  end

  generate
    for (g = 0; g < NDOM; g = g + 1) begin : g_watch
      always @(negedge dom_clk_out[g]) begin
        if (held_watch == g)
          mismatch($sformatf("dom_clk_out[%0d] falls at %0t while its clock is stopped", g, $time));
      end
    end
  endgenerate

  task automatic occ_poll_status(input logic [15:0] mask, input logic [15:0] expected,
                                 output logic [31:0] data);
    int polls;
    polls = 0;
    do begin
      occ_read(OCC_ADDR_STATUS, data);
      polls++;
    end while ((data[15:0] & mask) != expected && polls < OCC_JOIN_POLLS);
  endtask

  // CLOCK STOPPED IN A BURST, THEN THE CODEC AND CLOCK CONTROLLER RESET
  // flow is clock_reset:D:P, which stops domain D after its first pulse in the
  // capture of pattern P.
  task automatic clock_reset_flow(input string folder, input string flow);
    logic [31:0] data;
    logic [NDOM-1:0] held;
    int domain;
    int pattern;
    if ($sscanf(flow, "clock_reset:%d:%d", domain, pattern) != 2 || domain < 0 || domain >= NDOM)
    begin
      mismatch($sformatf("flow %s does not name a domain and a pattern", flow));
      return;
    end
    held = NDOM'(1) << domain;

    // CUT CAPTURE
    begin_stage("codec cut by the reset");
    occ_setup(folder);
    arm_stop(domain, pattern, 1);
    vectors_cut = 4;
    run_vectors(folder);
    vectors_cut = -1;
    occ_stage_open = 1'b0;
    if (!clock_held[domain]) begin
      mismatch($sformatf("domain %0d never pulsed in the capture of pattern %0d", domain, pattern));
      return;
    end
    check_value("acknowledges before the reset", 64'(pattern), 64'(occ_captures_seen));
    end_stage();

    // RESET
    // Both codec pins and the clock controller's rst_n fall on one edge and are
    // held for 20 clocks, four cycles of the slowest running domain clock.
    begin_stage("reset with the clock stopped");
    held_watch = domain;
    @(posedge clk);
    rst_n     <= 1'b0;
    presetn   <= 1'b0;
    occ_rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    rst_n     <= 1'b1;
    presetn   <= 1'b1;
    occ_rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // The stopped domain cannot report closed, so it is lost while joining.
    occ_poll_status(16'h0F00, 16'h0000, data);
    check_value("STATUS with the clock stopped: scan enables, joining, held, acknowledge, busy",
                64'({~held, 4'h0, held, 4'h0}), 64'(data & 32'hFFF6));
    check_value("STATUS test mode", 64'h1, 64'(data[0]));
    occ_read(OCC_ADDR_ERR, data);
    check_value("clock controller ERR with the clock stopped", 64'(held), 64'(data));
    occ_read(OCC_ADDR_CAPTURES, data);
    check_value("CAPTURES counted before the reset", 64'(pattern),
                64'(data - 32'(occ_captures_base)));
    if (pattern > 0) begin
      occ_read(OCC_ADDR_LATENCY, data);
      check_value("LATENCY kept through the reset", 64'(occ_last_latency), 64'(data));
    end
    repeat (16) @(posedge clk);
    held_watch = -1;
    end_stage();

    // RESTART
    begin_stage("clock restart");
    clock_held[domain] = 1'b0;
    occ_poll_status(16'hFFF6, 16'hF000, data);
    check_value("STATUS after the restart: scan enables, joining, held, acknowledge, busy",
                64'h0000_F000, 64'(data & 32'hFFF6));
    @(negedge clk);
    check_value("dom_scan_en after the restart", 64'({NDOM{1'b1}}), 64'(dom_scan_en));
    occ_read(OCC_ADDR_ERR, data);
    check_value("clock controller ERR after the restart", 64'(held), 64'(data));
    end_stage();

    // FRESH STREAM
    begin_stage("codec after the reset");
    occ_setup(folder);
    run_vectors(folder);
    occ_finish();
    end_stage();
  endtask

  // CLOCK LOST FOR GOOD IN A CAPTURE
  // lost.hex gives the domain, the pattern and the pulses before the stop.
  task automatic clock_lost_flow(input string folder);
    logic [31:0] lost[3];
    if (!load_file({folder, "/lost.hex"}, 3, 3)) return;
    $readmemh({folder, "/lost.hex"}, lost, 0, 2);
    if (lost[0] >= NDOM) begin
      mismatch($sformatf("lost.hex names domain %0d", lost[0]));
      return;
    end
    begin_stage("codec with a lost clock");
    occ_setup(folder);
    arm_stop(int'(lost[0]), int'(lost[1]), int'(lost[2]));
    run_vectors(folder);
    if (!clock_held[lost[0]]) mismatch($sformatf("the clock of domain %0d never stopped", lost[0]));
    occ_finish(int'(lost[0]));
    end_stage();
  endtask

  // CONTROLLER RESET IN A CAPTURE HANDSHAKE
  // The clock controller is not reset. The raised request stays high, so it
  // is captured and acknowledged, and a second run must then pass.
  task automatic lbist_reset_flow(input string folder);
    begin_stage("controller reset in a capture");
    occ_setup(folder);
    run_lbist(folder, 1'b1);
    occ_finish();
    end_stage();

    begin_stage("controller after the reset");
    occ_setup(folder);
    run_lbist(folder);
    occ_finish();
    end_stage();
  endtask
