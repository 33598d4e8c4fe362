module tb_gd_diag_decoder;

  parameter integer M = 9;

  localparam integer MAX_CASES = 200000;
  localparam integer CLASSES = 6;
  localparam integer CLASS_DOUBLE = 1;
  localparam integer CLASS_DIRECTED = 5;
  localparam integer STALL_PERCENT = 30;
  localparam integer MAX_REPORTS = 10;

  // CASE FIELDS
  // [8:0] S1, [17:9] S3, [26:18] N, [35:27] chain a, [44:36] chain b, [46:45] kind, [49:47] class
  logic [63:0] cases[MAX_CASES];
  logic [31:0] case_count[1];
  int num_cases;
  string vectors;
  string record_path;
  int record_file = 0;  // open only with +records

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // SYNDROME SOURCE
  int issue_index;
  logic dq_valid;
  logic [19:0] dq_pattern;
  logic [12:0] dq_cycle;
  logic [M-1:0] dq_s1;
  logic [M-1:0] dq_s3;
  logic [8:0] dq_chains;
  logic dd_pop;
  logic [63:0] issue_case;

  assign issue_case = (issue_index < num_cases) ? cases[issue_index] : 64'd0;
  assign dq_valid = rst_n && (issue_index < num_cases);
  assign dq_s1 = issue_case[M-1:0];
  assign dq_s3 = issue_case[9+:M];
  assign dq_chains = issue_case[26:18];
  assign dq_pattern = issue_index[19:0];
  assign dq_cycle = 13'(issue_index * 7);

  // FAIL LOG SIDE
  logic fl_ready;
  logic dd_rec_valid;
  logic [1:0] dd_rec_kind;
  logic [19:0] dd_rec_pattern;
  logic [12:0] dd_rec_cycle;
  logic [8:0] dd_rec_chain_a;
  logic [8:0] dd_rec_chain_b;
  logic dd_busy;
  logic stall_enable;

  gd_diag_decoder #(
      .M(M)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dq_valid      (dq_valid),
      .dq_pattern    (dq_pattern),
      .dq_cycle      (dq_cycle),
      .dq_s1         (dq_s1),
      .dq_s3         (dq_s3),
      .dq_chains     (dq_chains),
      .dd_pop        (dd_pop),
      .fl_ready      (fl_ready),
      .dd_rec_valid  (dd_rec_valid),
      .dd_rec_kind   (dd_rec_kind),
      .dd_rec_pattern(dd_rec_pattern),
      .dd_rec_cycle  (dd_rec_cycle),
      .dd_rec_chain_a(dd_rec_chain_a),
      .dd_rec_chain_b(dd_rec_chain_b),
      .dd_busy       (dd_busy)
  );

  // Doubles run with an always-ready log to measure the issue rate, every other class with random stalls.
  int check_index;
  logic [63:0] check_case;

  assign check_case = (check_index < num_cases) ? cases[check_index] : 64'd0;
  assign stall_enable = (int'(check_case[49:47]) != CLASS_DOUBLE) || (int'(issue_case[49:47]) != CLASS_DOUBLE);

  always @(negedge clk) begin
    fl_ready <= !stall_enable || (($urandom % 100) >= STALL_PERCENT);
  end

  // SCOREBOARD
  int errors;
  int records;
  int cycles;
  int checked[CLASSES];
  int kinds[4];
  int last_pop;
  int bubbles;

  task automatic report(input string text);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR case %0d: %s", check_index, text);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      cycles <= cycles + 1;
      if (dd_pop) begin
        if (!dq_valid) report("pop without a syndrome");
        // An always-ready log must see the next syndrome taken exactly eight clocks after the last.
        if (!stall_enable && last_pop >= 0 && cycles - last_pop != 8) bubbles <= bubbles + 1;
        last_pop <= cycles;
        issue_index <= issue_index + 1;
      end
      if (dd_rec_valid && fl_ready) begin
        records <= records + 1;
        check_index <= check_index + 1;
        if (record_file != 0)
          $fdisplay(
              record_file,
              "%05h %0d %03h %03h",
              dd_rec_pattern,
              dd_rec_kind,
              dd_rec_chain_a,
              dd_rec_chain_b
          );
        if (check_index >= num_cases) begin
          report("record without a syndrome");
        end else begin
          checked[check_case[49:47]] <= checked[check_case[49:47]] + 1;
          kinds[dd_rec_kind] <= kinds[dd_rec_kind] + 1;
          if (dd_rec_kind != check_case[46:45] || dd_rec_chain_a != check_case[35:27] ||
              dd_rec_chain_b != check_case[44:36]) begin
            report($sformatf(
                   "S1 %h S3 %h N %0d: record kind %0d chains %0d %0d, expected kind %0d chains %0d %0d",
                   check_case[8:0],
                   check_case[17:9],
                   check_case[26:18],
                   dd_rec_kind,
                   dd_rec_chain_a,
                   dd_rec_chain_b,
                   check_case[46:45],
                   check_case[35:27],
                   check_case[44:36]
                   ));
          end
          if (dd_rec_pattern != check_index[19:0] || dd_rec_cycle != 13'(check_index * 7)) begin
            report($sformatf("record tags %0d %0d", dd_rec_pattern, dd_rec_cycle));
          end
          if (int'(check_case[49:47]) == CLASS_DIRECTED &&
              (check_case[8:0] != 9'h00e || check_case[17:9] != 9'h006 ||
               dd_rec_kind != 2'd2 || dd_rec_chain_a != 9'd7 || dd_rec_chain_b != 9'd8)) begin
            report(
                "chains 7 and 8 must give S1 = alpha^11 (e), S3 = alpha^5 (6) and a record of 7 and 8");
          end
        end
      end
    end
  end

  // RUN
  initial begin
    int timeout;
    if (!$value$plusargs("vectors=%s", vectors))
      $fatal(1, "FAIL diag_decoder_m%0d: no +vectors", M);
    $readmemh({vectors, "/count.hex"}, case_count);
    num_cases = int'(case_count[0]);
    if (num_cases <= 0 || num_cases > MAX_CASES) begin
      $display("FAIL diag_decoder_m%0d: bad case count %0d", M, num_cases);
      $finish;
    end
    $readmemh({vectors, "/cases.hex"}, cases, 0, num_cases - 1);
    if ($value$plusargs("records=%s", record_path)) begin
      record_file = $fopen(record_path, "w");
      if (record_file == 0) $fatal(1, "FAIL diag_decoder_m%0d: cannot write %s", M, record_path);
    end
    issue_index = 0;
    check_index = 0;
    errors = 0;
    records = 0;
    cycles = 0;
    last_pop = -1;
    bubbles = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    timeout = 16 * num_cases + 1000;
    while (check_index < num_cases && cycles < timeout) @(posedge clk);
    repeat (40) @(posedge clk);
    if (check_index < num_cases) report($sformatf("timeout after %0d cycles", cycles));
    if (dd_busy || dd_rec_valid) report("decoder still busy after the last record");

    $display("diag_decoder_m%0d: %0d cases, %0d records in %0d cycles", M, num_cases, records,
             cycles);
    $display("  singles %0d, doubles %0d, three %0d, four %0d, short N %0d, directed %0d",
             checked[0], checked[1], checked[2], checked[3], checked[4], checked[5]);
    $display("  kinds: one %0d, two %0d, more %0d, clean %0d, issue gaps above 8 while ready %0d",
             kinds[1], kinds[2], kinds[3], kinds[0], bubbles);
    if (kinds[0] != 0) errors++;
    if (bubbles != 0) errors++;
    if (records != num_cases) errors++;
    if (record_file != 0) $fclose(record_file);
    if (errors == 0) $display("PASS diag_decoder_m%0d", M);
    else $display("FAIL diag_decoder_m%0d: %0d errors", M, errors);
    $finish;
  end

endmodule
