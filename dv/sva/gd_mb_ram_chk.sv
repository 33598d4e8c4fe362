// Bound checker of gd_mb_ram: macro request, spare rows, read data and a shadow of the stored words.
module gd_mb_ram_chk #(
    parameter integer ADDR_W = 11
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ram_en,
    input logic                     ram_we,
    input logic [       ADDR_W-1:0] ram_addr,
    input logic [             37:0] ram_wdata,
    input logic                     ram_raw,
    input logic [2*(ADDR_W-2)+15:0] rep_use,
    input logic [             37:0] ram_rdata,
    input logic [             38:0] macro_wdata,
    input logic [             37:0] macro_rdata,
    input logic                     spare_write,
    input logic [              2:0] spare_sel,
    input logic                     read_s1,
    input logic                     raw_s1,
    input logic                     hit_s1
);

  `include "gd_mb_params.vh"

  // The reset clears the read tracking flops and also disables the properties, which the linter
  // takes for a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  localparam integer WORDS = 1 << ADDR_W;
  localparam integer REP_W = 2 * (ADDR_W - 2) + 16;

  // REFERENCE SHIFT
  // Walks the physical columns and hands out the logical bits in order, independent of the
  // count logic in the design.
  function automatic logic [MB_PHYS_W-1:0] skip_mask(input logic [REP_W-1:0] set);
    skip_mask = '0;
    if (set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] <= MB_COL_LAST)
      skip_mask[set[MB_REP_COL0+:MB_COL_W]] = 1'b1;
    if (set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] <= MB_COL_LAST)
      skip_mask[set[MB_REP_COL1+:MB_COL_W]] = 1'b1;
  endfunction

  function automatic logic [MB_PHYS_W-1:0] spec_shift(input logic [MB_DATA_W-1:0] data,
                                                      input logic [REP_W-1:0] set);
    logic [MB_PHYS_W-1:0] skip;
    int bit_index;
    skip = skip_mask(set);
    spec_shift = '0;
    bit_index = 0;
    for (int column = 0; column < MB_PHYS_W; column++) begin
      if (!skip[column]) begin
        if (bit_index < MB_DATA_W) spec_shift[column] = data[bit_index];
        bit_index++;
      end
    end
  endfunction

  function automatic logic [MB_DATA_W-1:0] spec_unshift(input logic [MB_PHYS_W-1:0] word,
                                                        input logic [REP_W-1:0] set);
    logic [MB_PHYS_W-1:0] skip;
    int bit_index;
    skip = skip_mask(set);
    spec_unshift = '0;
    bit_index = 0;
    for (int column = 0; column < MB_PHYS_W; column++) begin
      if (!skip[column]) begin
        if (bit_index < MB_DATA_W) spec_unshift[bit_index] = word[column];
        bit_index++;
      end
    end
  endfunction

  function automatic logic row_match(input logic [REP_W-1:0] set, input logic [ADDR_W-3:0] row);
    row_match = (set[MB_REP_ROW0_V] && set[MB_REP_ROW0+:MB_ROW_W] == row) ||
        (set[MB_REP_ROW1_V] && set[MB_REP_ROW1+:MB_ROW_W] == row);
  endfunction

  // SHADOW OF THE STORED WORDS
  // The physical word is known after any write. The logical word is known after a repaired write
  // and counts only while the repair set is the one it was written through, so every change of
  // rep_use starts a new epoch.
  logic        [MB_PHYS_W-1:0] shadow_phys         [WORDS];
  logic                        shadow_phys_known   [WORDS];
  logic        [MB_DATA_W-1:0] shadow_logical      [WORDS];
  logic                        shadow_logical_known[WORDS];
  int unsigned                 shadow_epoch        [WORDS];
  int unsigned                 epoch;
  logic        [    REP_W-1:0] last_set;

  initial begin
    epoch = 0;
    last_set = '0;
    for (int a = 0; a < WORDS; a++) begin
      shadow_phys_known[a] = 1'b0;
      shadow_logical_known[a] = 1'b0;
      shadow_epoch[a] = 0;
    end
  end

  logic request_read;
  logic request_write;
  logic set_changed;

  assign request_read  = ram_en && !ram_we;
  assign request_write = ram_en && ram_we;
  assign set_changed   = (rep_use !== last_set);

  always @(posedge clk) begin
    last_set <= rep_use;
    if (set_changed) epoch <= epoch + 1;
    if (request_write) begin
      shadow_phys_known[ram_addr] <= 1'b1;
      shadow_phys[ram_addr] <= ram_raw ? ram_wdata : spec_shift(ram_wdata[MB_DATA_W-1:0], rep_use);
      shadow_logical_known[ram_addr] <= !ram_raw;
      shadow_logical[ram_addr] <= ram_wdata[MB_DATA_W-1:0];
      shadow_epoch[ram_addr] <= set_changed ? epoch + 1 : epoch;
    end
  end

  // READ TRACKING
  // The testbench macro model injects faults, so the expected word of a read that misses the
  // spare rows is built from what the macro returned. The round trip through the shifter is
  // checked only on reads where the macro returned the word the shadow holds.
  logic                 read_s1_ref;
  logic                 raw_s1_ref;
  logic                 hit_s1_ref;
  logic                 logical_known_s1;
  logic                 phys_known_s1;
  logic [    REP_W-1:0] set_s1;
  logic [MB_DATA_W-1:0] logical_s1;
  logic [MB_PHYS_W-1:0] phys_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_s1_ref <= 1'b0;
    else read_s1_ref <= request_read;
  end

  always @(posedge clk) begin
    raw_s1_ref <= ram_raw;
    hit_s1_ref <= !ram_raw && row_match(rep_use, ram_addr[ADDR_W-1:2]);
    logical_known_s1 <= !set_changed && shadow_logical_known[ram_addr] && shadow_epoch[ram_addr] == epoch;
    phys_known_s1 <= shadow_phys_known[ram_addr];
    set_s1 <= rep_use;
    logical_s1 <= shadow_logical[ram_addr];
    phys_s1 <= shadow_phys[ram_addr];
  end

  logic                 check_s2;
  logic                 round_trip_s2;
  logic [MB_PHYS_W-1:0] expect_s2;
  logic [MB_DATA_W-1:0] logical_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_s2      <= 1'b0;
      round_trip_s2 <= 1'b0;
    end else begin
      check_s2 <= read_s1_ref && (raw_s1_ref || !hit_s1_ref || logical_known_s1);
      round_trip_s2 <= read_s1_ref && !raw_s1_ref && logical_known_s1 &&
          (hit_s1_ref || (phys_known_s1 && macro_rdata == phys_s1));
    end
  end

  always @(posedge clk) begin
    logical_s2 <= logical_s1;
    if (raw_s1_ref) expect_s2 <= macro_rdata;
    else if (hit_s1_ref) expect_s2 <= {2'b00, logical_s1};
    else expect_s2 <= {2'b00, spec_unshift(macro_rdata, set_s1)};
  end

  // MACRO REQUEST
  a_top_column_zero :
  assert property (@(posedge clk) request_write |-> !macro_wdata[MB_MACRO_W-1]);

  a_raw_write_as_is :
  assert property (@(posedge clk) request_write && ram_raw |-> macro_wdata[MB_PHYS_W-1:0] == ram_wdata);

  a_repaired_write_shifted :
  assert property (@(posedge clk)
      request_write && !ram_raw |-> macro_wdata[MB_PHYS_W-1:0] == spec_shift(
      ram_wdata[MB_DATA_W-1:0], rep_use
  ));

  // SPARE ROWS
  a_raw_write_no_spare :
  assert property (@(posedge clk) ram_raw |-> !spare_write);

  a_raw_read_no_spare :
  assert property (@(posedge clk) disable iff (!rst_n) read_s1 && raw_s1 |-> !hit_s1);

  a_spare_write_on_match :
  assert property (@(posedge clk) spare_write == (request_write && !ram_raw && row_match(
      rep_use, ram_addr[ADDR_W-1:2]
  )));

  a_spare_entry0_first :
  assert property (@(posedge clk)
      spare_write && rep_use[MB_REP_ROW0_V] && rep_use[MB_REP_ROW0+:MB_ROW_W] == ram_addr[ADDR_W-1:2]
      |-> !spare_sel[2]);

  a_spare_word :
  assert property (@(posedge clk) spare_write |-> spare_sel[1:0] == ram_addr[1:0]);

  // READ LATENCY
  a_read_stage :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> read_s1 == $past(
      request_read
  ));

  a_data_only_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(read_s1) |-> $stable(ram_rdata));

  a_repaired_top_bits_low :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      read_s1 && !raw_s1
  ) |-> ram_rdata[MB_PHYS_W-1:MB_DATA_W] == '0);

  // READ DATA
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) check_s2 |-> ram_rdata == expect_s2);

  a_round_trip :
  assert property (@(posedge clk) disable iff (!rst_n) round_trip_s2 |-> ram_rdata == {2'b00, logical_s2});

  // COVER POINTS
  c_spare_write :
  cover property (@(posedge clk) disable iff (!rst_n) spare_write);

  c_spare_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_s1 && hit_s1);

  c_two_columns :
  cover property (@(posedge clk) disable iff (!rst_n)
      request_write && !ram_raw && rep_use[MB_REP_COL0_V] && rep_use[MB_REP_COL1_V]);

  c_write_then_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      request_write ##1 request_read && ram_addr == $past(
      ram_addr
  ));

  c_round_trip_shifted :
  cover property (@(posedge clk) disable iff (!rst_n) round_trip_s2 && $past(!hit_s1_ref));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_mb_ram gd_mb_ram_chk #(
    .ADDR_W(ADDR_W)
) u_mb_ram_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ram_en     (ram_en),
    .ram_we     (ram_we),
    .ram_addr   (ram_addr),
    .ram_wdata  (ram_wdata),
    .ram_raw    (ram_raw),
    .rep_use    (rep_use),
    .ram_rdata  (ram_rdata),
    .macro_wdata(macro_wdata),
    .macro_rdata(macro_rdata[37:0]),
    .spare_write(spare_write),
    .spare_sel  (spare_sel),
    .read_s1    (read_s1),
    .raw_s1     (raw_s1),
    .hit_s1     (hit_s1)
);
