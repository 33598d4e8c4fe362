// Address order and data background of the memory BIST, registered onto the test bus.
module gd_mb_pattern #(
    parameter integer ADDR_W = 11
) (
    input wire clk,
    input wire rst_n, // functional domain

    // OPERATION
    input wire              seq_op_valid,
    input wire              seq_op_write,
    input wire              seq_op_invert,
    input wire [ADDR_W-1:0] seq_op_index,
    input wire              seq_op_down,
    input wire              seq_fast_row,
    input wire [       1:0] seq_bg,
    input wire              seq_raw,
    input wire [       3:0] seq_elem,
    input wire [       2:0] seq_op_num,

    // TEST BUS
    output wire              pat_valid,
    output wire              pat_write,
    output wire [ADDR_W-1:0] pat_addr,
    output wire [      37:0] pat_data,
    output wire              pat_raw,
    output wire [       9:0] pat_tag     // verify, background, entry, operation
);

  `include "gd_mb_params.vh"

  localparam integer TAG_W = 1 + MB_BG_W + MB_ELEM_IDX_W + MB_OP_IDX_W;

  // Bit b of the word is b[0] for the column stripe.
  localparam [MB_PHYS_W-1:0] ODD_BITS = {(MB_PHYS_W / 2) {2'b10}};

  // ADDRESS
  // N is a power of two, so N - 1 - i is the complement of i.
  wire [ADDR_W-1:0] step_index;
  wire [ADDR_W-1:0] addr_now;
  wire              row_odd;

  assign step_index = seq_op_down ? ~seq_op_index : seq_op_index;
  assign addr_now = seq_fast_row ?
      {step_index[MB_ROW_W-1:0], step_index[ADDR_W-1:MB_ROW_W]} : step_index;
  assign row_odd = addr_now[MB_WORD_SEL_W];

  // BACKGROUND
  reg [MB_PHYS_W-1:0] background;

  always @(*) begin
    case (seq_bg)
      MB_BG_CHECKER:    background = row_odd ? ~ODD_BITS : ODD_BITS;
      MB_BG_ROW_STRIPE: background = {MB_PHYS_W{row_odd}};
      MB_BG_COL_STRIPE: background = ODD_BITS;
      default:          background = {MB_PHYS_W{1'b0}};
    endcase
  end

  // TEST BUS REGISTERS
  reg                 valid_q;
  reg                 write_q;
  reg [   ADDR_W-1:0] addr_q;
  reg [MB_PHYS_W-1:0] data_q;
  reg                 raw_q;
  reg [    TAG_W-1:0] tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      write_q <= 1'b0;
      addr_q  <= {ADDR_W{1'b0}};
      data_q  <= {MB_PHYS_W{1'b0}};
      raw_q   <= 1'b0;
      tag_q   <= {TAG_W{1'b0}};
    end else begin
      valid_q <= seq_op_valid;
      write_q <= seq_op_valid && seq_op_write;
      addr_q  <= addr_now;
      data_q  <= seq_op_invert ? ~background : background;
      raw_q   <= seq_raw;
      tag_q   <= {!seq_raw, seq_bg, seq_elem, seq_op_num};
    end
  end

  // OUTPUTS
  assign pat_valid = valid_q;
  assign pat_write = write_q;
  assign pat_addr  = addr_q;
  assign pat_data  = data_q;
  assign pat_raw   = raw_q;
  assign pat_tag   = tag_q;

endmodule
