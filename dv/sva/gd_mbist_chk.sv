// Bound checker of gd_mbist: what reaches each memory's storage and spare rows, owned or free.
module gd_mbist_chk #(
    parameter integer NMEM   = 4,
    parameter integer ADDR_W = 11
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [                  NMEM-1:0] fn_en,
    input logic [                  NMEM-1:0] fn_we,
    input logic [           NMEM*ADDR_W-1:0] fn_addr,
    input logic [               NMEM*36-1:0] fn_wdata,
    input logic [               NMEM*36-1:0] fn_rdata,
    input logic [                  NMEM-1:0] mb_busy,
    input logic                              seq_busy,
    input logic [                  NMEM-1:0] seq_select,
    input logic                              seq_use_staged,
    input logic                              seq_stage_load,
    input logic                              seq_verify,
    input logic                              seq_op_valid,
    input logic                              seq_op_write,
    input logic                              seq_op_invert,
    input logic [                ADDR_W-1:0] seq_op_index,
    input logic                              seq_op_down,
    input logic                              seq_fast_row,
    input logic [                       1:0] seq_bg,
    input logic                              seq_raw,
    input logic [NMEM*(2*(ADDR_W-2)+16)-1:0] rep_live,
    input logic                              ctl_rst_n,
    input logic                              reg_rst_n,
    input logic [                  NMEM-1:0] col_compared
);

  `include "gd_mb_params.vh"

  localparam integer WORDS = 1 << ADDR_W;
  localparam integer SPARE_WORDS = 8;

  default clocking cb @(posedge clk);
  endclocking

  // REFERENCE ADDRESS, WORD AND SHIFT
  function automatic logic [ADDR_W-1:0] address_of(input logic [ADDR_W-1:0] index, input logic down,
                                                   input logic fast_row);
    int j;
    int row;
    int word;
    j = down ? WORDS - 1 - int'(index) : int'(index);
    if (fast_row) begin
      row  = j % (WORDS / 4);
      word = j / (WORDS / 4);
    end else begin
      row  = j / 4;
      word = j % 4;
    end
    address_of = ADDR_W'(row * 4 + word);
  endfunction

  function automatic logic [MB_PHYS_W-1:0] word_of(input logic [ADDR_W-1:0] addr,
                                                   input logic [1:0] bg, input logic invert);
    int row;
    row = int'(addr) / 4;
    for (int b = 0; b < MB_PHYS_W; b++) begin
      case (bg)
        2'd0: word_of[b] = 1'b0;
        2'd1: word_of[b] = 1'((row % 2) ^ (b % 2));
        2'd2: word_of[b] = 1'(row % 2);
        default: word_of[b] = 1'(b % 2);
      endcase
      word_of[b] = word_of[b] ^ invert;
    end
  endfunction

  // Logical bit i goes to the i-th physical column that is not skipped, other columns hold 0.
  function automatic logic [MB_PHYS_W-1:0] spread(input logic [MB_DATA_W-1:0] data,
                                                  input logic [MB_REP_W-1:0] set);
    logic [MB_PHYS_W-1:0] skip;
    int bit_index;
    skip = '0;
    if (set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] <= MB_COL_LAST)
      skip[set[MB_REP_COL0+:MB_COL_W]] = 1'b1;
    if (set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] <= MB_COL_LAST)
      skip[set[MB_REP_COL1+:MB_COL_W]] = 1'b1;
    spread = '0;
    bit_index = 0;
    for (int column = 0; column < MB_PHYS_W; column++) begin
      if (!skip[column]) begin
        if (bit_index < MB_DATA_W) spread[column] = data[bit_index];
        bit_index++;
      end
    end
  endfunction

  // Logical bit i comes from the i-th physical column that is not skipped.
  function automatic logic [MB_DATA_W-1:0] gather(input logic [MB_PHYS_W-1:0] word,
                                                  input logic [MB_REP_W-1:0] set);
    logic [MB_PHYS_W-1:0] skip;
    int bit_index;
    skip = '0;
    if (set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] <= MB_COL_LAST)
      skip[set[MB_REP_COL0+:MB_COL_W]] = 1'b1;
    if (set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] <= MB_COL_LAST)
      skip[set[MB_REP_COL1+:MB_COL_W]] = 1'b1;
    gather = '0;
    bit_index = 0;
    for (int column = 0; column < MB_PHYS_W; column++) begin
      if (!skip[column]) begin
        if (bit_index < MB_DATA_W) gather[bit_index] = word[column];
        bit_index++;
      end
    end
  endfunction

  // Spare word taken by an access, {hit, entry, word in the row}. Entry 0 wins when both match.
  function automatic logic [3:0] spare_slot(input logic [ADDR_W-1:0] addr,
                                            input logic [MB_REP_W-1:0] set);
    logic [MB_ROW_W-1:0] row;
    row = addr[ADDR_W-1:MB_WORD_SEL_W];
    if (set[MB_REP_ROW0_V] && set[MB_REP_ROW0+:MB_ROW_W] == row) spare_slot = {2'b10, addr[1:0]};
    else if (set[MB_REP_ROW1_V] && set[MB_REP_ROW1+:MB_ROW_W] == row)
      spare_slot = {2'b11, addr[1:0]};
    else spare_slot = 4'b0000;
  endfunction

  // Every spare word keeps its value, except the word of the test write's position in its row,
  // which may take the write's logical data.
  function automatic logic spares_kept(input logic [SPARE_WORDS*MB_DATA_W-1:0] rows_then,
                                       input logic [SPARE_WORDS*MB_DATA_W-1:0] rows_now,
                                       input logic write, input logic [1:0] word,
                                       input logic [MB_DATA_W-1:0] data);
    spares_kept = 1'b1;
    for (int w = 0; w < SPARE_WORDS; w++) begin
      if (rows_now[w*MB_DATA_W+:MB_DATA_W] != rows_then[w*MB_DATA_W+:MB_DATA_W] &&
          !(write && 2'(w) == word && rows_now[w*MB_DATA_W+:MB_DATA_W] == data))
        spares_kept = 1'b0;
    end
  endfunction

  // FUNCTIONAL DOMAIN RESET
  // Modelled from the pin: the domain is in reset from the third clock after rst_n falls to the
  // third clock after it rises. The model is trusted once three clocks have filled it.
  logic [2:0] rst_pins;
  logic [1:0] filled;
  logic       known;
  logic       up;

  initial filled = '0;

  always @(posedge clk) begin
    rst_pins <= {rst_pins[1:0], rst_n};
    if (filled != 2'd3) filled <= filled + 2'd1;
  end

  assign known = filled == 2'd3;
  assign up    = rst_pins[2];

  // TEST OPERATIONS
  // Issued in schedule cycle c, expected at the storage pins in cycle c + 2.
  logic                 op_valid_s1;
  logic                 op_write_s1;
  logic                 op_raw_s1;
  logic [   ADDR_W-1:0] op_addr_s1;
  logic [MB_PHYS_W-1:0] op_word_s1;
  logic                 op_valid_s2;
  logic                 op_write_s2;
  logic                 op_raw_s2;
  logic [   ADDR_W-1:0] op_addr_s2;
  logic [MB_PHYS_W-1:0] op_word_s2;
  logic [   ADDR_W-1:0] issue_addr;

  assign issue_addr = address_of(seq_op_index, seq_op_down, seq_fast_row);

  always @(posedge clk) begin
    op_valid_s1 <= seq_op_valid;
    op_write_s1 <= seq_op_write;
    op_raw_s1   <= seq_raw;
    op_addr_s1  <= issue_addr;
    op_word_s1  <= word_of(issue_addr, seq_bg, seq_op_invert);
    op_valid_s2 <= op_valid_s1;
    op_write_s2 <= op_write_s1;
    op_raw_s2   <= op_raw_s1;
    op_addr_s2  <= op_addr_s1;
    op_word_s2  <= op_word_s1;
  end

  // RESET
  a_reset_frees_memories :
  assert property (disable iff (!known) !up |-> mb_busy == '0);

  // RUN STATE
  // A memory is owned and the staged set is in use only inside a run, and a run owns exactly the
  // memories it selected. The formal harness needs these to discard states no reset reaches.
  a_owned_in_run :
  assert property (disable iff (!known) mb_busy != '0 |-> seq_busy);

  a_owned_is_select :
  assert property (disable iff (!known) seq_busy |-> mb_busy == seq_select);

  a_staged_in_run :
  assert property (disable iff (!known) seq_use_staged |-> seq_busy);

  // VERIFY PASS RESULTS
  // A repair run that goes on to its verify pass starts the pass's results in its first cycle
  // P = E0 + 2, also when an abort takes the pass's entry cycle away: every memory's compared flag
  // still reads the raw pass's value in P and reads 0 in P + 1. A register reset clears the flags
  // and a functional reset ends the run, so the checks are off in either reset.
  /* verilator lint_off SYNCASYNCNET */
  logic            raw_end_q;  // E0 + 1
  logic            verify_first_q;  // P
  logic            verify_second_q;  // P + 1
  logic [NMEM-1:0] compared_q;

  always @(posedge clk or negedge ctl_rst_n) begin
    if (!ctl_rst_n) begin
      raw_end_q       <= 1'b0;
      verify_first_q  <= 1'b0;
      verify_second_q <= 1'b0;
    end else begin
      raw_end_q       <= seq_stage_load;
      verify_first_q  <= raw_end_q && seq_verify;
      verify_second_q <= verify_first_q;
    end
  end

  always @(posedge clk) begin
    compared_q <= col_compared;
  end

  a_verify_raw_flag_in_p :
  assert property (disable iff (!known || !ctl_rst_n || !reg_rst_n)
      verify_first_q |-> col_compared == compared_q);

  a_verify_compared_cleared :
  assert property (disable iff (!known || !ctl_rst_n || !reg_rst_n)
      verify_second_q |-> col_compared == '0);

  c_verify_clears_compared :
  cover property (disable iff (!known || !ctl_rst_n || !reg_rst_n)
      verify_second_q && compared_q != '0);
  /* verilator lint_on SYNCASYNCNET */

  // PER MEMORY
  genvar k;
  for (k = 0; k < NMEM; k++) begin : g_own
    logic                             pin_en;
    logic                             pin_we;
    logic [               ADDR_W-1:0] pin_addr;
    logic [           MB_MACRO_W-1:0] pin_wdata;
    logic [            MB_PHYS_W-1:0] pin_rdata;
    logic [SPARE_WORDS*MB_DATA_W-1:0] spare_rows;
    logic [             MB_REP_W-1:0] rep_use;
    logic [             MB_REP_W-1:0] live;
    logic [               ADDR_W-1:0] fn_addr_k;
    logic [            MB_DATA_W-1:0] fn_wdata_k;
    logic                             test_write;
    logic [           MB_MACRO_W-1:0] test_wdata;
    logic [           MB_MACRO_W-1:0] fn_wdata_pins;
    logic [SPARE_WORDS*MB_DATA_W-1:0] spare_rows_q;
    logic                             verify_write_q;
    logic                             owned_fn_write_q;
    logic                             verify_spare_write_q;
    logic [                      1:0] verify_word_q;
    logic [            MB_DATA_W-1:0] verify_data_q;
    logic [            MB_DATA_W-1:0] fn_rdata_k;
    logic [                      3:0] fn_slot;
    logic [SPARE_WORDS*MB_DATA_W-1:0] fn_spare_rows;
    logic [SPARE_WORDS*MB_DATA_W-1:0] fn_spare_rows_q;
    logic                             fn_read_s1;
    logic                             fn_read_s2;
    logic                             fn_hit_s1;
    logic                             fn_hit_s2;
    logic [            MB_DATA_W-1:0] fn_spare_s1;
    logic [            MB_DATA_W-1:0] fn_spare_s2;
    logic [             MB_REP_W-1:0] fn_set_s1;
    logic [             MB_REP_W-1:0] fn_set_s2;
    logic [            MB_PHYS_W-1:0] pin_rdata_s2;
    logic [            MB_DATA_W-1:0] fn_read_expect;

    // The checker has one port list for every NMEM, so the storage pins and spare rows of
    // memory k are read by name from the bound gd_mbist.
    if (ADDR_W == MB_FULL_ADDR_W) begin : g_macro
      assign pin_en    = g_mem[k].u_ram.u_sram.g_macro.u_ram.ce_in;
      assign pin_we    = g_mem[k].u_ram.u_sram.g_macro.u_ram.we_in;
      assign pin_addr  = g_mem[k].u_ram.u_sram.g_macro.u_ram.addr_in;
      assign pin_wdata = g_mem[k].u_ram.u_sram.g_macro.u_ram.wd_in;
      assign pin_rdata = g_mem[k].u_ram.u_sram.g_macro.u_ram.rd_out[MB_PHYS_W-1:0];
    end else begin : g_array
      assign pin_en    = g_mem[k].u_ram.u_sram.g_array.u_ram.ce_in;
      assign pin_we    = g_mem[k].u_ram.u_sram.g_array.u_ram.we_in;
      assign pin_addr  = g_mem[k].u_ram.u_sram.g_array.u_ram.addr_in;
      assign pin_wdata = g_mem[k].u_ram.u_sram.g_array.u_ram.wd_in;
      assign pin_rdata = g_mem[k].u_ram.u_sram.g_array.u_ram.rd_out[MB_PHYS_W-1:0];
    end

    assign spare_rows = g_mem[k].u_ram.spare_q;
    assign rep_use = g_mem[k].u_ram.rep_use;
    assign live = rep_live[k*MB_REP_W+:MB_REP_W];
    assign fn_addr_k = fn_addr[k*ADDR_W+:ADDR_W];
    assign fn_wdata_k = fn_wdata[k*MB_DATA_W+:MB_DATA_W];
    assign test_write = op_valid_s2 && op_write_s2;
    assign test_wdata = {1'b0, op_raw_s2 ? op_word_s2 : spread(op_word_s2[MB_DATA_W-1:0], rep_use)};
    assign fn_wdata_pins = {1'b0, spread(fn_wdata_k, live)};
    assign fn_rdata_k = fn_rdata[k*MB_DATA_W+:MB_DATA_W];
    assign fn_slot = spare_slot(fn_addr_k, live);

    // Spare rows after the functional access of the cycle, which is ignored in reset
    always_comb begin
      fn_spare_rows = spare_rows;
      if (up && fn_en[k] && fn_we[k] && fn_slot[3])
        fn_spare_rows[fn_slot[2:0]*MB_DATA_W+:MB_DATA_W] = fn_wdata_k;
    end

    // Spare rows and the verify-pass write of the cycle before
    // The antecedents that span two cycles are kept in flops, because Verilator gives wrong
    // results for |=> and ##1 on signals declared inside a generate loop.
    always @(posedge clk) begin
      spare_rows_q <= spare_rows;
      owned_fn_write_q <= mb_busy[k] && fn_en[k] && fn_we[k] && !test_write;
      verify_spare_write_q <= mb_busy[k] && test_write && !op_raw_s2;
      verify_write_q <= test_write && !op_raw_s2;
      verify_word_q <= op_addr_s2[1:0];
      verify_data_q <= op_word_s2[MB_DATA_W-1:0];
    end

    // Functional read, with the spare word and the live set of its cycle and the storage output
    // of the cycle after it
    always @(posedge clk) begin
      fn_spare_rows_q <= fn_spare_rows;
      fn_read_s1      <= up && !mb_busy[k] && fn_en[k] && !fn_we[k];
      fn_hit_s1       <= fn_slot[3];
      fn_spare_s1     <= spare_rows[fn_slot[2:0]*MB_DATA_W+:MB_DATA_W];
      fn_set_s1       <= live;
      fn_read_s2      <= fn_read_s1 && up;
      fn_hit_s2       <= fn_hit_s1;
      fn_spare_s2     <= fn_spare_s1;
      fn_set_s2       <= fn_set_s1;
      pin_rdata_s2    <= pin_rdata;
    end

    assign fn_read_expect = fn_hit_s2 ? fn_spare_s2 : gather(pin_rdata_s2, fn_set_s2);

    // OWNED MEMORY
    a_owned_access_is_test :
    assert property (disable iff (!known || !up) mb_busy[k] |-> pin_en == op_valid_s2);

    a_owned_access_fields :
    assert property (disable iff (!known || !up)
        mb_busy[k] && op_valid_s2 |-> pin_we == op_write_s2 && pin_addr == op_addr_s2 &&
        (!pin_we || pin_wdata == test_wdata));

    a_owned_spare_rows :
    assert property (disable iff (!known || !up) mb_busy[k] |=> spares_kept(
        spare_rows_q, spare_rows, verify_write_q, verify_word_q, verify_data_q
    ));

    a_owned_functional_write_dropped :
    assert property (disable iff (!known || !up)
        mb_busy[k] && fn_en[k] && fn_we[k] && !test_write |-> !(pin_en && pin_we));

    a_owned_functional_write_no_spare :
    assert property (disable iff (!known || !up) owned_fn_write_q |-> spare_rows == spare_rows_q);

    // FREE MEMORY
    // A memory not under test carries exactly the functional request of the cycle, through its
    // live set.
    a_free_access_is_functional :
    assert property (disable iff (!known || !up)
        !mb_busy[k] |-> pin_en == fn_en[k] && (!pin_en || (pin_we == fn_we[k] &&
        pin_addr == fn_addr_k && (!pin_we || pin_wdata == fn_wdata_pins))));

    a_free_spare_rows :
    assert property (disable iff (!known) !mb_busy[k] |=> spare_rows == fn_spare_rows_q);

    // A read of cycle t is read at the storage output in t + 1 and leaves on fn_rdata in t + 2.
    a_free_read_data :
    assert property (disable iff (!known || !up) fn_read_s2 |-> fn_rdata_k == fn_read_expect);

    a_reset_no_access :
    assert property (disable iff (!known) !up |-> !pin_en);

    // COVER POINTS
    c_functional_write_owned :
    cover property (disable iff (!known || !up) mb_busy[k] && fn_en[k] && fn_we[k]);

    c_functional_write_meets_test_write :
    cover property (disable iff (!known || !up)
        mb_busy[k] && fn_en[k] && fn_we[k] && pin_en && pin_we);

    c_verify_spare_write :
    cover property (disable iff (!known || !up) verify_spare_write_q && spare_rows != spare_rows_q);

    c_free_write_row_and_column :
    cover property (disable iff (!known || !up)
        !mb_busy[k] && fn_en[k] && fn_we[k] && fn_slot[3] &&
        (live[MB_REP_COL0_V] || live[MB_REP_COL1_V]));

    c_free_read_spare_row :
    cover property (disable iff (!known || !up) fn_read_s2 && fn_hit_s2 && fn_rdata_k != '0);

    c_free_read_shifted :
    cover property (disable iff (!known || !up)
        fn_read_s2 && !fn_hit_s2 && fn_set_s2[MB_REP_COL0_V] && fn_rdata_k != '0);

    c_reset_ends_run :
    cover property (disable iff (!known) $fell(mb_busy[k]) && !up);
  end

endmodule

bind gd_mbist gd_mbist_chk #(
    .NMEM  (NMEM),
    .ADDR_W(ADDR_W)
) u_mbist_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fn_en         (fn_en),
    .fn_we         (fn_we),
    .fn_addr       (fn_addr),
    .fn_wdata      (fn_wdata),
    .fn_rdata      (fn_rdata),
    .mb_busy       (mb_busy),
    .seq_busy      (seq_busy),
    .seq_select    (seq_select),
    .seq_use_staged(seq_use_staged),
    .seq_stage_load(seq_stage_load),
    .seq_verify    (seq_verify),
    .seq_op_valid  (seq_op_valid),
    .seq_op_write  (seq_op_write),
    .seq_op_invert (seq_op_invert),
    .seq_op_index  (seq_op_index),
    .seq_op_down   (seq_op_down),
    .seq_fast_row  (seq_fast_row),
    .seq_bg        (seq_bg),
    .seq_raw       (seq_raw),
    .rep_live      (rep_live),
    .ctl_rst_n     (ctl_rst_n),
    .reg_rst_n     (reg_rst_n),
    .col_compared  (col_compared)
);
