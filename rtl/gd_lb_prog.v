// Program memory, record fetch and phase registers of the logic BIST controller.
module gd_lb_prog #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,

    // APB PROGRAM ACCESS
    input  wire         reg_prog_cmd_valid,
    input  wire         reg_prog_cmd_write,
    input  wire [  7:0] reg_prog_addr,
    input  wire [255:0] reg_prog_wdata,
    output wire [255:0] prog_rdata,

    // RECORD FETCH
    input  wire        reg_start,
    input  wire [ 7:0] seq_start_addr,
    input  wire        seq_fetch_first,
    input  wire        seq_fetch_next,
    input  wire        seq_abort_pending,
    output wire        prog_fetch_done,
    output wire        prog_fetch_error,
    output wire        prog_phase_last,
    output wire [23:0] prog_count_m1,

    // PHASE REGISTERS
    output wire                      prog_seed_load,  // header seen with a non-zero seed
    output wire [              63:0] prog_seed,
    output wire [              63:0] prog_golden,
    output wire [(3*((1<<M)-1))-1:0] prog_weights,
    output wire [        (1<<M)-2:0] prog_mask,
    output wire [             183:0] prog_cells
);

  `include "gd_lb_params.vh"

  localparam integer OPTIONAL_WORDS = REC_WEIGHT_WORDS + REC_MASK_WORDS + REC_CELL_WORDS;
  localparam integer MASK_WORD = REC_WEIGHT_WORDS;
  localparam integer CELL_WORD = REC_WEIGHT_WORDS + REC_MASK_WORDS;
  localparam integer WEIGHTS_W = LB_WEIGHT_W * LB_NCH;
  localparam integer CELLS_W = LB_CELLS * LB_CELL_W;
  localparam integer FETCH_ADDR_W = LB_ADDR_W + 1;  // 256 marks the end of the memory

  // SRAM
  wire                      ram_en;
  wire                      ram_we;
  wire [     LB_ADDR_W-1:0] ram_addr;
  wire [     LB_WORD_W-1:0] ram_rdata;

  // HEADER ON THE MACRO OUTPUT
  wire [      LB_SIG_W-1:0] header_seed;
  wire                      header_seed_zero;
  wire [OPTIONAL_WORDS-1:0] header_plan;

  assign header_seed = ram_rdata[HDR_SEED_LSB+:LB_SIG_W];
  assign header_seed_zero = (header_seed == {LB_SIG_W{1'b0}});
  assign header_plan = {
    {REC_CELL_WORDS{ram_rdata[HDR_NEW_CELLS]}},
    {REC_MASK_WORDS{ram_rdata[HDR_NEW_MASK]}},
    {REC_WEIGHT_WORDS{ram_rdata[HDR_NEW_WEIGHTS]}}
  };

  // FETCH STATE
  reg                       header_seen_q;  // header read on the previous clock
  reg  [OPTIONAL_WORDS-1:0] word_seen_q;  // one-hot, optional word read on the previous clock
  reg  [OPTIONAL_WORDS-1:0] plan_q;  // optional words of the record still to read
  reg  [  FETCH_ADDR_W-1:0] addr_q;  // next word, and the next record once the fetch is done

  wire                      header_ok;
  wire                      fetch_going;
  wire [OPTIONAL_WORDS-1:0] plan_now;
  wire                      words_left;
  wire [OPTIONAL_WORDS-1:0] word_pick;
  wire                      addr_end;
  wire                      header_request;
  wire                      header_read;
  wire [     LB_ADDR_W-1:0] header_addr;
  wire                      word_read;
  wire                      fetch_read;

  assign header_ok = header_seen_q && !header_seed_zero;
  assign fetch_going = header_ok || (word_seen_q != {OPTIONAL_WORDS{1'b0}});
  assign plan_now = header_seen_q ? header_plan : plan_q;
  assign words_left = fetch_going && (plan_now != {OPTIONAL_WORDS{1'b0}});
  assign word_pick = plan_now & (~plan_now + 1'b1);
  assign addr_end = addr_q[LB_ADDR_W];

  assign header_request = seq_fetch_first || seq_fetch_next;
  assign header_read = seq_fetch_first || (seq_fetch_next && !addr_end);
  assign header_addr = seq_fetch_first ? seq_start_addr : addr_q[LB_ADDR_W-1:0];

  // A pending abort ends the run in this cycle, so the word due now is not read and the fetch
  // falls back to idle.
  assign word_read = words_left && !addr_end && !header_request && !seq_abort_pending;
  assign fetch_read = header_read || word_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_seen_q <= 1'b0;
      word_seen_q   <= {OPTIONAL_WORDS{1'b0}};
      plan_q        <= {OPTIONAL_WORDS{1'b0}};
      addr_q        <= {FETCH_ADDR_W{1'b0}};
    end else begin
      header_seen_q <= header_read;
      word_seen_q   <= word_read ? word_pick : {OPTIONAL_WORDS{1'b0}};
      plan_q        <= word_read ? (plan_now & ~word_pick) : {OPTIONAL_WORDS{1'b0}};
      if (header_read) addr_q <= {1'b0, header_addr} + 1'b1;
      else if (word_read) addr_q <= addr_q + 1'b1;
    end
  end

  // FETCH OUTPUTS
  assign prog_seed_load = header_ok;
  assign prog_seed = header_seed;
  assign prog_fetch_done = fetch_going && !words_left;
  assign prog_fetch_error = (seq_fetch_next && addr_end) ||
      (header_seen_q && header_seed_zero) ||
      (words_left && addr_end && !header_request);

  // SRAM ACCESS
  // The APB command wins the port. The two never meet during a run.
  assign ram_en = reg_prog_cmd_valid || fetch_read;
  assign ram_we = reg_prog_cmd_valid && reg_prog_cmd_write;
  assign ram_addr = reg_prog_cmd_valid ? reg_prog_addr :
      (header_request ? header_addr : addr_q[LB_ADDR_W-1:0]);

  gd_sram_sp #(
      .WIDTH(LB_WORD_W)
  ) u_sram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(reg_prog_wdata),
      .rdata(ram_rdata)
  );

  assign prog_rdata = ram_rdata;

  // HEADER FIELDS
  reg                  phase_last_q;
  reg [LB_COUNT_W-1:0] count_m1_q;
  reg [  LB_SIG_W-1:0] golden_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_last_q <= 1'b0;
      count_m1_q   <= {LB_COUNT_W{1'b0}};
    end else if (header_seen_q) begin
      phase_last_q <= ram_rdata[HDR_LAST];
      count_m1_q   <= ram_rdata[HDR_COUNT_LSB+:LB_COUNT_W];
    end
  end

  always @(posedge clk) begin
    if (header_seen_q) golden_q <= ram_rdata[HDR_GOLDEN_LSB+:LB_SIG_W];
  end

  assign prog_phase_last = phase_last_q;
  assign prog_count_m1 = count_m1_q;
  assign prog_golden = golden_q;

  // OPTIONAL WORDS
  // Word i of a group holds bits [256i +: 256] of the group vector. A word beyond the build's
  // chains is read to keep the record layout and then dropped.
  genvar w;
  generate
    for (w = 0; w < REC_WEIGHT_WORDS; w = w + 1) begin : g_weight_word
      localparam integer LSB = w * LB_WORD_W;
      localparam integer BITS = (WEIGHTS_W - LSB < LB_WORD_W) ? WEIGHTS_W - LSB : LB_WORD_W;
      if (LSB < WEIGHTS_W) begin : g_used
        reg [BITS-1:0] weights_q;

        always @(posedge clk) begin
          if (reg_start) weights_q <= {BITS{1'b0}};
          else if (word_seen_q[w]) weights_q <= ram_rdata[BITS-1:0];
        end

        assign prog_weights[LSB+:BITS] = weights_q;
      end
    end

    for (w = 0; w < REC_MASK_WORDS; w = w + 1) begin : g_mask_word
      localparam integer LSB = w * LB_WORD_W;
      localparam integer BITS = (LB_NCH - LSB < LB_WORD_W) ? LB_NCH - LSB : LB_WORD_W;
      if (LSB < LB_NCH) begin : g_used
        reg [BITS-1:0] mask_q;

        always @(posedge clk) begin
          if (reg_start) mask_q <= {BITS{1'b0}};
          else if (word_seen_q[MASK_WORD+w]) mask_q <= ram_rdata[BITS-1:0];
        end

        assign prog_mask[LSB+:BITS] = mask_q;
      end
    end
  endgenerate

  reg [CELLS_W-1:0] cells_q;

  always @(posedge clk) begin
    if (reg_start) cells_q <= {CELLS_W{1'b0}};
    else if (word_seen_q[CELL_WORD]) cells_q <= ram_rdata[CELLS_W-1:0];
  end

  assign prog_cells = cells_q;

endmodule
