// Dictionary store: one SRAM access per command, inversions and the slice queue write.
module gd_dict_store #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,
    input wire codec_rst_early_n,

    input wire [(1<<M)-2:0] fe_active,

    // DECODER COMMAND
    input wire              dec_cmd_valid,
    input wire [       3:0] dec_cmd_op,
    input wire [       7:0] dec_cmd_index,
    input wire [       1:0] dec_cmd_inv_valid,
    input wire [     M-1:0] dec_cmd_inv_pos0,
    input wire [     M-1:0] dec_cmd_inv_pos1,
    input wire [(1<<M)-2:0] dec_cmd_data,
    input wire [       7:0] dec_cmd_count,
    input wire              dec_cmd_compare,
    input wire [   2*M-1:0] dec_cmd_expected,
    input wire              dec_cmd_close,
    input wire              dec_cmd_flush,
    input wire              dec_cmd_abort,

    // SLICE QUEUE WRITE
    output reg              ds_q_valid,
    output reg [       2:0] ds_q_kind,
    output reg [(1<<M)-2:0] ds_q_data,
    output reg [       7:0] ds_q_count,
    output reg              ds_q_compare,
    output reg [   2*M-1:0] ds_q_expected,
    output reg              ds_q_close,
    output reg              ds_q_flush,
    output reg              ds_q_abort
);

  `include "gd_params.vh"

  // COMMAND DECODE
  wire cmd_hit;
  wire cmd_mask_dict;
  wire cmd_write;
  wire cmd_queued;

  assign cmd_hit       = (dec_cmd_op == CMD_HIT);
  assign cmd_mask_dict = (dec_cmd_op == CMD_MASK_DICT);
  assign cmd_write     = (dec_cmd_op == CMD_WRITE);
  assign cmd_queued    = (dec_cmd_op >= CMD_HIT) && (dec_cmd_op <= CMD_END) && !cmd_write;

  reg [KIND_W-1:0] cmd_kind;

  always @(*) begin
    case (dec_cmd_op)
      CMD_REPEAT:       cmd_kind = KIND_REPEAT;
      CMD_PAT_START:    cmd_kind = KIND_PAT_START;
      CMD_CAPTURE:      cmd_kind = KIND_CAPTURE;
      CMD_MASK_NONE:    cmd_kind = KIND_MASK;
      CMD_MASK_ALL:     cmd_kind = KIND_MASK;
      CMD_MASK_DICT:    cmd_kind = KIND_MASK;
      CMD_MASK_OBSERVE: cmd_kind = KIND_MASK;
      CMD_END:          cmd_kind = KIND_END;
      default:          cmd_kind = KIND_SLICE;
    endcase
  end

  // INVERSION AND OBSERVE VECTORS
  wire [NCH-1:0] inv_first;
  wire [NCH-1:0] inv_second;
  wire [NCH-1:0] observe;

  genvar j;
  generate
    for (j = 0; j < NCH; j = j + 1) begin : g_position
      localparam [M-1:0] POSITION = j;
      assign inv_first[j]  = dec_cmd_inv_valid[0] && (dec_cmd_inv_pos0 == POSITION);
      assign inv_second[j] = dec_cmd_inv_valid[1] && (dec_cmd_inv_pos1 == POSITION);
      assign observe[j]    = (dec_cmd_inv_pos0 != POSITION);
    end
  endgenerate

  // The vector is XORed into the SRAM word for a hit and used alone for every other command.
  reg [NCH-1:0] cmd_vector;

  always @(*) begin
    case (dec_cmd_op)
      CMD_HIT:          cmd_vector = inv_first ^ inv_second;
      CMD_LIT:          cmd_vector = dec_cmd_data;
      CMD_MASK_ALL:     cmd_vector = {NCH{1'b1}};
      CMD_MASK_OBSERVE: cmd_vector = observe;
      default:          cmd_vector = {NCH{1'b0}};
    endcase
  end

  // SRAM ACCESS
  // The enable is dropped one clock before the codec domain resets, so no access is cut by the reset.
  wire           ram_en;
  wire           ram_we;
  wire [NCH-1:0] ram_wdata;
  wire [NCH-1:0] ram_rdata;

  assign ram_en = dec_cmd_valid && (cmd_hit || cmd_mask_dict || cmd_write) && codec_rst_early_n;
  assign ram_we = cmd_write;
  assign ram_wdata = dec_cmd_data & fe_active;

  gd_sram_sp #(
      .WIDTH(NCH)
  ) u_sram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (dec_cmd_index),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // READ STAGE
  reg                valid_s1;
  reg [  KIND_W-1:0] kind_s1;
  reg                use_ram_s1;
  reg                keep_all_s1;
  reg [     NCH-1:0] vector_s1;
  reg [GD_RUN_W-1:0] count_s1;
  reg                compare_s1;
  reg [    OUTW-1:0] expected_s1;
  reg                close_s1;
  reg                flush_s1;
  reg                abort_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1    <= 1'b0;
      kind_s1     <= KIND_SLICE;
      use_ram_s1  <= 1'b0;
      keep_all_s1 <= 1'b0;
      count_s1    <= {GD_RUN_W{1'b0}};
      compare_s1  <= 1'b0;
      expected_s1 <= {OUTW{1'b0}};
      close_s1    <= 1'b0;
      flush_s1    <= 1'b0;
      abort_s1    <= 1'b0;
    end else begin
      valid_s1    <= dec_cmd_valid && cmd_queued;
      kind_s1     <= cmd_kind;
      use_ram_s1  <= cmd_hit || cmd_mask_dict;
      keep_all_s1 <= (cmd_kind == KIND_MASK);
      count_s1    <= dec_cmd_count;
      compare_s1  <= dec_cmd_compare;
      expected_s1 <= dec_cmd_expected;
      close_s1    <= dec_cmd_close;
      flush_s1    <= dec_cmd_flush;
      abort_s1    <= dec_cmd_abort;
    end
  end

  always @(posedge clk) begin
    vector_s1 <= cmd_vector;
  end

  // SLICE FORMATION
  // Only an XOR, a select and an AND follow the SRAM output, so the path fits one clock.
  // The SRAM word is defined only on the clock after a read. On an idle clock the slice can take
  // undefined bits, which is harmless because no queue write is valid then.
  wire [NCH-1:0] slice_s1;

  assign slice_s1 = (use_ram_s1 ? (ram_rdata ^ vector_s1) : vector_s1) &
      (fe_active | {NCH{keep_all_s1}});

  // QUEUE WRITE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ds_q_valid    <= 1'b0;
      ds_q_kind     <= KIND_SLICE;
      ds_q_count    <= {GD_RUN_W{1'b0}};
      ds_q_compare  <= 1'b0;
      ds_q_expected <= {OUTW{1'b0}};
      ds_q_close    <= 1'b0;
      ds_q_flush    <= 1'b0;
      ds_q_abort    <= 1'b0;
    end else begin
      ds_q_valid    <= valid_s1;
      ds_q_kind     <= kind_s1;
      ds_q_count    <= count_s1;
      ds_q_compare  <= compare_s1;
      ds_q_expected <= expected_s1;
      ds_q_close    <= close_s1;
      ds_q_flush    <= flush_s1;
      ds_q_abort    <= abort_s1;
    end
  end

  always @(posedge clk) begin
    ds_q_data <= slice_s1;
  end

endmodule
