// APB4 register file of the codec: mode, control, status, sticky errors, fail-log readout and interrupt.
module gd_apb_regs #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,
    input wire codec_rst_n,
    input wire codec_rst_early_n,

    // APB4 SLAVE
    input  wire [11:0] paddr,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire        pready,
    output wire [31:0] prdata,
    output wire        pslverr,

    // MODE TO THE FRONT END
    output wire [8:0] reg_chains,
    output wire [12:0] reg_length_m1,
    output wire [3:0] reg_channels_m1,
    output wire [2:0] reg_width_m2,
    output wire [7:0] reg_depth_m1,
    output wire [2:0] reg_cadence_m1,
    output wire reg_diag_en,
    output wire [9:0] reg_capture_window,
    output wire reg_log_clear,
    output wire reg_pattern_clear,

    // CODEC STATUS
    input wire        fe_open,
    input wire        dec_pattern_open,
    input wire        dec_unload_pending,
    input wire [ 1:0] seq_state,
    input wire [19:0] seq_pattern_count,
    input wire        dd_busy,

    // ERROR AND OVERFLOW EVENTS
    input wire [6:0] dec_err_event,
    input wire       seq_err_capture,
    input wire       dq_overflow,

    // FAIL LOG
    input  wire        fl_head_valid,
    input  wire [ 1:0] fl_head_kind,
    input  wire [19:0] fl_head_pattern,
    input  wire [12:0] fl_head_cycle,
    input  wire [ 8:0] fl_head_chain_a,
    input  wire [ 8:0] fl_head_chain_b,
    input  wire [ 6:0] fl_count,
    input  wire        fl_full,
    output wire        fl_pop,

    output wire irq
);

  `include "gd_params.vh"

  // FIELD POSITIONS
  localparam integer ID_VERSION_LSB = 0;
  localparam integer ID_M_LSB = 8;
  localparam integer ID_NCH_LSB = 16;
  localparam integer CTRL_LOG_CLEAR = 0;
  localparam integer CTRL_OVERFLOW_CLEAR = 1;
  localparam integer CTRL_PATTERN_CLEAR = 2;
  localparam integer MODE0_CHAINS_LSB = 0;
  localparam integer MODE0_LENGTH_LSB = 16;
  localparam integer MODE1_CHANNELS_LSB = 0;
  localparam integer MODE1_WIDTH_LSB = 4;
  localparam integer MODE1_DEPTH_LSB = 8;
  localparam integer MODE1_CADENCE_LSB = 16;
  localparam integer MODE1_DIAG_EN = 24;
  localparam integer MODE2_WINDOW_LSB = 0;
  localparam integer STATUS_STREAM_OPEN = 0;
  localparam integer STATUS_PATTERN_OPEN = 1;
  localparam integer STATUS_UNLOAD_PENDING = 2;
  localparam integer STATUS_SEQ_STATE_LSB = 4;
  localparam integer STATUS_DIAG_BUSY = 6;
  localparam integer STATUS_PATTERN_LSB = 12;
  localparam integer IRQ_ERR_LSB = 0;
  localparam integer IRQ_LOG = 8;
  localparam integer IRQ_OVERFLOW = 9;
  localparam integer IRQ_W = 10;
  localparam integer LOG_STATUS_COUNT_LSB = 0;
  localparam integer LOG_STATUS_FULL = 8;
  localparam integer HEAD0_PATTERN_LSB = 0;
  localparam integer HEAD0_KIND_LSB = 29;
  localparam integer HEAD0_VALID = 31;
  localparam integer HEAD1_CYCLE_LSB = 0;
  localparam integer HEAD1_CHAIN_A_LSB = 13;
  localparam integer HEAD1_CHAIN_B_LSB = 22;
  localparam integer OVERFLOW_W = 32;

  // RESET VALUES
  localparam [GD_CHAN_W-1:0] CHAINS_RESET = NCH[GD_CHAN_W-1:0];
  localparam [GD_LEN_W-1:0] LENGTH_M1_RESET = {GD_LEN_W{1'b0}};
  localparam [3:0] CHANNELS_M1_RESET = 4'd15;
  localparam [2:0] WIDTH_M2_RESET = 3'd6;
  localparam [GD_IDX_W-1:0] DEPTH_M1_RESET = 8'd255;
  localparam [2:0] CADENCE_M1_RESET = 3'd0;
  localparam [GD_CAPW_W-1:0] WINDOW_RESET = 10'd64;
  localparam [2:0] WIDTH_M2_ILLEGAL = 3'd7;
  localparam [IRQ_W-1:0] IRQ_EN_BITS = 10'h37F;

  // REGISTER INDEX
  localparam integer INDEX_W = 10;
  localparam [INDEX_W-1:0] INDEX_ID = ADDR_ID[11:2];
  localparam [INDEX_W-1:0] INDEX_CTRL = ADDR_CTRL[11:2];
  localparam [INDEX_W-1:0] INDEX_MODE0 = ADDR_MODE0[11:2];
  localparam [INDEX_W-1:0] INDEX_MODE1 = ADDR_MODE1[11:2];
  localparam [INDEX_W-1:0] INDEX_MODE2 = ADDR_MODE2[11:2];
  localparam [INDEX_W-1:0] INDEX_STATUS = ADDR_STATUS[11:2];
  localparam [INDEX_W-1:0] INDEX_ERR = ADDR_ERR[11:2];
  localparam [INDEX_W-1:0] INDEX_IRQ_EN = ADDR_IRQ_EN[11:2];
  localparam [INDEX_W-1:0] INDEX_LOG_STATUS = ADDR_LOG_STATUS[11:2];
  localparam [INDEX_W-1:0] INDEX_LOG_HEAD0 = ADDR_LOG_HEAD0[11:2];
  localparam [INDEX_W-1:0] INDEX_LOG_HEAD1 = ADDR_LOG_HEAD1[11:2];
  localparam [INDEX_W-1:0] INDEX_LOG_PEEK0 = ADDR_LOG_PEEK0[11:2];
  localparam [INDEX_W-1:0] INDEX_LOG_PEEK1 = ADDR_LOG_PEEK1[11:2];
  localparam [INDEX_W-1:0] INDEX_OVERFLOW = ADDR_OVERFLOW[11:2];
  localparam [INDEX_W-1:0] INDEX_IRQ_STATUS = ADDR_IRQ_STATUS[11:2];

  // STATE
  reg [GD_CHAN_W-1:0] mode_chains_q;
  reg [GD_LEN_W-1:0] mode_length_m1_q;
  reg [3:0] mode_channels_m1_q;
  reg [2:0] mode_width_m2_q;
  reg [GD_IDX_W-1:0] mode_depth_m1_q;
  reg [2:0] mode_cadence_m1_q;
  reg mode_diag_en_q;
  reg [GD_CAPW_W-1:0] mode_window_q;
  reg [ERR_W-1:0] err_q;
  reg [IRQ_W-1:0] irq_en_q;
  reg [OVERFLOW_W-1:0] overflow_q;
  reg log_armed_q;
  reg log_clear_q;
  reg overflow_clear_q;
  reg pattern_clear_q;
  reg fl_pop_q;
  reg irq_q;

  // APB DECODE
  wire apb_access;
  wire apb_read;
  wire apb_write;
  wire [INDEX_W-1:0] apb_index;
  wire [31:0] apb_wmask;
  reg apb_mapped;

  assign apb_access = psel && penable;
  assign apb_read   = apb_access && !pwrite;
  assign apb_write  = apb_access && pwrite;
  assign apb_index  = paddr[11:2];
  assign apb_wmask  = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  always @(*) begin
    case (apb_index)
      INDEX_ID, INDEX_CTRL, INDEX_MODE0, INDEX_MODE1, INDEX_MODE2, INDEX_STATUS, INDEX_ERR,
      INDEX_IRQ_EN, INDEX_LOG_STATUS, INDEX_LOG_HEAD0, INDEX_LOG_HEAD1, INDEX_LOG_PEEK0,
      INDEX_LOG_PEEK1, INDEX_OVERFLOW, INDEX_IRQ_STATUS:
      apb_mapped = 1'b1;
      default: apb_mapped = 1'b0;
    endcase
  end

  // MODE WRITE DATA
  // Each field merges the written byte lanes with its current value, so a
  // partial write is checked for legality as the register would end up.
  wire [GD_CHAN_W-1:0] wr_chains;
  wire [GD_LEN_W-1:0] wr_length_m1;
  wire [3:0] wr_channels_m1;
  wire [2:0] wr_width_m2;
  wire [GD_IDX_W-1:0] wr_depth_m1;
  wire [2:0] wr_cadence_m1;
  wire wr_diag_en;
  wire [GD_CAPW_W-1:0] wr_window;
  wire [IRQ_W-1:0] wr_irq_en;
  wire [ERR_W-1:0] wr_err_clear;
  wire [2:0] wr_ctrl;

  assign wr_chains = (mode_chains_q & ~apb_wmask[MODE0_CHAINS_LSB+:GD_CHAN_W]) |
      (pwdata[MODE0_CHAINS_LSB+:GD_CHAN_W] & apb_wmask[MODE0_CHAINS_LSB+:GD_CHAN_W]);
  assign wr_length_m1 = (mode_length_m1_q & ~apb_wmask[MODE0_LENGTH_LSB+:GD_LEN_W]) |
      (pwdata[MODE0_LENGTH_LSB+:GD_LEN_W] & apb_wmask[MODE0_LENGTH_LSB+:GD_LEN_W]);
  assign wr_channels_m1 = (mode_channels_m1_q & ~apb_wmask[MODE1_CHANNELS_LSB+:4]) |
      (pwdata[MODE1_CHANNELS_LSB+:4] & apb_wmask[MODE1_CHANNELS_LSB+:4]);
  assign wr_width_m2 = (mode_width_m2_q & ~apb_wmask[MODE1_WIDTH_LSB+:3]) |
      (pwdata[MODE1_WIDTH_LSB+:3] & apb_wmask[MODE1_WIDTH_LSB+:3]);
  assign wr_depth_m1 = (mode_depth_m1_q & ~apb_wmask[MODE1_DEPTH_LSB+:GD_IDX_W]) |
      (pwdata[MODE1_DEPTH_LSB+:GD_IDX_W] & apb_wmask[MODE1_DEPTH_LSB+:GD_IDX_W]);
  assign wr_cadence_m1 = (mode_cadence_m1_q & ~apb_wmask[MODE1_CADENCE_LSB+:3]) |
      (pwdata[MODE1_CADENCE_LSB+:3] & apb_wmask[MODE1_CADENCE_LSB+:3]);
  assign wr_diag_en = apb_wmask[MODE1_DIAG_EN] ? pwdata[MODE1_DIAG_EN] : mode_diag_en_q;
  assign wr_window = (mode_window_q & ~apb_wmask[MODE2_WINDOW_LSB+:GD_CAPW_W]) |
      (pwdata[MODE2_WINDOW_LSB+:GD_CAPW_W] & apb_wmask[MODE2_WINDOW_LSB+:GD_CAPW_W]);
  assign wr_irq_en = ((irq_en_q & ~apb_wmask[IRQ_W-1:0]) | (pwdata[IRQ_W-1:0] & apb_wmask[IRQ_W-1:0])) &
      IRQ_EN_BITS;
  assign wr_err_clear = pwdata[ERR_W-1:0] & apb_wmask[ERR_W-1:0];
  assign wr_ctrl = pwdata[2:0] & apb_wmask[2:0];

  // WRITE CHECKS
  // The full build fills the chain field, so no value can exceed its upper bound.
  wire chains_above;
  wire mode0_legal;
  wire mode1_legal;
  wire mode2_legal;
  wire ctrl_blocked;

  generate
    if (NCH < (1 << GD_CHAN_W) - 1) begin : g_chains_bound
      assign chains_above = wr_chains > NCH[GD_CHAN_W-1:0];
    end else begin : g_chains_full
      assign chains_above = 1'b0;
    end
  endgenerate

  assign mode0_legal  = (wr_chains >= N_MIN[GD_CHAN_W-1:0]) && !chains_above;
  assign mode1_legal  = wr_width_m2 != WIDTH_M2_ILLEGAL;
  assign mode2_legal  = wr_window >= GD_CAPW_MIN[GD_CAPW_W-1:0];
  assign ctrl_blocked = wr_ctrl[CTRL_PATTERN_CLEAR] && !codec_rst_n;

  // ERROR RESPONSE
  reg apb_error;

  always @(*) begin
    apb_error = !apb_mapped;
    if (apb_write) begin
      case (apb_index)
        INDEX_CTRL: apb_error = ctrl_blocked;
        INDEX_MODE0: apb_error = !mode0_legal;
        INDEX_MODE1: apb_error = !mode1_legal;
        INDEX_MODE2: apb_error = !mode2_legal;
        default: ;
      endcase
    end else if (apb_index == INDEX_STATUS) begin
      apb_error = !codec_rst_n;
    end
  end

  // ACCEPTED ACCESSES
  wire apb_ok;
  wire write_ctrl;
  wire write_mode0;
  wire write_mode1;
  wire write_mode2;
  wire write_err;
  wire write_irq_en;
  wire read_head0;
  wire read_head1;

  assign apb_ok = apb_access && !apb_error;
  assign write_ctrl = apb_ok && pwrite && (apb_index == INDEX_CTRL);
  assign write_mode0 = apb_ok && pwrite && (apb_index == INDEX_MODE0);
  assign write_mode1 = apb_ok && pwrite && (apb_index == INDEX_MODE1);
  assign write_mode2 = apb_ok && pwrite && (apb_index == INDEX_MODE2);
  assign write_err = apb_ok && pwrite && (apb_index == INDEX_ERR);
  assign write_irq_en = apb_ok && pwrite && (apb_index == INDEX_IRQ_EN);
  assign read_head0 = apb_ok && !pwrite && (apb_index == INDEX_LOG_HEAD0);
  assign read_head1 = apb_ok && !pwrite && (apb_index == INDEX_LOG_HEAD1);

  // MODE REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_chains_q      <= CHAINS_RESET;
      mode_length_m1_q   <= LENGTH_M1_RESET;
      mode_channels_m1_q <= CHANNELS_M1_RESET;
      mode_width_m2_q    <= WIDTH_M2_RESET;
      mode_depth_m1_q    <= DEPTH_M1_RESET;
      mode_cadence_m1_q  <= CADENCE_M1_RESET;
      mode_diag_en_q     <= 1'b0;
      mode_window_q      <= WINDOW_RESET;
      irq_en_q           <= {IRQ_W{1'b0}};
    end else begin
      if (write_mode0) begin
        mode_chains_q    <= wr_chains;
        mode_length_m1_q <= wr_length_m1;
      end
      if (write_mode1) begin
        mode_channels_m1_q <= wr_channels_m1;
        mode_width_m2_q    <= wr_width_m2;
        mode_depth_m1_q    <= wr_depth_m1;
        mode_cadence_m1_q  <= wr_cadence_m1;
        mode_diag_en_q     <= wr_diag_en;
      end
      if (write_mode2) begin
        mode_window_q <= wr_window;
      end
      if (write_irq_en) begin
        irq_en_q <= wr_irq_en;
      end
    end
  end

  // CONTROL PULSES
  // Every CTRL action is registered and acts at the end of the cycle after the
  // access phase, which keeps the APB decode out of the codec and log paths.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_clear_q      <= 1'b0;
      overflow_clear_q <= 1'b0;
    end else begin
      log_clear_q      <= write_ctrl && wr_ctrl[CTRL_LOG_CLEAR];
      overflow_clear_q <= write_ctrl && wr_ctrl[CTRL_OVERFLOW_CLEAR];
    end
  end

  // The pattern counter clear is codec state and sits on the codec reset, so a
  // register reset that begins on the edge that raises it cannot drop it. It is
  // dropped if the codec enters reset in that cycle.
  always @(posedge clk or negedge codec_rst_n) begin
    if (!codec_rst_n) begin
      pattern_clear_q <= 1'b0;
    end else begin
      pattern_clear_q <= write_ctrl && rst_n && wr_ctrl[CTRL_PATTERN_CLEAR] && codec_rst_early_n;
    end
  end

  // STICKY ERRORS
  // Events are ignored from one cycle before the codec enters reset, because
  // the state that raised them is being cleared.
  wire [ERR_W-1:0] err_event;
  wire [ERR_W-1:0] err_clear;

  assign err_event = codec_rst_early_n ?
      (dec_err_event | ({{(ERR_W - 1) {1'b0}}, seq_err_capture} << ERR_CAPTURE)) : {ERR_W{1'b0}};
  assign err_clear = write_err ? wr_err_clear : {ERR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= {ERR_W{1'b0}};
    end else begin
      err_q <= (err_q & ~err_clear) | err_event;
    end
  end

  // OVERFLOW COUNT
  wire overflow_event;
  wire overflow_full;

  assign overflow_event = dq_overflow && codec_rst_early_n;
  assign overflow_full  = &overflow_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= {OVERFLOW_W{1'b0}};
    end else if (overflow_clear_q) begin
      overflow_q <= {{(OVERFLOW_W - 1) {1'b0}}, overflow_event};
    end else if (overflow_event && !overflow_full) begin
      overflow_q <= overflow_q + 1'b1;
    end
  end

  // FAIL-LOG POP
  // LOG_HEAD1 pops only after a LOG_HEAD0 read that saw a valid record, so
  // a record that arrives between the two reads is never popped unseen.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_armed_q <= 1'b0;
      fl_pop_q    <= 1'b0;
    end else begin
      fl_pop_q <= read_head1 && log_armed_q;
      if (log_clear_q || read_head1) begin
        log_armed_q <= 1'b0;
      end else if (read_head0) begin
        log_armed_q <= fl_head_valid;
      end
    end
  end

  // INTERRUPT
  reg [IRQ_W-1:0] irq_status;

  always @(*) begin
    irq_status = {IRQ_W{1'b0}};
    irq_status[IRQ_ERR_LSB+:ERR_W] = err_q & irq_en_q[IRQ_ERR_LSB+:ERR_W];
    irq_status[IRQ_LOG] = fl_count != {GD_LOG_CNT_W{1'b0}};
    irq_status[IRQ_OVERFLOW] = overflow_q != {OVERFLOW_W{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & irq_en_q);
    end
  end

  // READ VIEWS
  wire [31:0] id_word;
  wire [31:0] mode0_word;
  wire [31:0] mode1_word;
  wire [31:0] mode2_word;
  wire [31:0] status_word;
  wire [31:0] head0_word;
  wire [31:0] head1_word;
  wire [31:0] log_status_word;

  assign id_word = ({24'd0, GD_VERSION} << ID_VERSION_LSB) | (M << ID_M_LSB) | (NCH << ID_NCH_LSB);
  assign mode0_word = ({23'd0, mode_chains_q} << MODE0_CHAINS_LSB) |
      ({19'd0, mode_length_m1_q} << MODE0_LENGTH_LSB);
  assign mode1_word = ({28'd0, mode_channels_m1_q} << MODE1_CHANNELS_LSB) |
      ({29'd0, mode_width_m2_q} << MODE1_WIDTH_LSB) | ({24'd0, mode_depth_m1_q} << MODE1_DEPTH_LSB) |
      ({29'd0, mode_cadence_m1_q} << MODE1_CADENCE_LSB) | ({31'd0, mode_diag_en_q} << MODE1_DIAG_EN);
  assign mode2_word = {22'd0, mode_window_q} << MODE2_WINDOW_LSB;
  assign status_word = ({31'd0, fe_open} << STATUS_STREAM_OPEN) |
      ({31'd0, dec_pattern_open} << STATUS_PATTERN_OPEN) |
      ({31'd0, dec_unload_pending} << STATUS_UNLOAD_PENDING) |
      ({30'd0, seq_state} << STATUS_SEQ_STATE_LSB) | ({31'd0, dd_busy} << STATUS_DIAG_BUSY) |
      ({12'd0, seq_pattern_count} << STATUS_PATTERN_LSB);
  assign log_status_word = ({25'd0, fl_count} << LOG_STATUS_COUNT_LSB) |
      ({31'd0, fl_full} << LOG_STATUS_FULL);

  // Head fields read as 0 while the log is empty.
  assign head0_word = !fl_head_valid ? 32'd0 : ({31'd0, fl_head_valid} << HEAD0_VALID) |
      ({30'd0, fl_head_kind} << HEAD0_KIND_LSB) | ({12'd0, fl_head_pattern} << HEAD0_PATTERN_LSB);
  assign head1_word = !fl_head_valid ? 32'd0 : ({19'd0, fl_head_cycle} << HEAD1_CYCLE_LSB) |
      ({23'd0, fl_head_chain_a} << HEAD1_CHAIN_A_LSB) |
      ({23'd0, fl_head_chain_b} << HEAD1_CHAIN_B_LSB);

  // READ MUX
  reg [31:0] read_word;

  always @(*) begin
    case (apb_index)
      INDEX_ID: read_word = id_word;
      INDEX_MODE0: read_word = mode0_word;
      INDEX_MODE1: read_word = mode1_word;
      INDEX_MODE2: read_word = mode2_word;
      INDEX_STATUS: read_word = status_word;
      INDEX_ERR: read_word = {25'd0, err_q};
      INDEX_IRQ_EN: read_word = {22'd0, irq_en_q};
      INDEX_LOG_STATUS: read_word = log_status_word;
      INDEX_LOG_HEAD0: read_word = head0_word;
      INDEX_LOG_HEAD1: read_word = log_armed_q ? head1_word : 32'd0;
      INDEX_LOG_PEEK0: read_word = head0_word;
      INDEX_LOG_PEEK1: read_word = head1_word;
      INDEX_OVERFLOW: read_word = overflow_q;
      INDEX_IRQ_STATUS: read_word = {22'd0, irq_status};
      default: read_word = 32'd0;
    endcase
  end

  // APB RESPONSE
  // A transfer that meets the register domain still in reset is refused.
  assign pready = 1'b1;
  assign pslverr = apb_access && (apb_error || !rst_n);
  assign prdata = (apb_read && apb_ok && rst_n) ? read_word : 32'd0;

  // OUTPUTS
  assign reg_chains = mode_chains_q;
  assign reg_length_m1 = mode_length_m1_q;
  assign reg_channels_m1 = mode_channels_m1_q;
  assign reg_width_m2 = mode_width_m2_q;
  assign reg_depth_m1 = mode_depth_m1_q;
  assign reg_cadence_m1 = mode_cadence_m1_q;
  assign reg_diag_en = mode_diag_en_q;
  assign reg_capture_window = mode_window_q;
  assign reg_log_clear = log_clear_q;
  assign reg_pattern_clear = pattern_clear_q;
  assign fl_pop = fl_pop_q;
  assign irq = irq_q;

endmodule
