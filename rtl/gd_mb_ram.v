// Repairable line buffer: repair decode, macro, spare rows and read data register.
module gd_mb_ram #(
    parameter integer ADDR_W = 11
) (
    input wire clk,
    input wire rst_n,

    // REQUEST
    input wire                     ram_en,
    input wire                     ram_we,
    input wire [       ADDR_W-1:0] ram_addr,
    input wire [             37:0] ram_wdata,  // logical bits 35:0 unless raw
    input wire                     ram_raw,
    input wire [2*(ADDR_W-2)+15:0] rep_use,

    // READ DATA
    output wire [37:0] ram_rdata
);

  `include "gd_mb_params.vh"

  localparam integer SPARE_WORDS = 8;  // two rows of four words
  localparam integer SPARE_SEL_W = 3;  // entry, word in the row
  localparam integer SPARE_BITS = SPARE_WORDS * MB_DATA_W;

  // REPAIR SET FIELDS
  wire [MB_ROW_W-1:0] spare_row0;
  wire [MB_ROW_W-1:0] spare_row1;
  wire                spare_valid0;
  wire                spare_valid1;
  wire [MB_COL_W-1:0] skip_col0;
  wire [MB_COL_W-1:0] skip_col1;
  wire                skip_valid0;
  wire                skip_valid1;

  assign spare_row0   = rep_use[MB_REP_ROW0+:MB_ROW_W];
  assign spare_row1   = rep_use[MB_REP_ROW1+:MB_ROW_W];
  assign spare_valid0 = rep_use[MB_REP_ROW0_V];
  assign spare_valid1 = rep_use[MB_REP_ROW1_V];
  assign skip_col0    = rep_use[MB_REP_COL0+:MB_COL_W];
  assign skip_col1    = rep_use[MB_REP_COL1+:MB_COL_W];
  assign skip_valid0  = rep_use[MB_REP_COL0_V];

  // A second valid column equal to the first is dropped, so the pair always acts as a set and
  // the shift and unshift below stay inverse for any register contents.
  assign skip_valid1  = rep_use[MB_REP_COL1_V] && !(skip_valid0 && (skip_col1 == skip_col0));

  // ROW MATCH
  wire [   MB_ROW_W-1:0] request_row;
  wire                   match0;
  wire                   match1;
  wire                   spare_hit;
  wire [SPARE_SEL_W-1:0] spare_sel;
  wire                   spare_write;

  assign request_row = ram_addr[ADDR_W-1:MB_WORD_SEL_W];
  assign match0      = spare_valid0 && (spare_row0 == request_row);
  assign match1      = spare_valid1 && (spare_row1 == request_row);
  assign spare_hit   = !ram_raw && (match0 || match1);
  assign spare_sel   = {!match0, ram_addr[MB_WORD_SEL_W-1:0]};
  assign spare_write = ram_en && ram_we && spare_hit;

  // WRITE COLUMN SHIFT
  // Logical bit i sits at bit i + 2 of the source, so a column with n skipped columns below it
  // takes source bit p + 2 - n, and the zero padding fills the unused top columns.
  wire [MB_PHYS_W+1:0] shift_source;
  wire [MB_PHYS_W-1:0] shifted;

  assign shift_source = {2'b00, ram_wdata[MB_DATA_W-1:0], 2'b00};

  genvar p;
  generate
    for (p = 0; p < MB_PHYS_W; p = p + 1) begin : g_column
      localparam [MB_COL_W-1:0] COLUMN = p;
      wire below0;
      wire below1;
      wire skipped;

      if (p == 0) begin : g_first
        assign below0 = 1'b0;
        assign below1 = 1'b0;
      end else begin : g_above
        assign below0 = skip_valid0 && (skip_col0 < COLUMN);
        assign below1 = skip_valid1 && (skip_col1 < COLUMN);
      end

      assign skipped = (skip_valid0 && (skip_col0 == COLUMN)) ||
          (skip_valid1 && (skip_col1 == COLUMN));

      assign shifted[p] = skipped ? 1'b0 : (below0 && below1) ? shift_source[p] :
          (below0 || below1) ? shift_source[p+1] : shift_source[p+2];
    end
  endgenerate

  // MACRO
  wire [MB_MACRO_W-1:0] macro_wdata;
  // Bit 38 is written 0 and never read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MB_MACRO_W-1:0] macro_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign macro_wdata = {1'b0, ram_raw ? ram_wdata : shifted};

  gd_mb_sram #(
      .ADDR_W(ADDR_W)
  ) u_sram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(macro_wdata),
      .rdata(macro_rdata)
  );

  // SPARE ROWS
  reg [SPARE_BITS-1:0] spare_q;

  genvar w;
  generate
    for (w = 0; w < SPARE_WORDS; w = w + 1) begin : g_spare
      localparam [SPARE_SEL_W-1:0] WORD = w;

      always @(posedge clk) begin
        if (spare_write && (spare_sel == WORD))
          spare_q[w*MB_DATA_W+:MB_DATA_W] <= ram_wdata[MB_DATA_W-1:0];
      end
    end
  endgenerate

  // READ REQUEST, STAGE T + 1
  // The row match and the skip set are registered with a read, so the read stage has only the
  // macro output ahead of its muxes, and a read unshifts through the set of its own request.
  reg                   read_s1;
  reg                   raw_s1;
  reg                   hit_s1;
  reg [SPARE_SEL_W-1:0] spare_sel_s1;
  reg [   MB_COL_W-1:0] skip_col0_s1;
  reg [   MB_COL_W-1:0] skip_col1_s1;
  reg                   skip_valid0_s1;
  reg                   skip_valid1_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      raw_s1  <= 1'b0;
      hit_s1  <= 1'b0;
    end else begin
      read_s1 <= ram_en && !ram_we;
      raw_s1  <= ram_raw;
      hit_s1  <= spare_hit;
    end
  end

  always @(posedge clk) begin
    if (ram_en && !ram_we) begin
      spare_sel_s1   <= spare_sel;
      skip_col0_s1   <= skip_col0;
      skip_col1_s1   <= skip_col1;
      skip_valid0_s1 <= skip_valid0;
      skip_valid1_s1 <= skip_valid1;
    end
  end

  // READ UNSHIFT
  // Logical bit i comes from column i + n, where n is 0 with no skipped column at or below i,
  // 2 with both at or below i + 1, and 1 otherwise.
  wire [MB_DATA_W-1:0] unshifted;

  genvar i;
  generate
    for (i = 0; i < MB_DATA_W; i = i + 1) begin : g_bit
      localparam [MB_COL_W-1:0] BIT = i;
      localparam [MB_COL_W-1:0] NEXT = i + 1;
      wire skip_at_or_below;
      wire both_at_or_below_next;

      assign skip_at_or_below = (skip_valid0_s1 && (skip_col0_s1 <= BIT)) ||
          (skip_valid1_s1 && (skip_col1_s1 <= BIT));
      assign both_at_or_below_next = skip_valid0_s1 && (skip_col0_s1 <= NEXT) &&
          skip_valid1_s1 && (skip_col1_s1 <= NEXT);

      assign unshifted[i] = !skip_at_or_below ? macro_rdata[i] :
          both_at_or_below_next ? macro_rdata[i+2] : macro_rdata[i+1];
    end
  endgenerate

  // READ DATA, STAGE T + 2
  // Raw reads return the physical columns. Repaired reads return the logical bits with 37:36 low.
  wire [MB_DATA_W-1:0] spare_word;
  reg  [MB_PHYS_W-1:0] rdata_s2;

  assign spare_word = spare_q[spare_sel_s1*MB_DATA_W+:MB_DATA_W];

  always @(posedge clk) begin
    if (read_s1) begin
      if (raw_s1) rdata_s2 <= macro_rdata[MB_PHYS_W-1:0];
      else rdata_s2 <= {2'b00, hit_s1 ? spare_word : unshifted};
    end
  end

  assign ram_rdata = rdata_s2;

endmodule
