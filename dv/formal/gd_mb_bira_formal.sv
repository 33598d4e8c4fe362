// Completeness and soundness of the redundancy analyzer of the reduced build.
module gd_mb_bira_formal (
    input wire        clk,
    input wire        init_in,
    input wire        fresh_in,
    input wire [21:0] live_in,
    input wire [21:0] candidate_in,   // taken at each init
    input wire        fail_valid_in,
    input wire        fail_raw_in,
    input wire [ 2:0] fail_row_in,
    input wire [37:0] fail_bits_in,
    input wire        track_in        // keep this word for the coverage check
);

  localparam integer ADDR_W = 5;

  `include "gd_mb_params.vh"

  localparam integer ORDER_LEN = 4;
  localparam integer LEFT_W = 3;

  // SET FUNCTIONS
  function automatic [MB_PHYS_W-1:0] column_mask;
    input [MB_REP_W-1:0] set;
    begin
      column_mask = {MB_PHYS_W{1'b0}};
      if (set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] <= MB_COL_LAST)
        column_mask = column_mask | ({{MB_PHYS_W - 1{1'b0}}, 1'b1} << set[MB_REP_COL0+:MB_COL_W]);
      if (set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] <= MB_COL_LAST)
        column_mask = column_mask | ({{MB_PHYS_W - 1{1'b0}}, 1'b1} << set[MB_REP_COL1+:MB_COL_W]);
    end
  endfunction

  function automatic row_in_set;
    input [MB_REP_W-1:0] set;
    input [MB_ROW_W-1:0] row;
    begin
      row_in_set = (set[MB_REP_ROW0_V] && set[MB_REP_ROW0+:MB_ROW_W] == row) ||
          (set[MB_REP_ROW1_V] && set[MB_REP_ROW1+:MB_ROW_W] == row);
    end
  endfunction

  function automatic covers;
    input [MB_REP_W-1:0] set;
    input [MB_ROW_W-1:0] row;
    input [MB_PHYS_W-1:0] bits;
    begin
      covers = row_in_set(set, row) || (bits & ~column_mask(set)) == {MB_PHYS_W{1'b0}};
    end
  endfunction

  function automatic columns_legal;
    input [MB_REP_W-1:0] set;
    begin
      columns_legal = !(set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] > MB_COL_LAST) &&
          !(set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] > MB_COL_LAST) &&
          !(set[MB_REP_COL0_V] && set[MB_REP_COL1_V] &&
            set[MB_REP_COL0+:MB_COL_W] == set[MB_REP_COL1+:MB_COL_W]);
    end
  endfunction

  // Every valid entry of the base is valid and equal in the set.
  function automatic holds_entries;
    input [MB_REP_W-1:0] set;
    input [MB_REP_W-1:0] base;
    begin
      holds_entries = (!base[MB_REP_ROW0_V] || (set[MB_REP_ROW0_V] &&
                       set[MB_REP_ROW0+:MB_ROW_W] == base[MB_REP_ROW0+:MB_ROW_W])) &&
          (!base[MB_REP_ROW1_V] || (set[MB_REP_ROW1_V] &&
           set[MB_REP_ROW1+:MB_ROW_W] == base[MB_REP_ROW1+:MB_ROW_W])) &&
          (!base[MB_REP_COL0_V] || (set[MB_REP_COL0_V] &&
           set[MB_REP_COL0+:MB_COL_W] == base[MB_REP_COL0+:MB_COL_W])) &&
          (!base[MB_REP_COL1_V] || (set[MB_REP_COL1_V] &&
           set[MB_REP_COL1+:MB_COL_W] == base[MB_REP_COL1+:MB_COL_W]));
    end
  endfunction

  // The valid rows and columns of the set are among those of the outer set.
  function automatic contained_in;
    input [MB_REP_W-1:0] set;
    input [MB_REP_W-1:0] outer;
    begin
      contained_in = (!set[MB_REP_ROW0_V] || row_in_set(outer, set[MB_REP_ROW0+:MB_ROW_W])) &&
          (!set[MB_REP_ROW1_V] || row_in_set(outer, set[MB_REP_ROW1+:MB_ROW_W])) &&
          (column_mask(set) & ~column_mask(outer)) == {MB_PHYS_W{1'b0}};
    end
  endfunction

  function automatic [1:0] valid_rows;
    input [MB_REP_W-1:0] set;
    begin
      valid_rows = {1'b0, set[MB_REP_ROW0_V]} + {1'b0, set[MB_REP_ROW1_V]};
    end
  endfunction

  function automatic [1:0] valid_cols;
    input [MB_REP_W-1:0] set;
    begin
      valid_cols = {1'b0, set[MB_REP_COL0_V]} + {1'b0, set[MB_REP_COL1_V]};
    end
  endfunction

  // Order n without the spent spares, next entry in bit 0: an entry is kept when more R
  // entries, or more C entries, than were spent stand at or before it.
  function automatic [ORDER_LEN-1:0] order_rest;
    input [ORDER_LEN-1:0] order;
    input [1:0] rows_spent;
    input [1:0] cols_spent;
    reg [2:0] rows_seen;
    reg [2:0] cols_seen;
    reg [ORDER_LEN-1:0] kept;
    integer i;
    begin
      rows_seen = 3'd0;
      cols_seen = 3'd0;
      for (i = 0; i < ORDER_LEN; i = i + 1) begin
        if (order[i]) cols_seen = cols_seen + 3'd1;
        else rows_seen = rows_seen + 3'd1;
        kept[i] = order[i] ? (cols_seen > {1'b0, cols_spent}) : (rows_seen > {1'b0, rows_spent});
      end
      order_rest = {ORDER_LEN{1'b0}};
      for (i = ORDER_LEN - 1; i >= 0; i = i - 1) begin
        if (kept[i]) order_rest = {order_rest[ORDER_LEN-2:0], order[i]};
      end
    end
  endfunction

  function automatic [LEFT_W-1:0] count_entries;
    input [ORDER_LEN-1:0] order;
    input [LEFT_W-1:0] length;
    input kind;  // 0 for R, 1 for C
    integer i;
    begin
      count_entries = {LEFT_W{1'b0}};
      for (i = 0; i < ORDER_LEN; i = i + 1) begin
        if (i < length && order[i] == kind) count_entries = count_entries + 3'd1;
      end
    end
  endfunction

  function automatic [ORDER_LEN-1:0] first_entries;
    input [LEFT_W-1:0] count;
    begin
      first_entries = ~({ORDER_LEN{1'b1}} << count);
    end
  endfunction

  // RESET
  // One cycle of reset, during which the first candidate is taken.
  reg rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // DESIGN UNDER TEST
  wire                bira_any_fail;
  wire                bira_ok;
  wire [MB_REP_W-1:0] bira_solution;
  wire                init = rst_n && init_in;

  gd_mb_bira #(
      .ADDR_W(ADDR_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seq_bira_init (init),
      .seq_fresh     (fresh_in),
      .rep_live      (live_in),
      .col_fail_valid(fail_valid_in),
      .col_fail_raw  (fail_raw_in),
      .col_fail_row  (fail_row_in),
      .col_fail_bits (fail_bits_in),
      .bira_any_fail (bira_any_fail),
      .bira_ok       (bira_ok),
      .bira_solution (bira_solution)
  );

  wire [ MB_ORDERS*MB_REP_W-1:0] analyzer_set = dut.analyzer_set;
  wire [MB_ORDERS*ORDER_LEN-1:0] analyzer_order = dut.analyzer_order;
  wire [   MB_ORDERS*LEFT_W-1:0] analyzer_left = dut.analyzer_left;
  wire [          MB_ORDERS-1:0] analyzer_failed = dut.analyzer_failed;

  // WORDS TAKEN SINCE INIT
  // One word, chosen freely as it is taken, is kept for the coverage check, so the check holds
  // for every word of a sequence of any length.
  wire                           taken = rst_n && !init && fail_valid_in && fail_raw_in;
  wire [           MB_REP_W-1:0] start_set = fresh_in ? {MB_REP_W{1'b0}} : live_in;
  reg                            any_taken_q;
  reg  [                    2:0] words_q;  // saturating, for the cover points
  reg                            tracked_q;
  reg  [           MB_ROW_W-1:0] tracked_row_q;
  reg  [          MB_PHYS_W-1:0] tracked_bits_q;
  reg  [           MB_REP_W-1:0] start_q;

  always @(posedge clk) begin
    if (!rst_n || init) begin
      any_taken_q <= 1'b0;
      words_q     <= 3'd0;
      tracked_q   <= 1'b0;
      start_q     <= rst_n ? start_set : {MB_REP_W{1'b0}};
    end else if (taken) begin
      any_taken_q <= 1'b1;
      if (words_q != 3'd7) words_q <= words_q + 3'd1;
      if (!tracked_q && track_in) begin
        tracked_q      <= 1'b1;
        tracked_row_q  <= fail_row_in;
        tracked_bits_q <= fail_bits_in;
      end
    end
  end

  // CANDIDATE AND ITS FOLLOWER
  // The follower repairs each word the candidate covers and it does not, with the candidate's
  // row when there is one and otherwise with its columns. Its decisions, R or C for each spare,
  // are kept in order. An analyzer whose order begins with them must be in the same state.
  reg     [ MB_REP_W-1:0] candidate_q;
  reg                     candidate_ok_q;  // the candidate covers every word so far
  reg     [ MB_REP_W-1:0] follower_q;
  reg     [ORDER_LEN-1:0] decided_q;  // first decision in bit 0
  reg     [   LEFT_W-1:0] decided_count_q;
  reg     [ MB_REP_W-1:0] follower_next;
  reg     [ORDER_LEN-1:0] decided_next;
  reg     [   LEFT_W-1:0] decided_count_next;
  reg     [MB_PHYS_W-1:0] follower_uncovered;
  integer                 b;

  always @(*) begin
    follower_next = follower_q;
    decided_next = decided_q;
    decided_count_next = decided_count_q;
    follower_uncovered = fail_bits_in & ~column_mask(follower_q);
    if (!covers(follower_q, fail_row_in, fail_bits_in)) begin
      if (row_in_set(candidate_q, fail_row_in)) begin
        if (!follower_q[MB_REP_ROW0_V]) begin
          follower_next[MB_REP_ROW0+:MB_ROW_W] = fail_row_in;
          follower_next[MB_REP_ROW0_V] = 1'b1;
        end else begin
          follower_next[MB_REP_ROW1+:MB_ROW_W] = fail_row_in;
          follower_next[MB_REP_ROW1_V] = 1'b1;
        end
        decided_next[decided_count_q] = 1'b0;
        decided_count_next = decided_count_q + 3'd1;
      end else begin
        for (b = 0; b < MB_PHYS_W; b = b + 1) begin
          if (follower_uncovered[b]) begin
            if (!follower_next[MB_REP_COL0_V]) begin
              follower_next[MB_REP_COL0+:MB_COL_W] = b[MB_COL_W-1:0];
              follower_next[MB_REP_COL0_V] = 1'b1;
            end else begin
              follower_next[MB_REP_COL1+:MB_COL_W] = b[MB_COL_W-1:0];
              follower_next[MB_REP_COL1_V] = 1'b1;
            end
            decided_next[decided_count_next] = 1'b1;
            decided_count_next = decided_count_next + 3'd1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || init) begin
      candidate_q     <= candidate_in;
      candidate_ok_q  <= 1'b1;
      follower_q      <= rst_n ? start_set : {MB_REP_W{1'b0}};
      decided_q       <= {ORDER_LEN{1'b0}};
      decided_count_q <= {LEFT_W{1'b0}};
    end else if (taken && candidate_ok_q) begin
      if (!covers(candidate_q, fail_row_in, fail_bits_in)) begin
        candidate_ok_q <= 1'b0;
      end else begin
        follower_q      <= follower_next;
        decided_q       <= decided_next;
        decided_count_q <= decided_count_next;
      end
    end
  end

  // ORDERS THAT FOLLOW
  wire [1:0] rows_spent = valid_rows(start_q);
  wire [1:0] cols_spent = valid_cols(start_q);
  wire [ORDER_LEN-1:0] decided_mask = first_entries(decided_count_q);
  wire [LEFT_W-1:0] start_left = 3'd4 - {1'b0, rows_spent} - {1'b0, cols_spent};
  wire [MB_ORDERS-1:0] following;

  genvar n;
  generate
    for (n = 0; n < MB_ORDERS; n = n + 1) begin : g_order
      wire [ORDER_LEN-1:0] rest = order_rest(
          MB_ORDER_TABLE[n*ORDER_LEN+:ORDER_LEN], rows_spent, cols_spent
      );
      wire [MB_REP_W-1:0] set = analyzer_set[n*MB_REP_W+:MB_REP_W];
      wire [LEFT_W-1:0] left = analyzer_left[n*LEFT_W+:LEFT_W];
      wire [ORDER_LEN-1:0] order = analyzer_order[n*ORDER_LEN+:ORDER_LEN];
      wire [ORDER_LEN-1:0] rest_left = rest >> decided_count_q;

      assign following[n] = ((rest ^ decided_q) & decided_mask) == {ORDER_LEN{1'b0}};

      always @(*) begin
        if (rst_n) begin
          p_analyzer_legal : assert (columns_legal(set));
          p_analyzer_keeps_start : assert (holds_entries(set, start_q));
          p_analyzer_spares :
          assert (count_entries(
              order, left, 1'b0
          ) == 3'd2 - {1'b0, valid_rows(
              set
          )} && count_entries(
              order, left, 1'b1
          ) == 3'd2 - {1'b0, valid_cols(
              set
          )} && left == 3'd4 - {1'b0, valid_rows(
              set
          )} - {1'b0, valid_cols(
              set
          )});
          p_analyzer_covers :
          assert (analyzer_failed[n] || !tracked_q || covers(set, tracked_row_q, tracked_bits_q));
          if (candidate_ok_q && following[n]) begin
            p_follows : assert (!analyzer_failed[n] && set == follower_q);
            p_follows_order :
            assert (left == start_left - decided_count_q && ((order ^ rest_left) & first_entries(
                left
            )) == {ORDER_LEN{1'b0}});
          end
        end
      end
    end
  endgenerate

  // ENVIRONMENT
  // The live set is legal, and the candidate is the start set with its free entries filled.
  always @(*) begin
    if (init) assume (columns_legal(live_in) && holds_entries(candidate_in, start_set));
    if (!rst_n) assume (holds_entries(candidate_in, {MB_REP_W{1'b0}}));
  end

  // FOLLOWER
  always @(*) begin
    if (rst_n && candidate_ok_q) begin
      p_follower_inside :
      assert (contained_in(
          follower_q, candidate_q
      ) && holds_entries(
          follower_q, start_q
      ) && columns_legal(
          follower_q
      ));
      p_follower_rows_differ :
      assert (!(follower_q[MB_REP_ROW0_V] && follower_q[MB_REP_ROW1_V] &&
                follower_q[MB_REP_ROW0+:MB_ROW_W] == follower_q[MB_REP_ROW1+:MB_ROW_W]) ||
              (start_q[MB_REP_ROW0_V] && start_q[MB_REP_ROW1_V]));
      p_follower_decisions :
      assert (count_entries(
          decided_q, decided_count_q, 1'b0
      ) == {1'b0, valid_rows(
          follower_q
      )} - {1'b0, rows_spent} && count_entries(
          decided_q, decided_count_q, 1'b1
      ) == {1'b0, valid_cols(
          follower_q
      )} - {1'b0, cols_spent} && (decided_q & ~decided_mask) == {ORDER_LEN{1'b0}});
      p_someone_follows : assert (following != {MB_ORDERS{1'b0}});
    end
    if (rst_n) begin
      p_candidate_keeps_start : assert (holds_entries(candidate_q, start_q));
      p_start_legal : assert (columns_legal(start_q));
    end
  end

  // SOLUTION
  always @(*) begin
    if (rst_n) begin
      p_found : assert (!candidate_ok_q || bira_ok);
      p_solution_covers :
      assert (!bira_ok || !tracked_q || covers(bira_solution, tracked_row_q, tracked_bits_q));
      p_solution_keeps_start : assert (!bira_ok || holds_entries(bira_solution, start_q));
      p_solution_legal : assert (!bira_ok || columns_legal(bira_solution));
      p_any_fail : assert (bira_any_fail == any_taken_q);
    end
  end

  a_found :
  assert property (@(posedge clk) !rst_n || !candidate_ok_q || bira_ok);

  a_solution_covers :
  assert property (@(posedge clk) !rst_n || !bira_ok || !tracked_q || covers(
      bira_solution, tracked_row_q, tracked_bits_q
  ));

  // REACH
  always @(*) begin
    if (rst_n) begin
      c_four_entries :
      cover (words_q == 3'd4 && bira_ok && bira_solution[MB_REP_ROW1_V] &&
                              bira_solution[MB_REP_COL1_V]);
      c_unrepairable : cover (words_q == 3'd3 && !bira_ok);
      c_from_live :
      cover (words_q == 3'd2 && bira_ok && start_q[MB_REP_ROW0_V] &&
                           start_q[MB_REP_COL0_V] && bira_solution != start_q);
    end
  end

endmodule
