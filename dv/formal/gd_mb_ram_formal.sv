// A repaired write and a later repaired read of one address agree for every repair set, at ADDR_W = 5.
module gd_mb_ram_formal (
    input wire        clk,
    input wire        en_in,
    input wire        we_in,
    input wire [ 4:0] addr_in,
    input wire [37:0] wdata_in,
    input wire        raw_in,
    input wire [21:0] rep_in,    // taken in reset and held
    input wire [ 4:0] watch_in   // taken in reset and held
);

  localparam integer ADDR_W = 5;

  `include "gd_mb_params.vh"

  function automatic columns_legal;
    input [MB_REP_W-1:0] set;
    begin
      columns_legal = !(set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] > MB_COL_LAST) &&
          !(set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] > MB_COL_LAST) &&
          !(set[MB_REP_COL0_V] && set[MB_REP_COL1_V] &&
            set[MB_REP_COL0+:MB_COL_W] == set[MB_REP_COL1+:MB_COL_W]);
    end
  endfunction

  // Logical bit i goes to the i-th column that is not skipped, and other columns hold 0.
  function automatic [MB_PHYS_W-1:0] spread;
    input [MB_DATA_W-1:0] data;
    input [MB_REP_W-1:0] set;
    integer p;
    integer next_bit;
    reg skipped;
    begin
      spread   = {MB_PHYS_W{1'b0}};
      next_bit = 0;
      for (p = 0; p < MB_PHYS_W; p = p + 1) begin
        skipped = (set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] == p) ||
            (set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] == p);
        if (!skipped) begin
          if (next_bit < MB_DATA_W) spread[p] = data[next_bit];
          next_bit = next_bit + 1;
        end
      end
    end
  endfunction

  // RESET
  reg rst_n = 1'b0;

  always @(posedge clk) rst_n <= 1'b1;

  // REPAIR SET AND WATCHED ADDRESS
  reg [MB_REP_W-1:0] rep_q;
  reg [  ADDR_W-1:0] watch_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      rep_q   <= rep_in;
      watch_q <= watch_in;
    end
  end

  // DESIGN UNDER TEST
  wire [MB_PHYS_W-1:0] ram_rdata;

  gd_mb_ram #(
      .ADDR_W(ADDR_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ram_en   (en_in),
      .ram_we   (we_in),
      .ram_addr (addr_in),
      .ram_wdata(wdata_in),
      .ram_raw  (raw_in),
      .rep_use  (rep_q),
      .ram_rdata(ram_rdata)
  );

  // ENVIRONMENT
  // Raw writes bypass the repair, so none may change the watched word.
  wire watched = en_in && addr_in == watch_q;

  always @(*) begin
    if (rst_n) begin
      assume (columns_legal(rep_q));
      assume (!(watched && we_in && raw_in));
    end
  end

  // LAST REPAIRED WRITE OF THE WATCHED ADDRESS
  reg                 written_q = 1'b0;
  reg [MB_DATA_W-1:0] data_q;
  reg                 check_s1 = 1'b0;
  reg                 check_s2 = 1'b0;
  reg [MB_DATA_W-1:0] expect_s1;
  reg [MB_DATA_W-1:0] expect_s2;

  always @(posedge clk) begin
    if (rst_n && watched && we_in && !raw_in) begin
      written_q <= 1'b1;
      data_q    <= wdata_in[MB_DATA_W-1:0];
    end
    check_s1  <= rst_n && watched && !we_in && !raw_in && written_q;
    expect_s1 <= data_q;
    check_s2  <= check_s1;
    expect_s2 <= expect_s1;
  end

  // STORED WORD
  // The macro holds the spread word, and a spare row that takes the address holds the word
  // itself. Stated for every cycle, these let the proof run by induction.
  wire [MB_ROW_W-1:0] watch_row = watch_q[ADDR_W-1:MB_WORD_SEL_W];
  wire watch_hit0 = rep_q[MB_REP_ROW0_V] && rep_q[MB_REP_ROW0+:MB_ROW_W] == watch_row;
  wire watch_hit1 = rep_q[MB_REP_ROW1_V] && rep_q[MB_REP_ROW1+:MB_ROW_W] == watch_row;
  wire [2:0] watch_spare = {!watch_hit0, watch_q[MB_WORD_SEL_W-1:0]};
  wire [MB_MACRO_W-1:0] macro_word = dut.u_sram.g_array.u_ram.mem[watch_q];
  wire [MB_DATA_W-1:0] spare_word = dut.spare_q[watch_spare*MB_DATA_W+:MB_DATA_W];

  always @(*) begin
    if (rst_n && written_q) begin
      p_macro_word : assert (macro_word == {1'b0, spread(data_q, rep_q)});
      if (watch_hit0 || watch_hit1) begin
        p_spare_word : assert (spare_word == data_q);
      end
    end
  end

  // READ DATA
  always @(*) begin
    if (check_s2) begin
      p_read_returns_write : assert (ram_rdata == {2'b00, expect_s2});
    end
  end

  a_read_returns_write :
  assert property (@(posedge clk) !check_s2 || ram_rdata == {2'b00, expect_s2});

  // REACH
  always @(*) begin
    if (check_s2) begin
      c_two_skipped :
      cover (rep_q[MB_REP_COL0_V] && rep_q[MB_REP_COL1_V] &&
                             rep_q[MB_REP_COL0+:MB_COL_W] > rep_q[MB_REP_COL1+:MB_COL_W]);
      c_spare_row :
      cover (rep_q[MB_REP_ROW1_V] && !rep_q[MB_REP_ROW0_V] &&
                           rep_q[MB_REP_ROW1+:MB_ROW_W] == watch_q[ADDR_W-1:MB_WORD_SEL_W]);
    end
  end

endmodule
