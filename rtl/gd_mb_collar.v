// Test collar of one line buffer: ownership, request mux, compare, fail word and results.
module gd_mb_collar #(
    parameter integer ADDR_W = 11
) (
    input wire clk,
    input wire rst_n,      // functional domain
    input wire res_rst_n,  // register domain, results only
    input wire owned,

    // TEST BUS
    input wire              pat_valid,
    input wire              pat_write,
    input wire [ADDR_W-1:0] pat_addr,
    input wire [      37:0] pat_data,
    input wire              pat_raw,
    input wire [       9:0] pat_tag,

    // FUNCTIONAL PORT
    input  wire              fn_en,
    input  wire              fn_we,
    input  wire [ADDR_W-1:0] fn_addr,
    input  wire [      35:0] fn_wdata,
    output wire [      35:0] fn_rdata,

    // MEMORY PORT
    output wire              ram_en,
    output wire              ram_we,
    output wire [ADDR_W-1:0] ram_addr,
    output wire [      37:0] ram_wdata,
    output wire              ram_raw,
    input  wire [      37:0] ram_rdata,

    // RUN CONTROL
    input wire seq_clear,
    input wire seq_pass_start,
    input wire reg_run_active,

    // FAIL WORD
    output wire              col_fail_valid,
    output wire              col_fail_raw,
    output wire [ADDR_W-3:0] col_fail_row,
    output wire [      37:0] col_fail_bits,

    // RESULTS
    output wire               col_drop,
    output wire               col_compared,
    output wire               col_clean,
    output wire [       15:0] col_fails_raw,
    output wire [       15:0] col_fails_verify,
    output wire               col_first_valid,
    output wire [ADDR_W+47:0] col_first
);

  `include "gd_mb_params.vh"

  localparam integer TAG_W = 1 + MB_BG_W + MB_ELEM_IDX_W + MB_OP_IDX_W;
  localparam [MB_COUNT_W-1:0] COUNT_MAX = {MB_COUNT_W{1'b1}};
  localparam [MB_COUNT_W-1:0] COUNT_ONE = 1;
  localparam [MB_PHYS_W-1:0] VERIFY_MASK = {{(MB_PHYS_W - MB_DATA_W) {1'b0}}, {MB_DATA_W{1'b1}}};

  // TEST BUS REGISTER, STAGE C + 2
  reg                 bus_valid_q;
  reg                 bus_write_q;
  reg                 bus_raw_q;
  reg [   ADDR_W-1:0] bus_addr_q;
  reg [MB_PHYS_W-1:0] bus_data_q;
  reg [    TAG_W-1:0] bus_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid_q <= 1'b0;
      bus_write_q <= 1'b0;
      bus_raw_q   <= 1'b0;
    end else begin
      bus_valid_q <= pat_valid && owned;
      bus_write_q <= pat_write;
      bus_raw_q   <= pat_raw;
    end
  end

  always @(posedge clk) begin
    if (pat_valid && owned) begin
      bus_addr_q <= pat_addr;
      bus_data_q <= pat_data;
      bus_tag_q  <= pat_tag;
    end
  end

  // REQUEST MUX
  // Functional requests pass combinationally, so their decode and macro access fall in cycle t.
  assign ram_en    = owned ? bus_valid_q : (fn_en && rst_n);
  assign ram_we    = owned ? bus_write_q : fn_we;
  assign ram_addr  = owned ? bus_addr_q : fn_addr;
  assign ram_wdata = owned ? bus_data_q : {{(MB_PHYS_W - MB_DATA_W) {1'b0}}, fn_wdata};
  assign ram_raw   = owned && bus_raw_q;

  // FUNCTIONAL READS AND DROPS
  reg drop_q;
  reg fn_read_s1;
  reg fn_read_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q     <= 1'b0;
      fn_read_s1 <= 1'b0;
      fn_read_s2 <= 1'b0;
    end else begin
      drop_q     <= fn_en && owned;
      fn_read_s1 <= fn_en && !fn_we && !owned;
      fn_read_s2 <= fn_read_s1;
    end
  end

  assign col_drop = drop_q;
  assign fn_rdata = ram_rdata[MB_DATA_W-1:0] & {MB_DATA_W{fn_read_s2}};

  // EXPECTED DATA, STAGES C + 3 AND C + 4
  wire                 test_read;
  reg                  cmp_valid_s3;
  reg                  cmp_valid_s4;
  reg                  raw_s3;
  reg                  raw_s4;
  reg  [MB_PHYS_W-1:0] expect_s3;
  reg  [MB_PHYS_W-1:0] expect_s4;
  reg  [   ADDR_W-1:0] addr_s3;
  reg  [   ADDR_W-1:0] addr_s4;
  reg  [    TAG_W-1:0] tag_s3;
  reg  [    TAG_W-1:0] tag_s4;

  assign test_read = owned && bus_valid_q && !bus_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_s3 <= 1'b0;
      cmp_valid_s4 <= 1'b0;
    end else begin
      cmp_valid_s3 <= test_read;
      cmp_valid_s4 <= cmp_valid_s3;
    end
  end

  always @(posedge clk) begin
    if (test_read) begin
      raw_s3    <= bus_raw_q;
      expect_s3 <= bus_data_q;
      addr_s3   <= bus_addr_q;
      tag_s3    <= bus_tag_q;
    end
    if (cmp_valid_s3) begin
      raw_s4    <= raw_s3;
      expect_s4 <= expect_s3;
      addr_s4   <= addr_s3;
      tag_s4    <= tag_s3;
    end
  end

  // COMPARE AND FAIL WORD, STAGE C + 5
  wire [MB_PHYS_W-1:0] fail_bits_s4;
  reg                  fail_valid_s5;
  reg                  cmp_done_s5;
  reg                  fail_raw_s5;
  reg  [MB_PHYS_W-1:0] fail_bits_s5;
  reg  [   ADDR_W-1:0] fail_addr_s5;
  reg  [    TAG_W-1:0] fail_tag_s5;

  assign fail_bits_s4 = (ram_rdata ^ expect_s4) & (raw_s4 ? {MB_PHYS_W{1'b1}} : VERIFY_MASK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid_s5 <= 1'b0;
      cmp_done_s5   <= 1'b0;
    end else begin
      fail_valid_s5 <= cmp_valid_s4 && (|fail_bits_s4);
      cmp_done_s5   <= cmp_valid_s4;
    end
  end

  always @(posedge clk) begin
    if (cmp_valid_s4) begin
      fail_raw_s5  <= raw_s4;
      fail_bits_s5 <= fail_bits_s4;
      fail_addr_s5 <= addr_s4;
      fail_tag_s5  <= tag_s4;
    end
  end

  assign col_fail_valid = fail_valid_s5;
  assign col_fail_raw   = fail_raw_s5;
  assign col_fail_row   = fail_addr_s5[ADDR_W-1:MB_WORD_SEL_W];
  assign col_fail_bits  = fail_bits_s5;

  // RESULTS
  reg                   compared_q;
  reg                   clean_q;
  reg  [MB_COUNT_W-1:0] fails_raw_q;
  reg  [MB_COUNT_W-1:0] fails_verify_q;
  reg                   first_valid_q;
  reg  [MB_FIRST_W-1:0] first_q;

  wire                  count_raw;
  wire                  count_verify;

  assign count_raw    = fail_valid_s5 && fail_raw_s5 && (fails_raw_q != COUNT_MAX);
  assign count_verify = fail_valid_s5 && !fail_raw_s5 && (fails_verify_q != COUNT_MAX);

  always @(posedge clk or negedge res_rst_n) begin
    if (!res_rst_n) begin
      compared_q     <= 1'b0;
      clean_q        <= 1'b0;
      fails_raw_q    <= {MB_COUNT_W{1'b0}};
      fails_verify_q <= {MB_COUNT_W{1'b0}};
      first_valid_q  <= 1'b0;
      first_q        <= {MB_FIRST_W{1'b0}};
    end else if (reg_run_active) begin
      if (seq_clear) begin
        compared_q     <= 1'b0;
        clean_q        <= 1'b0;
        fails_raw_q    <= {MB_COUNT_W{1'b0}};
        fails_verify_q <= {MB_COUNT_W{1'b0}};
        first_valid_q  <= 1'b0;
        first_q        <= {MB_FIRST_W{1'b0}};
      end else begin
        if (seq_pass_start) begin
          compared_q <= 1'b0;
          clean_q    <= 1'b1;
        end else begin
          if (cmp_done_s5) compared_q <= 1'b1;
          if (fail_valid_s5) clean_q <= 1'b0;
        end
        if (count_raw) fails_raw_q <= fails_raw_q + COUNT_ONE;
        if (count_verify) fails_verify_q <= fails_verify_q + COUNT_ONE;
        if (fail_valid_s5 && !first_valid_q) begin
          first_valid_q <= 1'b1;
          first_q       <= {fail_tag_s5, fail_addr_s5, fail_bits_s5};
        end
      end
    end
  end

  assign col_compared     = compared_q;
  assign col_clean        = clean_q;
  assign col_fails_raw    = fails_raw_q;
  assign col_fails_verify = fails_verify_q;
  assign col_first_valid  = first_valid_q;
  assign col_first        = first_q;

endmodule
