module tb_gd_mb_bira;

  parameter integer ADDR_W = 11;

  `include "gd_mb_params.vh"

  localparam integer CLASSES = 12;
  localparam integer MAX_REPORTS = 10;

  typedef struct packed {
    logic [MB_ROW_W-1:0]  row;
    logic [MB_PHYS_W-1:0] bits;
  } word_t;

  string class_names[CLASSES] = '{
      "empty",
      "random",
      "wide",
      "stuck_column",
      "dead_row",
      "mix",
      "one_order",
      "one_short",
      "spare_column",
      "live",
      "fresh_over_live",
      "long"
  };

  logic clk = 1'b0;

  always #1 clk = ~clk;

  // CURRENT CYCLE
  // Fields of the line in force this cycle. The next line is read at the rising edge.
  int                   line_stream;
  int                   line_kind;
  logic                 line_reset = 1'b0;
  logic                 line_init = 1'b0;
  logic                 line_fresh;
  logic [ MB_REP_W-1:0] line_live;
  logic                 line_valid = 1'b0;
  logic                 line_raw;
  logic [ MB_ROW_W-1:0] line_row;
  logic [MB_PHYS_W-1:0] line_bits;
  logic                 line_check = 1'b0;
  logic                 line_any;
  logic                 line_ok;
  logic [ MB_REP_W-1:0] line_solution;
  logic [ MB_REP_W-1:0] line_mask;
  logic                 running = 1'b0;

  logic                 rst_n;
  logic                 bira_any_fail;
  logic                 bira_ok;
  logic [ MB_REP_W-1:0] bira_solution;

  assign rst_n = running && !line_reset;

  gd_mb_bira #(
      .ADDR_W(ADDR_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_bira_init (running && line_init),
      .seq_fresh     (line_fresh),
      .rep_live      (line_live),
      .col_fail_valid(running && line_valid),
      .col_fail_raw  (line_raw),
      .col_fail_row  (line_row),
      .col_fail_bits (line_bits),
      .bira_any_fail (bira_any_fail),
      .bira_ok       (bira_ok),
      .bira_solution (bira_solution)
  );

  // REPAIR SET HELPERS
  // Invalid entries are shown in parentheses.
  function automatic string entry_text(input string letter, input logic valid, input int value);
    return valid ? $sformatf(" %s%0d", letter, value) : $sformatf(" (%s%0d)", letter, value);
  endfunction

  function automatic string set_text(input logic [MB_REP_W-1:0] set);
    return {
      "rows",
      entry_text("r", set[MB_REP_ROW0_V], int'(set[MB_REP_ROW0+:MB_ROW_W])),
      entry_text("r", set[MB_REP_ROW1_V], int'(set[MB_REP_ROW1+:MB_ROW_W])),
      " columns",
      entry_text("c", set[MB_REP_COL0_V], int'(set[MB_REP_COL0+:MB_COL_W])),
      entry_text("c", set[MB_REP_COL1_V], int'(set[MB_REP_COL1+:MB_COL_W]))
    };
  endfunction

  function automatic int set_size(input logic [MB_REP_W-1:0] set);
    return int'(set[MB_REP_ROW0_V]) + int'(set[MB_REP_ROW1_V]) + int'(set[MB_REP_COL0_V]) +
        int'(set[MB_REP_COL1_V]);
  endfunction

  function automatic logic covered(input logic [MB_REP_W-1:0] set, input word_t word);
    logic [MB_PHYS_W-1:0] skip;
    skip = '0;
    if (set[MB_REP_ROW0_V] && set[MB_REP_ROW0+:MB_ROW_W] == word.row) return 1'b1;
    if (set[MB_REP_ROW1_V] && set[MB_REP_ROW1+:MB_ROW_W] == word.row) return 1'b1;
    if (set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] <= MB_COL_LAST)
      skip[set[MB_REP_COL0+:MB_COL_W]] = 1'b1;
    if (set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] <= MB_COL_LAST)
      skip[set[MB_REP_COL1+:MB_COL_W]] = 1'b1;
    return (word.bits & ~skip) == '0;
  endfunction

  // SCOREBOARD
  word_t words[$];
  int errors;
  int reports;
  int streams;
  int checked_streams;
  int taken;
  int cycles;
  bit stream_failed;
  bit stream_checked;
  int class_streams[CLASSES];
  int class_failed[CLASSES];
  int outcomes[3];

  task automatic report(input string text);
    errors++;
    if (reports < MAX_REPORTS) begin
      reports++;
      $display("ERROR stream %0d (%s) fresh %0d live %h: %s", line_stream, class_names[line_kind],
               line_fresh, line_live, text);
    end
  endtask

  task automatic check_stream();
    string expected;
    string seen;
    int outcome;
    int seen_size;
    int expected_size;
    expected = line_ok ? set_text(line_solution) : "";
    seen = set_text(bira_solution);
    if (bira_any_fail !== line_any || bira_ok !== line_ok ||
        ((bira_solution ^ line_solution) & line_mask) !== '0) begin
      if (!stream_failed) begin
        class_failed[line_kind]++;
        report($sformatf(
               "expected any %0d ok %0d %s, seen any %b ok %b %s (%h)",
               line_any,
               line_ok,
               expected,
               bira_any_fail,
               bira_ok,
               seen,
               bira_solution
               ));
      end
      stream_failed = 1;
    end
    if (stream_checked) return;
    stream_checked = 1;
    checked_streams++;
    class_streams[line_kind]++;
    outcome = !line_any ? 0 : line_ok ? 1 : 2;
    outcomes[outcome]++;

    // The solution seen must repair the stream with the fewest spares of the six analyzers,
    // wherever it places its entries.
    if (bira_ok === 1'b1 && line_ok) begin
      foreach (words[i]) begin
        if (!covered(bira_solution, words[i])) begin
          report($sformatf(
                 "solution %s leaves row %0d bits %h open", seen, words[i].row, words[i].bits));
          break;
        end
      end
      seen_size = set_size(bira_solution);
      expected_size = set_size(line_solution);
      if (seen_size != expected_size)
        report($sformatf(
               "solution %s has %0d entries, the fewest is %0d", seen, seen_size, expected_size));
    end
  endtask

  always @(posedge clk) begin
    if (running) begin
      cycles <= cycles + 1;
      if (line_init) begin
        words.delete();
        streams++;
        stream_failed  = 0;
        stream_checked = 0;
      end
      if (line_check) check_stream();
      if (line_valid && line_raw && !line_reset) begin
        words.push_back('{row: line_row, bits: line_bits});
        taken++;
      end
    end
  end

  // LINE READER
  int   file;
  logic loading = 1'b0;
  logic done = 1'b0;

  task automatic next_line();
    logic [63:0] field[15];
    int count;
    count = 0;
    for (int i = 0; i < 15; i++) count += $fscanf(file, "%h", field[i]);
    if (count != 15) begin
      done       <= 1'b1;
      line_init  <= 1'b0;
      line_valid <= 1'b0;
      line_check <= 1'b0;
      return;
    end
    line_stream   <= int'(field[0]);
    line_kind     <= int'(field[1]) % CLASSES;
    line_reset    <= field[2][0];
    line_init     <= field[3][0];
    line_fresh    <= field[4][0];
    line_live     <= field[5][MB_REP_W-1:0];
    line_valid    <= field[6][0];
    line_raw      <= field[7][0];
    line_row      <= field[8][MB_ROW_W-1:0];
    line_bits     <= field[9][MB_PHYS_W-1:0];
    line_check    <= field[10][0];
    line_any      <= field[11][0];
    line_ok       <= field[12][0];
    line_solution <= field[13][MB_REP_W-1:0];
    line_mask     <= field[14][MB_REP_W-1:0];
  endtask

  always @(posedge clk) if (loading && !done) next_line();

  // RUN
  initial begin
    string path;
    string name;
    int expected_streams;
    name = $sformatf("mb_bira_addr%0d", ADDR_W);
    if (!$value$plusargs("streams=%s", path)) $fatal(1, "FAIL %s: no +streams", name);
    if (!$value$plusargs("count=%d", expected_streams)) $fatal(1, "FAIL %s: no +count", name);
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "FAIL %s: cannot read %s", name, path);
    errors = 0;
    reports = 0;
    streams = 0;
    checked_streams = 0;
    taken = 0;
    cycles = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    loading = 1'b1;
    @(negedge clk);
    running = 1'b1;

    wait (done);
    @(posedge clk);
    running = 1'b0;
    $fclose(file);

    $display("%s: %0d streams, %0d checked, %0d raw words taken in %0d cycles", name, streams,
             checked_streams, taken, cycles);
    $display("  expected outcomes: no fail %0d, repaired %0d, unrepairable %0d", outcomes[0],
             outcomes[1], outcomes[2]);
    for (int k = 0; k < CLASSES; k++) begin
      $display("  %s: %0d streams, %0d failed", class_names[k], class_streams[k], class_failed[k]);
    end
    if (streams != expected_streams || checked_streams != expected_streams) begin
      $display("ERROR %0d streams read and %0d checked, %0d in the file", streams, checked_streams,
               expected_streams);
      errors++;
    end
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, errors);
    $finish;
  end

endmodule
