// Bound checker of gd_mb_pattern: address order, background word and tag of every test bus operation.
module gd_mb_pattern_chk #(
    parameter integer ADDR_W = 11
) (
    input logic              clk,
    input logic              rst_n,
    input logic              seq_op_valid,
    input logic              seq_op_write,
    input logic              seq_op_invert,
    input logic [ADDR_W-1:0] seq_op_index,
    input logic              seq_op_down,
    input logic              seq_fast_row,
    input logic [       1:0] seq_bg,
    input logic              seq_raw,
    input logic [       3:0] seq_elem,
    input logic [       2:0] seq_op_num,
    input logic              pat_valid,
    input logic              pat_write,
    input logic [ADDR_W-1:0] pat_addr,
    input logic [      37:0] pat_data,
    input logic              pat_raw,
    input logic [       9:0] pat_tag
);

  `include "gd_mb_params.vh"

  localparam integer WORDS = 1 << ADDR_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  // REFERENCE ADDRESS AND WORD
  // Written from the formulas, bit by bit, rather than with the design's complement and masks.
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

  logic up_q;  // one cycle out of reset, so $past sees the sequencer's outputs

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) up_q <= 1'b0;
    else up_q <= 1'b1;
  end

  // ONE OPERATION A CYCLE, ONE CYCLE LATER
  a_valid_follows :
  assert property (up_q |-> pat_valid == $past(seq_op_valid));

  a_write_needs_valid :
  assert property (pat_write |-> pat_valid);

  a_write_follows :
  assert property (up_q && pat_valid |-> pat_write == $past(seq_op_write));

  // ADDRESS ORDER
  a_address :
  assert property (up_q && pat_valid |-> pat_addr == $past(
      address_of(seq_op_index, seq_op_down, seq_fast_row)
  ));

  a_down_reverses_up :
  assert property (up_q && pat_valid && !$past(
      seq_fast_row
  ) |-> pat_addr == ($past(
      seq_op_down
  ) ? ADDR_W'(WORDS - 1) - $past(
      seq_op_index
  ) : $past(
      seq_op_index
  )));

  // BACKGROUND
  a_data :
  assert property (up_q && pat_valid |-> pat_data == word_of(
      pat_addr, $past(seq_bg), $past(seq_op_invert)
  ));

  // TAG
  a_tag :
  assert property (up_q && pat_valid |-> pat_tag == {!$past(
      seq_raw
  ), $past(
      seq_bg
  ), $past(
      seq_elem
  ), $past(
      seq_op_num
  )} && pat_raw == $past(
      seq_raw
  ));

  a_tag_pass :
  assert property (pat_valid |-> pat_tag[9] == !pat_raw);

  // COVER POINTS
  c_fast_row_down :
  cover property (pat_valid && $past(seq_fast_row && seq_op_down));

  c_checker_inverted :
  cover property (pat_valid && $past(seq_bg == MB_BG_CHECKER && seq_op_invert));

  c_verify_op :
  cover property (pat_valid && !pat_raw);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_mb_pattern gd_mb_pattern_chk #(
    .ADDR_W(ADDR_W)
) u_gd_mb_pattern_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_op_valid (seq_op_valid),
    .seq_op_write (seq_op_write),
    .seq_op_invert(seq_op_invert),
    .seq_op_index (seq_op_index),
    .seq_op_down  (seq_op_down),
    .seq_fast_row (seq_fast_row),
    .seq_bg       (seq_bg),
    .seq_raw      (seq_raw),
    .seq_elem     (seq_elem),
    .seq_op_num   (seq_op_num),
    .pat_valid    (pat_valid),
    .pat_write    (pat_write),
    .pat_addr     (pat_addr),
    .pat_data     (pat_data),
    .pat_raw      (pat_raw),
    .pat_tag      (pat_tag)
);
