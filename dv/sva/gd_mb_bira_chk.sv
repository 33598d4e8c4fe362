// Bound assertions of the redundancy analyzer: set legality, growth, coverage and the choice.
module gd_mb_bira_chk #(
    parameter integer ADDR_W = 11
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           seq_bira_init,
    input logic                           seq_fresh,
    input logic [      2*(ADDR_W-2)+15:0] rep_live,
    input logic                           col_fail_valid,
    input logic                           col_fail_raw,
    input logic [             ADDR_W-3:0] col_fail_row,
    input logic [                   37:0] col_fail_bits,
    input logic                           bira_any_fail,
    input logic                           bira_ok,
    input logic [      2*(ADDR_W-2)+15:0] bira_solution,
    input logic [6*(2*(ADDR_W-2)+16)-1:0] analyzer_set,
    input logic [                   23:0] analyzer_order,
    input logic [                   17:0] analyzer_left,
    input logic [                    5:0] analyzer_failed
);

  `include "gd_mb_params.vh"

  localparam integer ORDER_LEN = 4;
  localparam integer LEFT_W = 3;
  localparam integer ROWS = 1 << MB_ROW_W;
  localparam integer SHADOW_ADDR_MAX = 6;  // the exhaustive checks run up to 16 rows

  // The reset disables the properties and clears the shadow, and is never sampled as data.
  /* verilator lint_off SYNCASYNCNET */

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SET FIELDS
  function automatic logic [MB_PHYS_W-1:0] column_mask(input logic [MB_REP_W-1:0] set);
    column_mask = '0;
    if (set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] <= MB_COL_LAST)
      column_mask[set[MB_REP_COL0+:MB_COL_W]] = 1'b1;
    if (set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] <= MB_COL_LAST)
      column_mask[set[MB_REP_COL1+:MB_COL_W]] = 1'b1;
  endfunction

  function automatic logic row_in_set(input logic [MB_REP_W-1:0] set,
                                      input logic [MB_ROW_W-1:0] row);
    row_in_set = (set[MB_REP_ROW0_V] && set[MB_REP_ROW0+:MB_ROW_W] == row) ||
        (set[MB_REP_ROW1_V] && set[MB_REP_ROW1+:MB_ROW_W] == row);
  endfunction

  function automatic logic covers(input logic [MB_REP_W-1:0] set, input logic [MB_ROW_W-1:0] row,
                                  input logic [MB_PHYS_W-1:0] bits);
    covers = row_in_set(set, row) || (bits & ~column_mask(set)) == '0;
  endfunction

  function automatic logic columns_legal(input logic [MB_REP_W-1:0] set);
    columns_legal = !(set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] > MB_COL_LAST) &&
        !(set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] > MB_COL_LAST) &&
        !(set[MB_REP_COL0_V] && set[MB_REP_COL1_V] &&
          set[MB_REP_COL0+:MB_COL_W] == set[MB_REP_COL1+:MB_COL_W]);
  endfunction

  // Every valid entry of the old set is still valid and unchanged.
  function automatic logic grown_from(input logic [MB_REP_W-1:0] set,
                                      input logic [MB_REP_W-1:0] old);
    grown_from = 1'b1;
    if (old[MB_REP_ROW0_V])
      grown_from &= set[MB_REP_ROW0_V] && set[MB_REP_ROW0+:MB_ROW_W] == old[MB_REP_ROW0+:MB_ROW_W];
    if (old[MB_REP_ROW1_V])
      grown_from &= set[MB_REP_ROW1_V] && set[MB_REP_ROW1+:MB_ROW_W] == old[MB_REP_ROW1+:MB_ROW_W];
    if (old[MB_REP_COL0_V])
      grown_from &= set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] == old[MB_REP_COL0+:MB_COL_W];
    if (old[MB_REP_COL1_V])
      grown_from &= set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] == old[MB_REP_COL1+:MB_COL_W];
  endfunction

  function automatic int unsigned entries(input logic [MB_REP_W-1:0] set);
    entries = $countones({set[MB_REP_ROW0_V], set[MB_REP_ROW1_V], set[MB_REP_COL0_V],
                          set[MB_REP_COL1_V]});
  endfunction

  function automatic int unsigned free_rows(input logic [MB_REP_W-1:0] set);
    free_rows = 2 - $countones({set[MB_REP_ROW0_V], set[MB_REP_ROW1_V]});
  endfunction

  function automatic int unsigned free_cols(input logic [MB_REP_W-1:0] set);
    free_cols = 2 - $countones({set[MB_REP_COL0_V], set[MB_REP_COL1_V]});
  endfunction

  // WORD AND START SET
  logic                taken;
  logic [MB_REP_W-1:0] start_set;

  assign taken = col_fail_valid && col_fail_raw;
  assign start_set = seq_fresh ? '0 : rep_live;

  // REFERENCE CHOICE
  // The lowest-numbered analyzer of the smallest count, searched count by count.
  logic [MB_REP_W-1:0] reference_solution;
  logic                reference_found;

  always_comb begin
    reference_solution = '0;
    reference_found = 1'b0;
    for (int count = 0; count <= 4; count++) begin
      for (int n = 0; n < MB_ORDERS; n++) begin
        if (!reference_found && !analyzer_failed[n] && entries(
                analyzer_set[n*MB_REP_W+:MB_REP_W]
            ) == count) begin
          reference_solution = analyzer_set[n*MB_REP_W+:MB_REP_W];
          reference_found = 1'b1;
        end
      end
    end
  end

  // OUTPUTS
  a_ok :
  assert property (bira_ok == !(&analyzer_failed));

  a_choice :
  assert property (bira_ok |-> bira_solution == reference_solution);

  a_solution_legal :
  assert property (bira_ok |-> columns_legal(bira_solution));

  a_any_fail_init :
  assert property (seq_bira_init |=> !bira_any_fail);

  a_any_fail_word :
  assert property (taken && !seq_bira_init |=> bira_any_fail);

  a_any_fail_hold :
  assert property (!taken && !seq_bira_init |=> $stable(bira_any_fail));

  a_hold_without_word :
  assert property (!taken && !seq_bira_init |=> $stable(
      analyzer_set
  ) && $stable(
      analyzer_order
  ) && $stable(
      analyzer_left
  ) && $stable(
      analyzer_failed
  ));

  // PREVIOUS CYCLE
  // The per-analyzer properties compare with these copies rather than call $past. In a
  // generate loop the simulator shares one sampled value of $past between the iterations.
  logic                          past_valid_q;
  logic                          init_prev_q;
  logic                          taken_prev_q;
  logic [          MB_ROW_W-1:0] row_prev_q;
  logic [         MB_PHYS_W-1:0] bits_prev_q;
  logic [          MB_REP_W-1:0] start_prev_q;
  logic [MB_ORDERS*MB_REP_W-1:0] set_prev_q;
  logic [         MB_ORDERS-1:0] failed_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_valid_q <= 1'b0;
    else past_valid_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    init_prev_q   <= seq_bira_init;
    taken_prev_q  <= taken;
    row_prev_q    <= col_fail_row;
    bits_prev_q   <= col_fail_bits;
    start_prev_q  <= start_set;
    set_prev_q    <= analyzer_set;
    failed_prev_q <= analyzer_failed;
  end

  // PER ANALYZER
  genvar n;
  generate
    for (n = 0; n < MB_ORDERS; n = n + 1) begin : g_order
      logic [MB_REP_W-1:0] set;
      logic [MB_REP_W-1:0] set_prev;
      logic [ORDER_LEN-1:0] order;
      logic [LEFT_W-1:0] left;
      logic failed;
      logic failed_prev;
      logic update;
      int unsigned rows_left;
      int unsigned cols_left;

      assign set = analyzer_set[n*MB_REP_W+:MB_REP_W];
      assign set_prev = set_prev_q[n*MB_REP_W+:MB_REP_W];
      assign order = analyzer_order[n*ORDER_LEN+:ORDER_LEN];
      assign left = analyzer_left[n*LEFT_W+:LEFT_W];
      assign failed = analyzer_failed[n];
      assign failed_prev = failed_prev_q[n];
      assign update = past_valid_q && !init_prev_q;

      always_comb begin
        rows_left = 0;
        cols_left = 0;
        for (int i = 0; i < ORDER_LEN; i++) begin
          if (i < left && order[i]) cols_left++;
          if (i < left && !order[i]) rows_left++;
        end
      end

      a_columns_legal :
      assert property (columns_legal(set));

      a_order_matches_free_entries :
      assert property (rows_left == free_rows(set) && cols_left == free_cols(set));

      a_init :
      assert property (past_valid_q && init_prev_q |-> set == start_prev_q && !failed);

      a_set_grows :
      assert property (update |-> grown_from(set, set_prev));

      a_failed_sticky :
      assert property (update && failed_prev |-> failed);

      a_failed_keeps_set :
      assert property (update && failed_prev |-> set == set_prev);

      a_word_covered :
      assert property (update && taken_prev_q |-> failed || covers(set, row_prev_q, bits_prev_q));

      c_fails :
      cover property (update && !failed_prev && failed);

      c_four_entries :
      cover property (!failed && entries(set) == 4);
    end
  endgenerate

  // EXHAUSTIVE CHECKS OF THE REDUCED BUILD
  // Every fail word since init is kept as a per-row union of failing columns. A word is covered
  // exactly when its row is repaired or its columns are, so the union loses nothing.
  generate
    if (ADDR_W <= SHADOW_ADDR_MAX) begin : g_shadow
      logic [MB_PHYS_W-1:0] shadow_q                             [ROWS];
      logic [ MB_REP_W-1:0] shadow_start_q;
      logic                 repairable;
      logic [  MB_ORDERS:0] covers_all;  // bit 6 is the solution

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int r = 0; r < ROWS; r++) shadow_q[r] <= '0;
          shadow_start_q <= '0;
        end else if (seq_bira_init) begin
          for (int r = 0; r < ROWS; r++) shadow_q[r] <= '0;
          shadow_start_q <= start_set;
        end else if (taken) begin
          shadow_q[col_fail_row] <= shadow_q[col_fail_row] | col_fail_bits;
        end
      end

      always_comb begin
        covers_all = '1;
        for (int r = 0; r < ROWS; r++) begin
          for (int i = 0; i < MB_ORDERS; i++) begin
            if (!covers(analyzer_set[i*MB_REP_W+:MB_REP_W], r[MB_ROW_W-1:0], shadow_q[r]))
              covers_all[i] = 1'b0;
          end
          if (!covers(bira_solution, r[MB_ROW_W-1:0], shadow_q[r])) covers_all[MB_ORDERS] = 1'b0;
        end
      end

      // Some extension of the start set by free rows, then free columns, covers every word.
      // Row choices a and b run to ROWS, which stands for no row.
      always_comb begin
        logic [MB_PHYS_W-1:0] columns;
        int unsigned extra_rows;
        repairable = 1'b0;
        for (int a = 0; a <= ROWS; a++) begin
          for (int b = a; b <= ROWS; b++) begin
            extra_rows = int'(a < ROWS) + int'(b < ROWS && b != a);
            if (extra_rows <= free_rows(shadow_start_q)) begin
              columns = '0;
              for (int r = 0; r < ROWS; r++) begin
                if (r != a && r != b && !row_in_set(shadow_start_q, r[MB_ROW_W-1:0]))
                  columns |= shadow_q[r];
              end
              columns &= ~column_mask(shadow_start_q);
              if ($countones(columns) <= free_cols(shadow_start_q)) repairable = 1'b1;
            end
          end
        end
      end

      for (n = 0; n < MB_ORDERS; n = n + 1) begin : g_order
        a_covers_every_word :
        assert property (!analyzer_failed[n] |-> covers_all[n]);
      end

      a_solution_covers_every_word :
      assert property (bira_ok |-> covers_all[MB_ORDERS]);

      a_repairable_found :
      assert property (bira_ok == repairable);

      c_unrepairable :
      cover property (!repairable && bira_any_fail);
    end
  endgenerate

  // COVER POINTS
  c_two_columns :
  cover property (taken && !seq_bira_init && $countones(col_fail_bits) == 2);

  c_repaired_from_live :
  cover property (bira_ok && bira_any_fail && bira_solution != '0 && !seq_fresh);

  c_back_to_back :
  cover property (taken ##1 taken);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_mb_bira gd_mb_bira_chk #(
    .ADDR_W(ADDR_W)
) u_mb_bira_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_bira_init  (seq_bira_init),
    .seq_fresh      (seq_fresh),
    .rep_live       (rep_live),
    .col_fail_valid (col_fail_valid),
    .col_fail_raw   (col_fail_raw),
    .col_fail_row   (col_fail_row),
    .col_fail_bits  (col_fail_bits),
    .bira_any_fail  (bira_any_fail),
    .bira_ok        (bira_ok),
    .bira_solution  (bira_solution),
    .analyzer_set   (analyzer_set),
    .analyzer_order (analyzer_order),
    .analyzer_left  (analyzer_left),
    .analyzer_failed(analyzer_failed)
);
