`timescale 1ns / 1ps
`default_nettype none

module gd_fe_dec_tb;

  parameter integer M = 9;

  `include "gd_params.vh"

  localparam integer MAX_BITS = 1 << 22;
  localparam integer MAX_STREAMS = 4096;
  localparam integer MAX_VARIANTS = 1 << 14;
  localparam integer MAX_ITEMS = 1 << 20;
  localparam integer MAX_CMDS = 1 << 17;
  localparam integer NUM_TESTS = 8;
  localparam integer NO_DROP = 32'hFFFF_FFFF;
  localparam integer ERR_WINDOW = 8;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg codec_rst_n = 1'b0;

  always #5 clk = ~clk;

  // DRIVEN INPUTS
  reg                    tst_en = 1'b0;
  reg  [           15:0] tst_in = 16'd0;
  reg                    codec_idle = 1'b0;
  reg                    seq_credit_return = 1'b0;
  reg  [  GD_CHAN_W-1:0] reg_chains = '0;
  reg  [   GD_LEN_W-1:0] reg_length_m1 = '0;
  reg  [            3:0] reg_channels_m1 = '0;
  reg  [            2:0] reg_width_m2 = '0;
  reg  [   GD_IDX_W-1:0] reg_depth_m1 = '0;
  reg  [            2:0] reg_cadence_m1 = '0;
  reg                    reg_diag_en = 1'b0;
  reg  [  GD_CAPW_W-1:0] reg_capture_window = '0;
  wire                   tst_ready;

  // STREAM MODE, CAPTURED AT STREAM OPEN
  wire                   fe_open;
  wire                   fe_start;
  wire                   fe_stop;
  wire [  GD_CHAN_W-1:0] fe_chains;
  wire [        NCH-1:0] fe_active;
  wire [   GD_LEN_W-1:0] fe_length_m1;
  wire [   GD_IDX_W-1:0] fe_depth_m1;
  wire [            2:0] fe_cadence_m1;
  wire                   fe_diag_en;
  wire [  GD_CAPW_W-1:0] fe_capture_window;
  wire [            2:0] fe_width_m2;

  // FUNNEL TO DECODER
  wire [GD_WINDOW_W-1:0] fe_window;
  wire [   GD_OCC_W-1:0] fe_occ;
  wire [  GD_TAKE_W-1:0] dec_take;
  wire [   GD_OCC_W-1:0] dec_rest;
  wire                   dec_close;
  wire                   dec_format_valid;
  wire [            3:0] dec_format_channels_m1;
  wire [            2:0] dec_format_width_m2;

  // DECODER COMMANDS
  wire                   dec_cmd_valid;
  wire [      CMD_W-1:0] dec_cmd_op;
  wire [   GD_IDX_W-1:0] dec_cmd_index;
  wire [            1:0] dec_cmd_inv_valid;
  wire [          M-1:0] dec_cmd_inv_pos0;
  wire [          M-1:0] dec_cmd_inv_pos1;
  wire [        NCH-1:0] dec_cmd_data;
  wire [   GD_RUN_W-1:0] dec_cmd_count;
  wire                   dec_cmd_compare;
  wire [       OUTW-1:0] dec_cmd_expected;
  wire                   dec_cmd_close;
  wire                   dec_cmd_flush;
  wire                   dec_cmd_abort;
  wire [      ERR_W-1:0] dec_err_event;
  wire                   dec_pattern_open;
  wire                   dec_unload_pending;

  // STREAM FRONT END
  gd_stream_fe #(
      .M(M)
  ) u_stream_fe (
      .clk                   (clk),
      .rst_n                 (codec_rst_n),
      .tst_en                (tst_en),
      .tst_in                (tst_in),
      .tst_ready             (tst_ready),
      .reg_chains            (reg_chains),
      .reg_length_m1         (reg_length_m1),
      .reg_channels_m1       (reg_channels_m1),
      .reg_width_m2          (reg_width_m2),
      .reg_depth_m1          (reg_depth_m1),
      .reg_cadence_m1        (reg_cadence_m1),
      .reg_diag_en           (reg_diag_en),
      .reg_capture_window    (reg_capture_window),
      .codec_idle            (codec_idle),
      .fe_open               (fe_open),
      .fe_start              (fe_start),
      .fe_stop               (fe_stop),
      .fe_chains             (fe_chains),
      .fe_active             (fe_active),
      .fe_length_m1          (fe_length_m1),
      .fe_depth_m1           (fe_depth_m1),
      .fe_cadence_m1         (fe_cadence_m1),
      .fe_diag_en            (fe_diag_en),
      .fe_capture_window     (fe_capture_window),
      .fe_width_m2           (fe_width_m2),
      .fe_window             (fe_window),
      .fe_occ                (fe_occ),
      .dec_take              (dec_take),
      .dec_rest              (dec_rest),
      .dec_close             (dec_close),
      .dec_format_valid      (dec_format_valid),
      .dec_format_channels_m1(dec_format_channels_m1),
      .dec_format_width_m2   (dec_format_width_m2)
  );

  // INDEX DECODER
  gd_index_dec #(
      .M(M)
  ) u_index_dec (
      .clk                   (clk),
      .rst_n                 (codec_rst_n),
      .fe_open               (fe_open),
      .fe_start              (fe_start),
      .fe_stop               (fe_stop),
      .fe_chains             (fe_chains),
      .fe_length_m1          (fe_length_m1),
      .fe_depth_m1           (fe_depth_m1),
      .fe_diag_en            (fe_diag_en),
      .fe_width_m2           (fe_width_m2),
      .fe_window             (fe_window),
      .fe_occ                (fe_occ),
      .dec_take              (dec_take),
      .dec_rest              (dec_rest),
      .dec_close             (dec_close),
      .dec_format_valid      (dec_format_valid),
      .dec_format_channels_m1(dec_format_channels_m1),
      .dec_format_width_m2   (dec_format_width_m2),
      .seq_credit_return     (seq_credit_return),
      .dec_cmd_valid         (dec_cmd_valid),
      .dec_cmd_op            (dec_cmd_op),
      .dec_cmd_index         (dec_cmd_index),
      .dec_cmd_inv_valid     (dec_cmd_inv_valid),
      .dec_cmd_inv_pos0      (dec_cmd_inv_pos0),
      .dec_cmd_inv_pos1      (dec_cmd_inv_pos1),
      .dec_cmd_data          (dec_cmd_data),
      .dec_cmd_count         (dec_cmd_count),
      .dec_cmd_compare       (dec_cmd_compare),
      .dec_cmd_expected      (dec_cmd_expected),
      .dec_cmd_close         (dec_cmd_close),
      .dec_cmd_flush         (dec_cmd_flush),
      .dec_cmd_abort         (dec_cmd_abort),
      .dec_err_event         (dec_err_event),
      .dec_pattern_open      (dec_pattern_open),
      .dec_unload_pending    (dec_unload_pending)
  );

  // VECTORS
  reg     [  0:0] bits_mem      [    0:MAX_BITS-1];
  reg     [127:0] streams_mem   [ 0:MAX_STREAMS-1];
  reg     [ 63:0] modes_mem     [ 0:MAX_STREAMS-1];
  reg     [127:0] variants_mem  [0:MAX_VARIANTS-1];
  reg     [ 31:0] items_mem     [   0:MAX_ITEMS-1];
  reg     [607:0] cmds_mem      [    0:MAX_CMDS-1];
  reg     [ 31:0] summary_mem   [             0:7];

  string          test_names    [       NUM_TESTS];
  string          test_fail     [       NUM_TESTS];
  integer         test_streams  [       NUM_TESTS];
  integer         test_cmds     [       NUM_TESTS];
  integer         cover_full    [       NUM_TESTS];
  integer         cover_starved [       NUM_TESTS];
  integer         cover_format  [       NUM_TESTS];
  integer         cover_abnormal[       NUM_TESTS];
  string          build_name;

  // RANDOM SOURCE
  reg     [ 31:0] rand_state;

  function automatic [31:0] rand32();
    rand_state = rand_state ^ (rand_state << 13);
    rand_state = rand_state ^ (rand_state >> 17);
    rand_state = rand_state ^ (rand_state << 5);
    return rand_state;
  endfunction

  function automatic integer rand_range(input integer low, input integer high);
    return low + integer'(rand32() % (high - low + 1));
  endfunction

  // CURRENT STREAM
  integer             stream_index;
  integer             test_id;
  integer             bit_base;
  integer             bit_len;
  integer             drop_at;
  integer             variant_first;
  integer             variant_count;
  integer             mode_chains;
  integer             mode_channels;
  integer             credit_style;
  reg                 relaunch;
  reg                 hold_en;
  reg     [     63:0] mode_line;

  integer             item_base;
  integer             item_count;
  integer             cmd_base;
  integer             cmd_count;
  integer             expected_errors;
  reg                 expected_normal;
  integer             expected_consumed;

  // MODEL OF THE FRONT END AND DECODER SCHEDULE
  reg                 model_open;
  reg                 model_stop;
  reg                 model_armed;
  reg                 model_closed;
  reg                 closed_normal;
  integer             occ;
  integer             channels;
  integer             pointer;
  integer             item_ptr;
  integer             cmd_ptr;
  integer             consumed;
  reg                 end_due;
  reg                 cmd_due;
  reg                 switched;
  reg                 dropped;
  integer             relaunch_at;
  integer             relaunch_end;
  integer             drop_en_at;
  integer             cycle;
  integer             stream_cycles;
  integer             watchdog_limit;
  integer             reset_at;
  integer             reset_cycles = 0;
  reg     [ERR_W-1:0] errors_seen;
  reg                 stream_failed;
  reg                 en_request;
  reg                 idle_request;
  reg                 scramble;

  // CREDIT MODEL
  integer             outstanding;
  integer             due_time          [0:15];
  integer             due_count;
  integer             stall_until;

  // FAILURE REPORT
  function automatic string stream_hex(input integer base, input integer length);
    string  text;
    integer i;
    integer nibble;
    text = "";
    for (i = 0; i < length && i < 256; i = i + 4) begin
      nibble = 0;
      for (integer j = 0; j < 4; j++)
      nibble = (nibble << 1) | ((i + j < length) ? integer'(bits_mem[base+i+j]) : 0);
      text = {text, $sformatf("%1h", nibble[3:0])};
    end
    if (length > 256) text = {text, "..."};
    return text;
  endfunction

  function automatic string mode_text();
    return $sformatf(
        "N=%0d L=%0d C=%0d w=%0d depth=%0d diag=%0d",
        mode_line[8:0],
        mode_line[21:9] + 1,
        mode_line[25:22] + 1,
        mode_line[28:26] + 2,
        mode_line[36:29] + 1,
        mode_line[40]
    );
  endfunction

  task automatic fail(input string what);
    if (!stream_failed) begin
      stream_failed = 1'b1;
      if (test_fail[test_id] == "")
        test_fail[test_id] = $sformatf(
            "stream %0d cycle %0d: %s; %s; %0d bits 0x%s",
            stream_index,
            stream_cycles,
            what,
            mode_text(),
            bit_len,
            stream_hex(
                bit_base, bit_len
            )
        );
    end
  endtask

  // COMMAND COMPARE
  function automatic string cmd_text(
      input reg [3:0] op, input integer index, input integer inv_count, input integer inv_a,
      input integer inv_b, input integer count, input reg compare, input reg [OUTW-1:0] expected,
      input reg close, input reg flush, input reg abort, input integer chain,
      input reg [NCH-1:0] data);
    string text;
    case (op)
      CMD_HIT: text = $sformatf("HIT idx=%0d inv=%0d{%0d,%0d}", index, inv_count, inv_a, inv_b);
      CMD_LIT: text = $sformatf("LIT data=%0h", data);
      CMD_ZERO: text = "ZERO";
      CMD_REPEAT: text = $sformatf("REPEAT count=%0d", count);
      CMD_PAT_START: text = $sformatf("PAT_START close=%0d", close);
      CMD_CAPTURE: text = "CAPTURE";
      CMD_MASK_NONE: text = "MASK_NONE";
      CMD_MASK_ALL: text = "MASK_ALL";
      CMD_MASK_DICT: text = $sformatf("MASK_DICT idx=%0d", index);
      CMD_MASK_OBSERVE: text = $sformatf("MASK_OBSERVE chain=%0d", chain);
      CMD_WRITE: text = $sformatf("WRITE idx=%0d data=%0h", index, data);
      CMD_END: text = $sformatf("END close=%0d flush=%0d abort=%0d", close, flush, abort);
      default: text = $sformatf("op%0d", op);
    endcase
    if (op == CMD_HIT || op == CMD_LIT || op == CMD_ZERO || op == CMD_REPEAT)
      text = {text, $sformatf(" cmp=%0d exp=%0h", compare, compare ? expected : '0)};
    return text;
  endfunction

  function automatic reg [NCH-1:0] low_chains(input reg [NCH-1:0] value);
    reg [NCH-1:0] mask;
    mask = '0;
    for (integer i = 0; i < NCH; i++) if (i < mode_chains) mask[i] = 1'b1;
    return value & mask;
  endfunction

  task automatic check_command();
    reg [607:0] line;
    reg [3:0] op;
    integer index;
    integer inv_count;
    integer inv_a;
    integer inv_b;
    integer count;
    reg compare;
    reg [OUTW-1:0] expected;
    reg close;
    reg flush;
    reg abort;
    integer chain;
    reg [NCH-1:0] data;
    integer seen_count;
    integer seen_a;
    integer seen_b;
    integer positions[2];
    reg same;
    string want;
    string seen;

    if (cmd_ptr >= cmd_count) begin
      fail($sformatf(
           "extra command %s",
           cmd_text(
               dec_cmd_op,
               dec_cmd_index,
               0,
               0,
               0,
               dec_cmd_count,
               dec_cmd_compare,
               dec_cmd_expected,
               dec_cmd_close,
               dec_cmd_flush,
               dec_cmd_abort,
               dec_cmd_inv_pos0,
               dec_cmd_data
           )
           ));
      return;
    end
    line = cmds_mem[cmd_base+cmd_ptr];
    op = line[3:0];
    index = line[11:4];
    inv_count = line[13:12];
    inv_a = line[22:14];
    inv_b = line[31:23];
    count = line[39:32];
    compare = line[40];
    expected = line[41+:OUTW];
    close = line[59];
    flush = line[60];
    abort = line[61];
    chain = line[70:62];
    data = line[96+:NCH];

    // inversions as a set, positions at and above N dropped
    seen_count = 0;
    if (dec_cmd_inv_valid[0] && dec_cmd_inv_pos0 < mode_chains) begin
      positions[seen_count] = dec_cmd_inv_pos0;
      seen_count++;
    end
    if (dec_cmd_inv_valid[1] && dec_cmd_inv_pos1 < mode_chains) begin
      positions[seen_count] = dec_cmd_inv_pos1;
      seen_count++;
    end
    if (seen_count == 2 && positions[0] == positions[1]) seen_count = 0;
    seen_a = 0;
    seen_b = 0;
    if (seen_count >= 1) seen_a = positions[0];
    if (seen_count == 2) begin
      seen_a = positions[0] < positions[1] ? positions[0] : positions[1];
      seen_b = positions[0] < positions[1] ? positions[1] : positions[0];
    end

    same = (dec_cmd_op == op);
    if (same)
      case (op)
        CMD_HIT:
        same = dec_cmd_index == index && seen_count == inv_count &&
            (inv_count < 1 || seen_a == inv_a) && (inv_count < 2 || seen_b == inv_b);
        CMD_LIT: same = low_chains(dec_cmd_data) == data;
        CMD_REPEAT: same = dec_cmd_count == count;
        CMD_PAT_START: same = dec_cmd_close == close;
        CMD_MASK_DICT: same = dec_cmd_index == index;
        CMD_MASK_OBSERVE: same = dec_cmd_inv_pos0 == chain;
        CMD_WRITE: same = dec_cmd_index == index && low_chains(dec_cmd_data) == data;
        CMD_END:
        same = dec_cmd_abort == abort && (abort || (dec_cmd_close == close && dec_cmd_flush == flush));
        default: same = 1'b1;
      endcase
    if (same && (op == CMD_HIT || op == CMD_LIT || op == CMD_ZERO || op == CMD_REPEAT))
      same = dec_cmd_compare == compare && (!compare || dec_cmd_expected == expected);

    if (!same) begin
      want = cmd_text(
          op,
          index,
          inv_count,
          inv_a,
          inv_b,
          count,
          compare,
          expected,
          close,
          flush,
          abort,
          chain,
          data
      );
      seen = cmd_text(
          dec_cmd_op,
          dec_cmd_index,
          seen_count,
          seen_a,
          seen_b,
          dec_cmd_count,
          dec_cmd_compare,
          dec_cmd_expected,
          dec_cmd_close,
          dec_cmd_flush,
          dec_cmd_abort,
          dec_cmd_inv_pos0,
          low_chains(
              dec_cmd_data)
      );
      fail($sformatf("command %0d expected %s, seen %s", cmd_ptr, want, seen));
    end
    cmd_ptr++;
    test_cmds[test_id]++;
  endtask

  // VARIANT SELECT
  task automatic load_variant(input integer variant);
    reg [127:0] line;
    line = variants_mem[variant_first+variant];
    item_base = line[23:0];
    item_count = line[47:24];
    cmd_base = line[71:48];
    cmd_count = line[95:72];
    expected_errors = line[102:96];
    expected_normal = line[103];
    expected_consumed = line[127:104];
  endtask

  // CREDIT RETURNS
  function automatic integer credit_delay();
    integer delay;
    case (credit_style)
      2: delay = 0;
      1: delay = rand_range(0, 8) + ((rand32() % 8 == 0) ? rand_range(10, 60) : 0);
      default: delay = rand_range(0, 8) + ((rand32() % 32 == 0) ? rand_range(10, 30) : 0);
    endcase
    return delay;
  endfunction

  function automatic reg credit_pick();
    integer i;
    if (cycle < stall_until) return 1'b0;
    for (i = 0; i < due_count; i++) begin
      if (due_time[i] <= cycle) begin
        due_time[i] = due_time[due_count-1];
        due_count--;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ONE CLOCK CYCLE
  task automatic run_cycle();
    reg [31:0] item;
    integer length;
    reg exp_ready;
    reg sampled;
    reg credit_ok;
    integer exp_take;
    reg exp_close;
    reg consume;
    integer next_occ;
    integer sample_channels;

    @(posedge clk);
    #1;

    // drive this cycle
    if (model_open && !dropped && drop_at != NO_DROP && pointer >= drop_at) begin
      dropped = 1'b1;
      en_request = 1'b0;
      if (relaunch) begin
        relaunch_at  = cycle + rand_range(2, 6);
        relaunch_end = relaunch_at + rand_range(3, 12);
      end
    end
    if (model_open && !dropped && drop_at == NO_DROP && pointer >= bit_len) begin
      dropped = 1'b1;
      if (!hold_en) drop_en_at = cycle + rand_range(0, 3);
    end
    if (cycle == drop_en_at) en_request = 1'b0;
    if (cycle == relaunch_at && model_open) en_request = 1'b1;
    if (cycle == relaunch_end) en_request = 1'b0;
    codec_rst_n = reset_cycles == 0;
    tst_en = en_request;
    codec_idle = idle_request;
    for (integer i = 0; i < 16; i++)
      tst_in[i] = (i < channels && pointer + i < bit_len) ? bits_mem[bit_base+pointer+i][0] :
        rand32() % 2 == 1;
    if (credit_style == 1 && cycle >= stall_until && rand32() % 64 == 0)
      stall_until = cycle + rand_range(10, 80);
    seq_credit_return = codec_rst_n && credit_pick();
    if (scramble) begin
      reg_chains = (M == 9) ? 9'(rand_range(32, 511)) : 9'(rand_range(1, 15));
      reg_length_m1 = 13'(rand32());
      reg_channels_m1 = 4'(rand32());
      reg_width_m2 = 3'(rand_range(0, 6));
      reg_depth_m1 = 8'(rand32());
      reg_cadence_m1 = 3'(rand32());
      reg_diag_en = 1'(rand32());
      reg_capture_window = 10'(rand_range(16, 1023));
    end

    #3;

    // Every output is quiet in reset, and a stream may open in the first
    // cycle after it.
    if (!codec_rst_n) begin
      if (tst_ready !== 1'b0 || dec_take != '0 || dec_close !== 1'b0 || dec_cmd_valid !== 1'b0 ||
          dec_err_event != '0)
        fail("outputs active during reset");
      model_open = 1'b0;
      model_stop = 1'b0;
      model_armed = 1'b1;
      model_closed = 1'b1;
      cmd_due = 1'b0;
      end_due = 1'b0;
      outstanding = 0;
      due_count = 0;
      occ = 0;
      scramble = 1'b0;
      reset_cycles--;
      cycle++;
      stream_cycles++;
      return;
    end

    // expected decode action
    exp_ready = model_open && !model_stop && (occ + channels <= GD_FUNNEL_W);
    sampled = exp_ready && tst_en;
    sample_channels = channels;
    credit_ok = (outstanding < GD_SLICE_CREDITS) || seq_credit_return;
    exp_take = 0;
    exp_close = 1'b0;
    consume = 1'b0;
    item = 32'd0;
    length = 0;
    if (item_ptr < item_count) begin
      item   = items_mem[item_base+item_ptr];
      length = integer'(item[5:0]);
    end
    if (model_open) begin
      if (end_due) exp_close = 1'b1;
      else if (item_ptr < item_count && occ >= length && (!item[6] || credit_ok)) begin
        exp_take = length;
        consume  = 1'b1;
      end else if (model_stop && (item_ptr >= item_count || occ < length)) exp_close = 1'b1;
    end

    // coverage
    if (model_open && !model_stop && !exp_ready) cover_full[test_id]++;
    if (model_open && !end_due && item_ptr < item_count && occ >= length && item[6] && !credit_ok)
      cover_starved[test_id]++;
    if (consume && item[12:8] != 0) cover_format[test_id]++;
    if (model_open && exp_close && !end_due) cover_abnormal[test_id]++;

    // checks
    if (tst_ready !== exp_ready)
      fail($sformatf(
           "tst_ready %0d, expected %0d (occ %0d, C %0d)", tst_ready, exp_ready, occ, channels));
    if (integer'(dec_take) != exp_take)
      fail($sformatf(
           "dec_take %0d, expected %0d (item %0d, occ %0d, credits %0d)",
           dec_take,
           exp_take,
           item_ptr,
           occ,
           GD_SLICE_CREDITS - outstanding
           ));
    if (dec_close !== exp_close)
      fail($sformatf("dec_close %0d, expected %0d", dec_close, exp_close));
    if (dec_cmd_valid !== cmd_due)
      fail($sformatf("dec_cmd_valid %0d, expected %0d", dec_cmd_valid, cmd_due));
    else if (dec_cmd_valid) check_command();
    if (model_open && !end_due && !exp_close) begin
      if (integer'(fe_chains) != integer'(mode_line[8:0]) ||
          fe_length_m1 != mode_line[21:9] || fe_depth_m1 != mode_line[36:29] ||
          fe_cadence_m1 != mode_line[39:37] || fe_diag_en != mode_line[40] ||
          fe_capture_window != mode_line[50:41])
        fail("captured mode differs from the mode at stream open");
    end
    errors_seen = errors_seen | dec_err_event;

    // end of cycle
    cmd_due = 1'b0;
    if (consume) begin
      item_ptr++;
      consumed += length;
      cmd_due = item[7];
      if (item[6]) begin
        outstanding++;
        due_time[due_count] = cycle + 1 + credit_delay();
        due_count++;
      end
      if (item[12:8] != 0) channels = integer'(item[12:8]);
      if (item[13]) end_due = 1'b1;
    end
    if (seq_credit_return) outstanding--;
    next_occ = occ - exp_take + (sampled ? sample_channels : 0);
    if (sampled) begin
      pointer += sample_channels;
      if (drop_at != NO_DROP && !switched && pointer >= drop_at) begin
        switched = 1'b1;
        load_variant(pointer - drop_at);
      end
    end
    occ = next_occ;
    if (model_open && exp_close) begin
      cmd_due = 1'b1;
      closed_normal = end_due;
      end_due = 1'b0;
      model_open = 1'b0;
      model_closed = 1'b1;
      occ = 0;
    end else if (!model_open && !model_closed && model_armed && tst_en && codec_idle) begin
      model_open = 1'b1;
      model_armed = 1'b0;
      model_stop = 1'b0;
      scramble = 1'b1;
    end else if (model_open && !tst_en) model_stop = 1'b1;
    if (!model_open && !tst_en) model_armed = 1'b1;
    cycle++;
    stream_cycles++;
  endtask

  // ONE STREAM
  task automatic run_stream(input integer index);
    reg [127:0] line;
    integer gap;
    stream_index = index;
    line = streams_mem[index];
    mode_line = modes_mem[index];
    bit_base = line[31:0];
    bit_len = line[63:32];
    drop_at = line[95:64];
    variant_count = line[103:96];
    variant_first = line[127:104];
    test_id = mode_line[55:51];
    relaunch = mode_line[56];
    credit_style = integer'(mode_line[58:57]);
    hold_en = mode_line[59];
    mode_chains = mode_line[8:0];
    mode_channels = mode_line[25:22] + 1;
    load_variant(0);
    test_streams[test_id]++;

    stream_failed = 1'b0;
    stream_cycles = 0;
    watchdog_limit = 4000 + 8 * bit_len + 200 * cmd_count;
    errors_seen = '0;
    item_ptr = 0;
    cmd_ptr = 0;
    consumed = 0;
    end_due = 1'b0;
    switched = 1'b0;
    dropped = 1'b0;
    relaunch_at = -1;
    relaunch_end = -1;
    drop_en_at = -1;
    pointer = 0;
    occ = 0;
    model_closed = 1'b0;
    closed_normal = 1'b0;
    stall_until = 0;

    // mode at the pins, then wait for the codec to become idle
    scramble = 1'b0;
    reg_chains = mode_line[8:0];
    reg_length_m1 = mode_line[21:9];
    reg_channels_m1 = mode_line[25:22];
    reg_width_m2 = mode_line[28:26];
    reg_depth_m1 = mode_line[36:29];
    reg_cadence_m1 = mode_line[39:37];
    reg_diag_en = mode_line[40];
    reg_capture_window = mode_line[50:41];
    channels = mode_channels;
    gap = rand_range(0, 12);
    if (rand32() % 4 == 0) en_request = 1'b1;
    while (outstanding > 0 || gap > 0) begin
      idle_request = 1'b0;
      run_cycle();
      if (outstanding == 0) gap--;
      if (stream_cycles > watchdog_limit) break;
    end
    en_request = 1'b1;
    idle_request = 1'b1;

    // run until the stream closes, or until a codec reset abandons it
    reset_at = (test_names[test_id] == "reset") ? rand_range(1, 40 + bit_len / 4) : -1;
    while (!model_closed && !stream_failed && stream_cycles <= watchdog_limit) begin
      run_cycle();
      if (stream_cycles == reset_at && !stream_failed) begin
        reset_cycles = rand_range(1, 4);
        while (reset_cycles > 0) run_cycle();
        if (rand32() % 2 == 0) en_request = 1'b0;
        return;
      end
    end
    scramble = 1'b0;
    if (hold_en) repeat (rand_range(0, 4)) run_cycle();
    en_request = 1'b0;
    repeat (ERR_WINDOW) if (!stream_failed) run_cycle();

    if (stream_cycles > watchdog_limit) begin
      fail("watchdog");
      return;
    end
    if (!stream_failed) begin
      if (closed_normal != expected_normal)
        fail($sformatf("close normal=%0d, expected %0d", closed_normal, expected_normal));
      else if (item_ptr != item_count || cmd_ptr != cmd_count)
        fail($sformatf(
             "items %0d of %0d, commands %0d of %0d at close",
             item_ptr,
             item_count,
             cmd_ptr,
             cmd_count
             ));
      else if (consumed != expected_consumed)
        fail($sformatf("consumed %0d bits, expected %0d", consumed, expected_consumed));
      else if (errors_seen != ERR_W'(expected_errors))
        fail($sformatf("errors %07b, expected %07b", errors_seen, ERR_W'(expected_errors)));
    end
  endtask

  task automatic reset_codec();
    codec_rst_n = 1'b0;
    tst_en = 1'b0;
    en_request = 1'b0;
    idle_request = 1'b0;
    seq_credit_return = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    codec_rst_n = 1'b1;
    model_open = 1'b0;
    model_stop = 1'b0;
    model_armed = 1'b1;
    model_closed = 1'b0;
    cmd_due = 1'b0;
    end_due = 1'b0;
    outstanding = 0;
    due_count = 0;
    occ = 0;
  endtask

  // MAIN
  initial begin
    string  folder;
    integer streams;
    integer seed;
    if (!$value$plusargs("vectors=%s", folder)) folder = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("build=%s", build_name)) build_name = $sformatf("m%0d", M);
    rand_state = 32'h9E37_79B9 ^ seed;
    test_names = '{"basic", "format", "diag", "errors", "trunc", "random", "stall", "reset"};
    for (integer i = 0; i < NUM_TESTS; i++) begin
      test_fail[i] = "";
      test_streams[i] = 0;
      test_cmds[i] = 0;
      cover_full[i] = 0;
      cover_starved[i] = 0;
      cover_format[i] = 0;
      cover_abnormal[i] = 0;
    end
    summary_mem[0] = 32'hFFFF_FFFF;
    $readmemh({folder, "/summary.hex"}, summary_mem);
    $readmemh({folder, "/bits.hex"}, bits_mem);
    $readmemh({folder, "/streams.hex"}, streams_mem);
    $readmemh({folder, "/modes.hex"}, modes_mem);
    $readmemh({folder, "/variants.hex"}, variants_mem);
    $readmemh({folder, "/items.hex"}, items_mem);
    $readmemh({folder, "/cmds.hex"}, cmds_mem);
    streams = summary_mem[0];
    if (streams <= 0 || streams > MAX_STREAMS) begin
      $display("FAIL fe_dec_%s: no vectors in %s", build_name, folder);
      $finish;
    end

    cycle = 0;
    reset_codec();
    for (integer s = 0; s < streams; s++) begin
      run_stream(s);
      if (stream_failed && stream_cycles > watchdog_limit) begin
        test_fail[test_id] = {test_fail[test_id], " (watchdog, run stopped)"};
        for (integer i = 0; i < NUM_TESTS; i++)
        if (test_fail[i] == "" && i != test_id) test_fail[i] = "not run after a watchdog";
        break;
      end
      if (stream_failed) reset_codec();
    end

    for (integer i = 0; i < NUM_TESTS; i++) begin
      if (test_fail[i] != "")
        $display("FAIL fe_dec_%s_%s: %s", test_names[i], build_name, test_fail[i]);
      else if (test_streams[i] == 0)
        $display("FAIL fe_dec_%s_%s: no streams", test_names[i], build_name);
      else
        $display(
            "PASS fe_dec_%s_%s (%0d streams, %0d commands; cycles with a full funnel %0d, without credit %0d; formats %0d, abnormal closes %0d)",
            test_names[i],
            build_name,
            test_streams[i],
            test_cmds[i],
            cover_full[i],
            cover_starved[i],
            cover_format[i],
            cover_abnormal[i]
        );
    end
    $finish;
  end

endmodule

`default_nettype wire
