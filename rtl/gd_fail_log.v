// Fail log of decoded records in the register reset domain.
module gd_fail_log #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,
    input wire rst_early_n,
    input wire codec_rst_early_n,

    // RECORD FROM THE DECODER
    input  wire        dd_rec_valid,
    input  wire [ 1:0] dd_rec_kind,
    input  wire [19:0] dd_rec_pattern,
    input  wire [12:0] dd_rec_cycle,
    input  wire [ 8:0] dd_rec_chain_a,
    input  wire [ 8:0] dd_rec_chain_b,
    output wire        fl_ready,

    // REGISTER BLOCK
    input  wire        fl_pop,
    input  wire        fl_clear,
    output wire        fl_head_valid,
    output wire [ 1:0] fl_head_kind,
    output wire [19:0] fl_head_pattern,
    output wire [12:0] fl_head_cycle,
    output wire [ 8:0] fl_head_chain_a,
    output wire [ 8:0] fl_head_chain_b,
    output wire [ 6:0] fl_count,
    output wire        fl_full
);

  `include "gd_params.vh"

  localparam integer RECORD_W = 2 + GD_PAT_W + GD_LEN_W + 2 * GD_CHAN_W;
  localparam integer PTR_W = $clog2(GD_LOG_DEPTH);
  localparam [GD_LOG_CNT_W-1:0] COUNT_FULL = GD_LOG_DEPTH[GD_LOG_CNT_W-1:0];
  localparam [GD_LOG_CNT_W-1:0] COUNT_ONE = 1;

  reg  [    RECORD_W-1:0] records     [0:GD_LOG_DEPTH-1];
  reg  [       PTR_W-1:0] write_ptr_q;
  reg  [       PTR_W-1:0] read_ptr_q;
  reg  [GD_LOG_CNT_W-1:0] count_q;
  reg                     full_q;

  wire                    push;
  wire                    pop;
  wire [    RECORD_W-1:0] push_record;
  wire [    RECORD_W-1:0] head_record;
  reg  [GD_LOG_CNT_W-1:0] count_next;

  // ACCEPT AND REMOVE
  // No record is taken from the clock before the register domain enters reset until it leaves it, so none is half written or lost.
  assign fl_ready = !full_q && rst_early_n && rst_n;
  assign push = dd_rec_valid && fl_ready && codec_rst_early_n;
  assign pop = fl_pop && (count_q != {GD_LOG_CNT_W{1'b0}}) && !fl_clear;
  assign push_record = {dd_rec_kind, dd_rec_pattern, dd_rec_cycle, dd_rec_chain_a, dd_rec_chain_b};

  // STORAGE
  always @(posedge clk) begin
    if (push) records[write_ptr_q] <= push_record;
  end

  assign head_record = records[read_ptr_q];

  // POINTERS AND COUNT
  // A clear drops every stored record by moving the read pointer, so a record pushed in the same clock survives.
  always @(*) begin
    count_next = count_q;
    if (fl_clear) count_next = {GD_LOG_CNT_W{1'b0}};
    else if (pop) count_next = count_q - COUNT_ONE;
    if (push) count_next = count_next + COUNT_ONE;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {PTR_W{1'b0}};
      read_ptr_q  <= {PTR_W{1'b0}};
      count_q     <= {GD_LOG_CNT_W{1'b0}};
      full_q      <= 1'b0;
    end else begin
      if (push) write_ptr_q <= write_ptr_q + 1'b1;
      if (fl_clear) read_ptr_q <= write_ptr_q;
      else if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_next;
      full_q  <= (count_next == COUNT_FULL);
    end
  end

  // HEAD RECORD
  assign fl_head_valid = (count_q != {GD_LOG_CNT_W{1'b0}});
  assign {fl_head_kind, fl_head_pattern, fl_head_cycle, fl_head_chain_a, fl_head_chain_b} = head_record;
  assign fl_count = count_q;
  assign fl_full = full_q;

endmodule
