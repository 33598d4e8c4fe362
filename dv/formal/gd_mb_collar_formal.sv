// Two collars of the reduced build that differ only in their functional requests drive the same
// memory port while owned.
module gd_mb_collar_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        res_rst_n,
    input wire        owned,
    input wire        pat_valid,
    input wire        pat_write,
    input wire [ 4:0] pat_addr,
    input wire [37:0] pat_data,
    input wire        pat_raw,
    input wire [ 9:0] pat_tag,
    input wire        seq_clear,
    input wire        seq_pass_start,
    input wire        reg_run_active,
    input wire [37:0] ram_rdata,
    input wire        fn_en_a,
    input wire        fn_we_a,
    input wire [ 4:0] fn_addr_a,
    input wire [35:0] fn_wdata_a,
    input wire        fn_en_b,
    input wire        fn_we_b,
    input wire [ 4:0] fn_addr_b,
    input wire [35:0] fn_wdata_b
);

  localparam integer ADDR_W = 5;

  `include "gd_mb_params.vh"

  // POWER-UP
  // Both reset pins are low in the first cycle, and free from then on.
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n && !res_rst_n);
  end

  // COLLARS
  wire              ram_en_a;
  wire              ram_we_a;
  wire [ADDR_W-1:0] ram_addr_a;
  wire [      37:0] ram_wdata_a;
  wire              ram_raw_a;
  wire              ram_en_b;
  wire              ram_we_b;
  wire [ADDR_W-1:0] ram_addr_b;
  wire [      37:0] ram_wdata_b;
  wire              ram_raw_b;

  gd_mb_collar #(
      .ADDR_W(ADDR_W)
  ) collar_a (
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
      .fn_en           (fn_en_a),
      .fn_we           (fn_we_a),
      .fn_addr         (fn_addr_a),
      .fn_wdata        (fn_wdata_a),
      .fn_rdata        (),
      .ram_en          (ram_en_a),
      .ram_we          (ram_we_a),
      .ram_addr        (ram_addr_a),
      .ram_wdata       (ram_wdata_a),
      .ram_raw         (ram_raw_a),
      .ram_rdata       (ram_rdata),
      .seq_clear       (seq_clear),
      .seq_pass_start  (seq_pass_start),
      .reg_run_active  (reg_run_active),
      .col_fail_valid  (),
      .col_fail_raw    (),
      .col_fail_row    (),
      .col_fail_bits   (),
      .col_drop        (),
      .col_compared    (),
      .col_clean       (),
      .col_fails_raw   (),
      .col_fails_verify(),
      .col_first_valid (),
      .col_first       ()
  );

  gd_mb_collar #(
      .ADDR_W(ADDR_W)
  ) collar_b (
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
      .fn_en           (fn_en_b),
      .fn_we           (fn_we_b),
      .fn_addr         (fn_addr_b),
      .fn_wdata        (fn_wdata_b),
      .fn_rdata        (),
      .ram_en          (ram_en_b),
      .ram_we          (ram_we_b),
      .ram_addr        (ram_addr_b),
      .ram_wdata       (ram_wdata_b),
      .ram_raw         (ram_raw_b),
      .ram_rdata       (ram_rdata),
      .seq_clear       (seq_clear),
      .seq_pass_start  (seq_pass_start),
      .reg_run_active  (reg_run_active),
      .col_fail_valid  (),
      .col_fail_raw    (),
      .col_fail_row    (),
      .col_fail_bits   (),
      .col_drop        (),
      .col_compared    (),
      .col_clean       (),
      .col_fails_raw   (),
      .col_fails_verify(),
      .col_first_valid (),
      .col_first       ()
  );

  // TEST WRITE OF THE LAST CYCLE
  reg test_write_q = 1'b0;

  always @(posedge clk) test_write_q <= owned && pat_valid && pat_write;

  // OWNED PORT
  // A write reaching the macro while owned must come from the test bus of the cycle before,
  // and the functional requests must not change any pin of an enabled access.
  wire write_a = ram_en_a && ram_we_a;
  wire same_access = ram_en_a == ram_en_b && (!ram_en_a || (ram_we_a == ram_we_b &&
      ram_addr_a == ram_addr_b && ram_wdata_a == ram_wdata_b && ram_raw_a == ram_raw_b));

  always @(*) begin
    if (started && owned) begin
      p_write_from_test : assert (!write_a || test_write_q);
      p_no_functional_effect : assert (same_access);
    end
  end

  a_write_from_test :
  assert property (@(posedge clk) !(started && owned) || !write_a || test_write_q);

  a_no_functional_effect :
  assert property (@(posedge clk) !(started && owned) || same_access);

  // REACH
  always @(*) begin
    if (started && owned) begin
      c_test_write : cover (write_a && fn_en_a && fn_we_a);
      c_functional_differs : cover (ram_en_a && fn_en_a && fn_we_a && !fn_en_b);
    end
  end

endmodule
