// Redundancy analyzer of one memory: six spare orders run side by side on the raw fail words.
module gd_mb_bira #(
    parameter integer ADDR_W = 11
) (
    input wire clk,
    input wire rst_n,

    // RUN START
    input wire                     seq_bira_init,
    input wire                     seq_fresh,
    input wire [2*(ADDR_W-2)+15:0] rep_live,

    // FAIL WORDS
    input wire              col_fail_valid,
    input wire              col_fail_raw,
    input wire [ADDR_W-3:0] col_fail_row,
    input wire [      37:0] col_fail_bits,

    // SOLUTION
    output wire                     bira_any_fail,
    output wire                     bira_ok,
    output wire [2*(ADDR_W-2)+15:0] bira_solution
);

  `include "gd_mb_params.vh"

  localparam integer ORDER_LEN = 4;
  localparam integer LEFT_W = 3;  // 0 to 4 entries
  localparam integer LEFT_CASES = 5;  // 0 to 4 entries left
  localparam integer SPENT_CASES = 16;  // 3r + c, padded to the whole index range
  localparam integer TREE_W = 64;  // encoder and counter inputs, columns padded with 0
  localparam [LEFT_W-1:0] LEFT_FULL = 3'd4;

  // ORDER AFTER THE SPENT SPARES
  // Entry 3r + c holds the order with its first r R entries and first c C entries dropped,
  // the next entry in bit 0.
  function [SPENT_CASES*ORDER_LEN-1:0] order_cases;
    input [ORDER_LEN-1:0] order;
    integer rows_spent;
    integer cols_spent;
    integer rows_dropped;
    integer cols_dropped;
    integer kept;
    integer i;
    reg [ORDER_LEN-1:0] rest;
    begin
      order_cases = {SPENT_CASES * ORDER_LEN{1'b0}};
      for (rows_spent = 0; rows_spent < 3; rows_spent = rows_spent + 1) begin
        for (cols_spent = 0; cols_spent < 3; cols_spent = cols_spent + 1) begin
          rest = {ORDER_LEN{1'b0}};
          rows_dropped = 0;
          cols_dropped = 0;
          kept = 0;
          for (i = 0; i < ORDER_LEN; i = i + 1) begin
            if (!order[i] && rows_dropped < rows_spent) rows_dropped = rows_dropped + 1;
            else if (order[i] && cols_dropped < cols_spent) cols_dropped = cols_dropped + 1;
            else begin
              rest[kept] = order[i];
              kept = kept + 1;
            end
          end
          order_cases[(3*rows_spent+cols_spent)*ORDER_LEN+:ORDER_LEN] = rest;
        end
      end
    end
  endfunction

  // COLUMN TREES
  function [1:0] capped_sum;
    input [1:0] left;
    input [1:0] right;
    reg [2:0] sum;
    begin
      sum = {1'b0, left} + {1'b0, right};
      capped_sum = sum[2] ? 2'd3 : sum[1:0];
    end
  endfunction

  // Number of set bits, 3 for three or more.
  function [1:0] count_capped;
    input [TREE_W-1:0] bits;
    reg [2*TREE_W-1:0] sums;
    integer width;
    integer i;
    begin
      for (i = 0; i < TREE_W; i = i + 1) sums[2*i+:2] = {1'b0, bits[i]};
      for (width = TREE_W / 2; width >= 1; width = width / 2) begin
        for (i = 0; i < width; i = i + 1) begin
          sums[2*i+:2] = capped_sum(sums[4*i+:2], sums[4*i+2+:2]);
        end
      end
      count_capped = sums[1:0];
    end
  endfunction

  // Index of the lowest set bit, or of the highest with from_top.
  function [MB_COL_W-1:0] find_column;
    input [TREE_W-1:0] bits;
    input from_top;
    reg [TREE_W-1:0] found;
    reg [TREE_W*MB_COL_W-1:0] index;
    reg take_upper;
    integer width;
    integer level;
    integer i;
    begin
      found = bits;
      index = {TREE_W * MB_COL_W{1'b0}};
      level = 0;
      for (width = TREE_W / 2; width >= 1; width = width / 2) begin
        for (i = 0; i < width; i = i + 1) begin
          take_upper = from_top ? found[2*i+1] : !found[2*i];
          index[i*MB_COL_W+:MB_COL_W] = take_upper ? index[(2*i+1)*MB_COL_W+:MB_COL_W] :
              index[2*i*MB_COL_W+:MB_COL_W];
          index[i*MB_COL_W+level] = take_upper;
          found[i] = found[2*i] | found[2*i+1];
        end
        level = level + 1;
      end
      find_column = index[MB_COL_W-1:0];
    end
  endfunction

  function [MB_PHYS_W-1:0] column_bit;
    input [MB_COL_W-1:0] column;
    input valid;
    begin
      column_bit = valid ? ({{MB_PHYS_W - 1{1'b0}}, 1'b1} << column) : {MB_PHYS_W{1'b0}};
    end
  endfunction

  // START SET
  wire [MB_REP_W-1:0] start_set;
  wire [         1:0] rows_spent;
  wire [         1:0] cols_spent;
  wire [  LEFT_W-1:0] start_left;
  wire [         3:0] spent_case;

  assign start_set  = seq_fresh ? {MB_REP_W{1'b0}} : rep_live;
  assign rows_spent = {1'b0, start_set[MB_REP_ROW0_V]} + {1'b0, start_set[MB_REP_ROW1_V]};
  assign cols_spent = {1'b0, start_set[MB_REP_COL0_V]} + {1'b0, start_set[MB_REP_COL1_V]};
  assign start_left = LEFT_FULL - {1'b0, rows_spent} - {1'b0, cols_spent};
  assign spent_case = 4'd3 * {2'b00, rows_spent} + {2'b00, cols_spent};

  // FAIL WORD
  wire              word_taken;
  wire [TREE_W-1:0] word_bits;

  assign word_taken = col_fail_valid & col_fail_raw;
  assign word_bits  = {{TREE_W - MB_PHYS_W{1'b0}}, col_fail_bits};

  // ANALYZERS
  wire [MB_ORDERS*MB_REP_W-1:0] analyzer_set;
  wire [MB_ORDERS*ORDER_LEN-1:0] analyzer_order;
  wire [MB_ORDERS*LEFT_W-1:0] analyzer_left;
  wire [MB_ORDERS-1:0] analyzer_failed;
  wire [MB_ORDERS*LEFT_CASES-1:0] analyzer_left_hot;  // zero once failed

  genvar n;
  generate
    for (n = 0; n < MB_ORDERS; n = n + 1) begin : g_order
      localparam [SPENT_CASES*ORDER_LEN-1:0] CASES = order_cases(
          MB_ORDER_TABLE[n*ORDER_LEN+:ORDER_LEN]
      );

      reg  [ MB_REP_W-1:0] set_q;
      reg  [ORDER_LEN-1:0] order_q;
      reg  [   LEFT_W-1:0] left_q;
      reg                  failed_q;
      reg  [ MB_REP_W-1:0] set_next;
      reg  [ORDER_LEN-1:0] order_next;
      reg  [   LEFT_W-1:0] left_next;
      reg                  failed_next;

      // UNCOVERED COLUMNS
      wire [ MB_ROW_W-1:0] row0;
      wire [ MB_ROW_W-1:0] row1;
      wire                 row_hit;
      wire [MB_PHYS_W-1:0] col_mask;
      wire [   TREE_W-1:0] uncovered;
      wire [          1:0] uncovered_count;
      wire [ MB_COL_W-1:0] uncovered_low;
      wire [ MB_COL_W-1:0] uncovered_high;

      assign row0 = set_q[MB_REP_ROW0+:MB_ROW_W];
      assign row1 = set_q[MB_REP_ROW1+:MB_ROW_W];
      assign row_hit = (set_q[MB_REP_ROW0_V] && row0 == col_fail_row) ||
          (set_q[MB_REP_ROW1_V] && row1 == col_fail_row);
      assign col_mask = column_bit(
          set_q[MB_REP_COL0+:MB_COL_W], set_q[MB_REP_COL0_V]
      ) | column_bit(
          set_q[MB_REP_COL1+:MB_COL_W], set_q[MB_REP_COL1_V]
      );
      assign uncovered = word_bits & ~{{TREE_W - MB_PHYS_W{1'b0}}, col_mask};
      assign uncovered_count = count_capped(uncovered);
      assign uncovered_low = find_column(uncovered, 1'b0);
      assign uncovered_high = find_column(uncovered, 1'b1);

      // NEXT ENTRIES OF THE ORDER
      wire needs_spare;
      wire take_row;
      wire take_one_col;
      wire take_two_cols;

      assign needs_spare = word_taken && !failed_q && !row_hit && uncovered_count != 2'd0;
      assign take_row = left_q != 3'd0 && !order_q[0];
      assign take_one_col = left_q != 3'd0 && order_q[0] && uncovered_count == 2'd1;
      assign take_two_cols = left_q >= 3'd2 && order_q[1:0] == 2'b11 && uncovered_count == 2'd2;

      // ALLOCATION
      always @(*) begin
        set_next    = set_q;
        order_next  = order_q;
        left_next   = left_q;
        failed_next = failed_q;
        if (seq_bira_init) begin
          set_next    = start_set;
          order_next  = CASES[spent_case*ORDER_LEN+:ORDER_LEN];
          left_next   = start_left;
          failed_next = 1'b0;
        end else if (needs_spare) begin
          if (take_row) begin
            if (!set_q[MB_REP_ROW0_V]) begin
              set_next[MB_REP_ROW0+:MB_ROW_W] = col_fail_row;
              set_next[MB_REP_ROW0_V] = 1'b1;
            end else begin
              set_next[MB_REP_ROW1+:MB_ROW_W] = col_fail_row;
              set_next[MB_REP_ROW1_V] = 1'b1;
            end
            order_next = order_q >> 1;
            left_next  = left_q - 3'd1;
          end else if (take_one_col) begin
            if (!set_q[MB_REP_COL0_V]) begin
              set_next[MB_REP_COL0+:MB_COL_W] = uncovered_low;
              set_next[MB_REP_COL0_V] = 1'b1;
            end else begin
              set_next[MB_REP_COL1+:MB_COL_W] = uncovered_low;
              set_next[MB_REP_COL1_V] = 1'b1;
            end
            order_next = order_q >> 1;
            left_next  = left_q - 3'd1;
          end else if (take_two_cols) begin
            // Two C entries left means that both column entries are free.
            set_next[MB_REP_COL0+:MB_COL_W] = uncovered_low;
            set_next[MB_REP_COL0_V]         = 1'b1;
            set_next[MB_REP_COL1+:MB_COL_W] = uncovered_high;
            set_next[MB_REP_COL1_V]         = 1'b1;
            order_next                      = order_q >> 2;
            left_next                       = left_q - 3'd2;
          end else begin
            failed_next = 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          set_q    <= {MB_REP_W{1'b0}};
          order_q  <= MB_ORDER_TABLE[n*ORDER_LEN+:ORDER_LEN];
          left_q   <= LEFT_FULL;
          failed_q <= 1'b0;
        end else begin
          set_q    <= set_next;
          order_q  <= order_next;
          left_q   <= left_next;
          failed_q <= failed_next;
        end
      end

      assign analyzer_set[n*MB_REP_W+:MB_REP_W] = set_q;
      assign analyzer_order[n*ORDER_LEN+:ORDER_LEN] = order_q;
      assign analyzer_left[n*LEFT_W+:LEFT_W] = left_q;
      assign analyzer_failed[n] = failed_q;
      assign analyzer_left_hot[n*LEFT_CASES+:LEFT_CASES] = failed_q ? {LEFT_CASES{1'b0}} :
          {{LEFT_CASES - 1{1'b0}}, 1'b1} << left_q;
    end
  endgenerate

  // ANY RAW FAIL SINCE INIT
  reg any_fail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) any_fail_q <= 1'b0;
    else if (seq_bira_init) any_fail_q <= 1'b0;
    else if (word_taken) any_fail_q <= 1'b1;
  end

  // CHOICE
  // Combinational from the analyzer flops, because the last fail word of the raw pass is taken
  // at the end of the cycle before E and the repair unit registers the choice in E. Every valid
  // entry used up one order entry, so the fewest valid entries is found as the most entries left.
  reg     [LEFT_CASES-1:0] left_seen;
  reg     [LEFT_CASES-1:0] left_best;
  reg     [ MB_ORDERS-1:0] best;
  reg     [ MB_ORDERS-1:0] chosen;
  reg     [  MB_REP_W-1:0] chosen_set;
  integer                  i;

  always @(*) begin
    left_seen = {LEFT_CASES{1'b0}};
    for (i = 0; i < MB_ORDERS; i = i + 1) begin
      left_seen = left_seen | analyzer_left_hot[i*LEFT_CASES+:LEFT_CASES];
    end

    left_best = {LEFT_CASES{1'b0}};
    for (i = 0; i < LEFT_CASES; i = i + 1) begin
      if (left_seen[i]) left_best = {{LEFT_CASES - 1{1'b0}}, 1'b1} << i;
    end

    for (i = 0; i < MB_ORDERS; i = i + 1) begin
      best[i] = (analyzer_left_hot[i*LEFT_CASES+:LEFT_CASES] & left_best) != {LEFT_CASES{1'b0}};
    end

    chosen_set = {MB_REP_W{1'b0}};
    for (i = 0; i < MB_ORDERS; i = i + 1) begin
      chosen[i]  = best[i] && (best & ~({MB_ORDERS{1'b1}} << i)) == {MB_ORDERS{1'b0}};
      chosen_set = chosen_set | (analyzer_set[i*MB_REP_W+:MB_REP_W] & {MB_REP_W{chosen[i]}});
    end
  end

  assign bira_any_fail = any_fail_q;
  assign bira_ok = ~&analyzer_failed;
  assign bira_solution = chosen_set;

endmodule
