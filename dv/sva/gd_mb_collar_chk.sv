// Bound checker of gd_mb_collar: ownership, functional read data, fail words and results.
module gd_mb_collar_chk #(
    parameter integer ADDR_W = 11
) (
    input logic               clk,
    input logic               rst_n,
    input logic               res_rst_n,
    input logic               owned,
    input logic               pat_valid,
    input logic               pat_write,
    input logic [ ADDR_W-1:0] pat_addr,
    input logic [       37:0] pat_data,
    input logic               pat_raw,
    input logic [        9:0] pat_tag,
    input logic               fn_en,
    input logic               fn_we,
    input logic [ ADDR_W-1:0] fn_addr,
    input logic [       35:0] fn_wdata,
    input logic [       35:0] fn_rdata,
    input logic               ram_en,
    input logic               ram_we,
    input logic [ ADDR_W-1:0] ram_addr,
    input logic [       37:0] ram_wdata,
    input logic               ram_raw,
    input logic [       37:0] ram_rdata,
    input logic               seq_clear,
    input logic               seq_pass_start,
    input logic               reg_run_active,
    input logic               col_fail_valid,
    input logic               col_fail_raw,
    input logic [ ADDR_W-3:0] col_fail_row,
    input logic [       37:0] col_fail_bits,
    input logic               col_drop,
    input logic               col_compared,
    input logic               col_clean,
    input logic [       15:0] col_fails_raw,
    input logic [       15:0] col_fails_verify,
    input logic               col_first_valid,
    input logic [ADDR_W+47:0] col_first
);

  `include "gd_mb_params.vh"

  // The functional reset clears the cycle counter and also disables the properties, which the
  // linter takes for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  localparam logic [MB_COUNT_W-1:0] COUNT_MAX = '1;

  function automatic logic [MB_PHYS_W-1:0] compare_mask(input logic raw);
    compare_mask = raw ? '1 : {2'b00, {MB_DATA_W{1'b1}}};
  endfunction

  // Cycles since the functional domain left reset, saturating at 7, so a property that looks
  // back n cycles runs only when the pipeline behind it was out of reset the whole time.
  logic [2:0] up_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_cycles <= '0;
    else if (up_cycles != 3'd7) up_cycles <= up_cycles + 3'd1;
  end

  logic test_request;
  logic test_read;
  logic fn_accepted_read;

  assign test_request     = owned && ram_en;
  assign test_read        = test_request && !ram_we;
  assign fn_accepted_read = fn_en && !fn_we && !owned;

  // OWNERSHIP
  // While owned, only the registered test bus reaches the memory, and no functional request does.
  a_owned_bus_only :
  assert property (@(posedge clk) disable iff (!rst_n) owned && up_cycles >= 1 |-> ram_en == $past(
      pat_valid && owned
  ));

  a_owned_bus_fields :
  assert property (@(posedge clk) disable iff (!rst_n) test_request |-> ram_we == $past(
      pat_write
  ) && ram_addr == $past(
      pat_addr
  ) && ram_wdata == $past(
      pat_data
  ) && ram_raw == $past(
      pat_raw
  ));

  a_owned_no_functional :
  assert property (@(posedge clk) disable iff (!rst_n) owned && fn_en && !$past(
      pat_valid && owned
  ) |-> !ram_en);

  a_functional_path :
  assert property (@(posedge clk) disable iff (!rst_n)
      !owned |-> ram_en == fn_en && ram_we == fn_we && ram_addr == fn_addr &&
      ram_wdata == {2'b00, fn_wdata} && !ram_raw);

  a_raw_only_owned :
  assert property (@(posedge clk) ram_raw |-> owned);

  a_no_request_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ram_en);

  a_drop :
  assert property (@(posedge clk) disable iff (!rst_n) up_cycles >= 1 |-> col_drop == $past(
      fn_en && owned
  ));

  // FUNCTIONAL READ DATA
  a_fn_rdata :
  assert property (@(posedge clk) disable iff (!rst_n) fn_rdata == ((up_cycles >= 2 && $past(
      fn_accepted_read, 2
  )) ? ram_rdata[MB_DATA_W-1:0] : '0));

  // FAIL WORD
  // A test read at the memory in cycle c + 2 gives its fail word in c + 5, from the data of c + 4.
  a_fail_needs_read :
  assert property (@(posedge clk) disable iff (!rst_n) col_fail_valid |-> $past(test_read, 3));

  a_fail_word :
  assert property (@(posedge clk) disable iff (!rst_n) up_cycles >= 3 && $past(
      test_read, 3
  ) |-> col_fail_valid == ((($past(
      ram_rdata
  ) ^ $past(
      ram_wdata, 3
  )) & compare_mask(
      $past(ram_raw, 3)
  )) != '0) && col_fail_raw == $past(
      ram_raw, 3
  ) && col_fail_row == $past(
      ram_addr[ADDR_W-1:2], 3
  ));

  a_fail_bits :
  assert property (@(posedge clk) disable iff (!rst_n) col_fail_valid |-> col_fail_bits == (($past(
      ram_rdata
  ) ^ $past(
      ram_wdata, 3
  )) & compare_mask(
      $past(ram_raw, 3)
  )));

  // RESULTS
  // Counters step by at most one, only on a counted fail word of their pass type, and stay at
  // the maximum.
  a_raw_count :
  assert property (@(posedge clk) disable iff (!res_rst_n) $past(
      res_rst_n
  ) |-> col_fails_raw == ($past(
      reg_run_active && seq_clear
  ) ? '0 : $past(
      col_fails_raw
  ) + MB_COUNT_W'($past(
      reg_run_active && col_fail_valid && col_fail_raw && col_fails_raw != COUNT_MAX
  ))));

  a_verify_count :
  assert property (@(posedge clk) disable iff (!res_rst_n) $past(
      res_rst_n
  ) |-> col_fails_verify == ($past(
      reg_run_active && seq_clear
  ) ? '0 : $past(
      col_fails_verify
  ) + MB_COUNT_W'($past(
      reg_run_active && col_fail_valid && !col_fail_raw && col_fails_verify != COUNT_MAX
  ))));

  a_raw_saturates :
  assert property (@(posedge clk) disable iff (!res_rst_n)
      col_fails_raw == COUNT_MAX && !seq_clear |=> col_fails_raw == COUNT_MAX);

  a_verify_saturates :
  assert property (@(posedge clk) disable iff (!res_rst_n)
      col_fails_verify == COUNT_MAX && !seq_clear |=> col_fails_verify == COUNT_MAX);

  a_first_record :
  assert property (@(posedge clk) disable iff (!res_rst_n) $past(
      res_rst_n
  ) && $rose(
      col_first_valid
  ) |-> $past(
      reg_run_active && col_fail_valid
  ) && col_first[MB_PHYS_W-1:0] == $past(
      col_fail_bits
  ));

  a_first_tag :
  assert property (@(posedge clk) disable iff (!res_rst_n) $past(
      res_rst_n
  ) && $rose(
      col_first_valid
  ) && up_cycles == 3'd7 |-> col_first[MB_FIRST_W-1:MB_PHYS_W] == {$past(
      pat_tag, 5
  ), $past(
      ram_addr, 4
  )});

  a_first_held :
  assert property (@(posedge clk) disable iff (!res_rst_n)
      col_first_valid && !seq_clear |=> col_first_valid && $stable(
      col_first
  ));

  a_results_held_idle :
  assert property (@(posedge clk) disable iff (!res_rst_n) !reg_run_active |=> $stable(
      {col_compared, col_clean, col_fails_raw, col_fails_verify, col_first_valid, col_first}
  ));

  a_clear :
  assert property (@(posedge clk) disable iff (!res_rst_n)
      reg_run_active && seq_clear |=> !col_compared && col_fails_raw == '0 &&
      col_fails_verify == '0 && !col_first_valid && col_first == '0);

  a_pass_start :
  assert property (@(posedge clk) disable iff (!res_rst_n)
      reg_run_active && seq_pass_start && !seq_clear |=> !col_compared && col_clean);

  a_clean_falls_on_fail :
  assert property (@(posedge clk) disable iff (!res_rst_n) $fell(
      col_clean
  ) && $past(
      res_rst_n
  ) |-> $past(
      col_fail_valid || seq_clear
  ));

  a_compared_rises_on_read :
  assert property (@(posedge clk) disable iff (!res_rst_n) $rose(
      col_compared
  ) && $past(
      res_rst_n
  ) && up_cycles == 3'd7 |-> $past(
      test_read, 4
  ));

  // COVER POINTS
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) col_drop);

  c_fn_read_data :
  cover property (@(posedge clk) disable iff (!rst_n) fn_rdata != '0);

  c_raw_fail :
  cover property (@(posedge clk) disable iff (!rst_n) col_fail_valid && col_fail_raw);

  c_verify_fail :
  cover property (@(posedge clk) disable iff (!rst_n) col_fail_valid && !col_fail_raw);

  c_saturated :
  cover property (@(posedge clk) disable iff (!res_rst_n) col_fails_raw == COUNT_MAX);

  c_back_to_back_fails :
  cover property (@(posedge clk) disable iff (!rst_n) col_fail_valid ##1 col_fail_valid);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_mb_collar gd_mb_collar_chk #(
    .ADDR_W(ADDR_W)
) u_mb_collar_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .res_rst_n       (res_rst_n),
    .owned           (owned),
    .pat_valid       (pat_valid),
    .pat_write       (pat_write),
    .pat_addr        (pat_addr),
    .pat_data        (pat_data),
    .pat_raw         (pat_raw),
    .pat_tag         (pat_tag),
    .fn_en           (fn_en),
    .fn_we           (fn_we),
    .fn_addr         (fn_addr),
    .fn_wdata        (fn_wdata),
    .fn_rdata        (fn_rdata),
    .ram_en          (ram_en),
    .ram_we          (ram_we),
    .ram_addr        (ram_addr),
    .ram_wdata       (ram_wdata),
    .ram_raw         (ram_raw),
    .ram_rdata       (ram_rdata),
    .seq_clear       (seq_clear),
    .seq_pass_start  (seq_pass_start),
    .reg_run_active  (reg_run_active),
    .col_fail_valid  (col_fail_valid),
    .col_fail_raw    (col_fail_raw),
    .col_fail_row    (col_fail_row),
    .col_fail_bits   (col_fail_bits),
    .col_drop        (col_drop),
    .col_compared    (col_compared),
    .col_clean       (col_clean),
    .col_fails_raw   (col_fails_raw),
    .col_fails_verify(col_fails_verify),
    .col_first_valid (col_first_valid),
    .col_first       (col_first)
);
