// APB4 register file of the logic BIST controller: control, configuration, status, errors, results and program staging.
module gd_lb_regs #(
    parameter integer M = 9
) (
    input wire clk,
    input wire rst_n,        // register domain
    input wire rst_early_n,
    input wire ctl_rst_n,    // controller domain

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

    // CONFIGURATION AND CONTROL
    output wire [ 8:0] reg_chains,
    output wire [12:0] reg_length_m1,
    output wire [ 2:0] reg_cadence_m1,
    output wire [ 9:0] reg_window,
    output wire [ 7:0] reg_start_addr,
    output wire        reg_stop_on_fail,
    output wire        reg_start,         // accepted start, access cycle
    output wire        reg_abort,         // accepted abort, access cycle

    // PROGRAM ACCESS
    output wire         reg_prog_cmd_valid,  // access cycle
    output wire         reg_prog_cmd_write,
    output wire [  7:0] reg_prog_addr,
    output wire [255:0] reg_prog_wdata,
    input  wire [255:0] prog_rdata,          // macro output, the clock after a read

    // CONTROLLER STATUS AND EVENTS
    input wire        seq_busy,
    input wire        lb_req_sel,
    input wire [ 2:0] seq_state,
    input wire [ 7:0] seq_phase,
    input wire [23:0] seq_pattern,
    input wire [ 3:0] seq_err_event,
    input wire        seq_cmp_valid,
    input wire        seq_cmp_fail,
    input wire [63:0] misr_signature,
    input wire        seq_run_end,
    input wire        seq_run_complete,

    output wire irq
);

  `include "gd_lb_params.vh"

  // FIELD POSITIONS
  localparam integer ID_VERSION_LSB = 0;
  localparam integer ID_M_LSB = 8;
  localparam integer ID_NCH_LSB = 16;
  localparam integer CTRL_START = 0;
  localparam integer CTRL_ABORT = 1;
  localparam integer CTRL_STOP_ON_FAIL = 2;
  localparam integer CTRL_DONE_IRQ_EN = 8;
  localparam integer CTRL_ERR_IRQ_EN_LSB = 9;
  localparam integer CFG0_CHAINS_LSB = 0;
  localparam integer CFG0_LENGTH_LSB = 16;
  localparam integer CFG0_LENGTH_W = 14;  // one bit wider than the register, to refuse L above 8,192
  localparam integer CFG1_CADENCE_LSB = 0;
  localparam integer CFG1_START_ADDR_LSB = 8;
  localparam integer CFG1_WINDOW_LSB = 16;
  localparam integer STATUS_BUSY = 0;
  localparam integer STATUS_STATE_LSB = 1;
  localparam integer STATUS_PHASE_LSB = 8;
  localparam integer STATUS_REQ_SEL = 16;
  localparam integer RESULT_STARTED = 0;
  localparam integer RESULT_DONE = 1;
  localparam integer RESULT_PASS = 2;
  localparam integer RESULT_ERR_LSB = 4;
  localparam integer RESULT_PHASES_LSB = 16;
  localparam integer FAILS_COUNT_LSB = 0;
  localparam integer FAILS_FIRST_LSB = 16;
  localparam integer IRQ_DONE = 0;
  localparam integer IRQ_ERR_LSB = 1;
  localparam integer IRQ_W = 5;
  localparam integer PROG_CMD_WRITE = 0;
  localparam integer PROG_CMD_READ = 1;
  localparam integer PROG_CMD_INCREMENT = 2;
  localparam integer DATA_W = 32;

  // RESET VALUES
  localparam [LB_CHAIN_W-1:0] CHAINS_RESET = LB_NCH[LB_CHAIN_W-1:0];
  localparam [LB_WIN_W-1:0] WINDOW_RESET = 10'd64;
  localparam [DATA_W-1:0] ID_WORD = ({24'd0, LB_VERSION} << ID_VERSION_LSB) | (M << ID_M_LSB) |
      (LB_NCH << ID_NCH_LSB);

  // REGISTER INDEX
  localparam integer INDEX_W = 10;
  localparam integer DATA_INDEX_W = 3;  // eight staging words
  localparam [INDEX_W-1:0] INDEX_ID = LB_REG_ID[11:2];
  localparam [INDEX_W-1:0] INDEX_CTRL = LB_REG_CTRL[11:2];
  localparam [INDEX_W-1:0] INDEX_CFG0 = LB_REG_CFG0[11:2];
  localparam [INDEX_W-1:0] INDEX_CFG1 = LB_REG_CFG1[11:2];
  localparam [INDEX_W-1:0] INDEX_STATUS = LB_REG_STATUS[11:2];
  localparam [INDEX_W-1:0] INDEX_PATTERN = LB_REG_PATTERN[11:2];
  localparam [INDEX_W-1:0] INDEX_ERR = LB_REG_ERR[11:2];
  localparam [INDEX_W-1:0] INDEX_RESULT = LB_REG_RESULT[11:2];
  localparam [INDEX_W-1:0] INDEX_FAILS = LB_REG_FAILS[11:2];
  localparam [INDEX_W-1:0] INDEX_FIRST_SIG0 = LB_REG_FIRST_SIG0[11:2];
  localparam [INDEX_W-1:0] INDEX_FIRST_SIG1 = LB_REG_FIRST_SIG1[11:2];
  localparam [INDEX_W-1:0] INDEX_LAST_SIG0 = LB_REG_LAST_SIG0[11:2];
  localparam [INDEX_W-1:0] INDEX_LAST_SIG1 = LB_REG_LAST_SIG1[11:2];
  localparam [INDEX_W-1:0] INDEX_IRQ_STATUS = LB_REG_IRQ_STATUS[11:2];
  localparam [INDEX_W-1:0] INDEX_PROG_ADDR = LB_REG_PROG_ADDR[11:2];
  localparam [INDEX_W-1:0] INDEX_PROG_CMD = LB_REG_PROG_CMD[11:2];
  localparam [INDEX_W-DATA_INDEX_W-1:0] INDEX_PROG_DATA = LB_REG_PROG_DATA0[11:5];

  // STATE
  reg  [  LB_CHAIN_W-1:0] cfg_chains_q;
  reg  [    LB_LEN_W-1:0] cfg_length_m1_q;
  reg  [    LB_CAD_W-1:0] cfg_cadence_m1_q;
  reg  [   LB_ADDR_W-1:0] cfg_start_addr_q;
  reg  [    LB_WIN_W-1:0] cfg_window_q;
  reg                     ctrl_stop_on_fail_q;
  reg                     ctrl_done_irq_en_q;
  reg  [    LB_ERR_W-1:0] ctrl_err_irq_en_q;
  reg  [    LB_ERR_W-1:0] err_q;
  reg                     owned_q;  // the running test was started here since the last reset
  reg                     started_q;
  reg                     done_q;
  reg                     pass_q;
  reg  [    LB_ERR_W-1:0] run_err_q;
  reg  [ LB_PHASES_W-1:0] phases_run_q;
  reg  [ LB_PHASES_W-1:0] fails_q;
  reg  [  LB_PHASE_W-1:0] first_fail_q;
  reg  [    LB_SIG_W-1:0] first_sig_q;
  reg  [    LB_SIG_W-1:0] last_sig_q;
  reg  [   LB_ADDR_W-1:0] prog_addr_q;
  reg  [   LB_WORD_W-1:0] stage_q;
  reg                     prog_read_q;  // the previous cycle read the program memory
  reg                     irq_q;

  // APB DECODE
  wire                    apb_access;
  wire                    apb_read;
  wire                    apb_write;
  wire [     INDEX_W-1:0] apb_index;
  wire [DATA_INDEX_W-1:0] apb_data_index;
  wire [      DATA_W-1:0] apb_wmask;
  wire                    apb_prog_data;
  wire                    apb_prog;
  reg                     apb_mapped;

  assign apb_access = psel && penable;
  assign apb_read = apb_access && !pwrite;
  assign apb_write = apb_access && pwrite;
  assign apb_index = paddr[11:2];
  assign apb_data_index = paddr[4:2];
  assign apb_wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign apb_prog_data = apb_index[INDEX_W-1:DATA_INDEX_W] == INDEX_PROG_DATA;
  assign apb_prog = apb_prog_data || (apb_index == INDEX_PROG_ADDR) ||
      (apb_index == INDEX_PROG_CMD);

  always @(*) begin
    case (apb_index)
      INDEX_ID, INDEX_CTRL, INDEX_CFG0, INDEX_CFG1, INDEX_STATUS, INDEX_PATTERN, INDEX_ERR,
      INDEX_RESULT, INDEX_FAILS, INDEX_FIRST_SIG0, INDEX_FIRST_SIG1, INDEX_LAST_SIG0,
      INDEX_LAST_SIG1, INDEX_IRQ_STATUS, INDEX_PROG_ADDR, INDEX_PROG_CMD:
      apb_mapped = 1'b1;
      default: apb_mapped = apb_prog_data;
    endcase
  end

  // WRITE DATA
  // A partial write is checked as the register would read after it, so every
  // field merges its written byte lanes with the current value.
  wire [   LB_CHAIN_W-1:0] wr_chains;
  wire [CFG0_LENGTH_W-1:0] wr_length_m1;
  wire [     LB_CAD_W-1:0] wr_cadence_m1;
  wire [    LB_ADDR_W-1:0] wr_start_addr;
  wire [     LB_WIN_W-1:0] wr_window;
  wire                     wr_start;
  wire                     wr_abort;
  wire                     wr_stop_on_fail;
  wire                     wr_done_irq_en;
  wire [     LB_ERR_W-1:0] wr_err_irq_en;
  wire [     LB_ERR_W-1:0] wr_err_clear;
  wire                     wr_cmd_write;
  wire                     wr_cmd_read;
  wire                     wr_cmd_increment;
  wire [    LB_ADDR_W-1:0] wr_prog_addr;
  wire [    LB_WORD_W-1:0] wr_stage_mask;

  assign wr_chains = (cfg_chains_q & ~apb_wmask[CFG0_CHAINS_LSB+:LB_CHAIN_W]) |
      (pwdata[CFG0_CHAINS_LSB+:LB_CHAIN_W] & apb_wmask[CFG0_CHAINS_LSB+:LB_CHAIN_W]);
  assign wr_length_m1 = ({1'b0, cfg_length_m1_q} & ~apb_wmask[CFG0_LENGTH_LSB+:CFG0_LENGTH_W]) |
      (pwdata[CFG0_LENGTH_LSB+:CFG0_LENGTH_W] & apb_wmask[CFG0_LENGTH_LSB+:CFG0_LENGTH_W]);
  assign wr_cadence_m1 = (cfg_cadence_m1_q & ~apb_wmask[CFG1_CADENCE_LSB+:LB_CAD_W]) |
      (pwdata[CFG1_CADENCE_LSB+:LB_CAD_W] & apb_wmask[CFG1_CADENCE_LSB+:LB_CAD_W]);
  assign wr_start_addr = (cfg_start_addr_q & ~apb_wmask[CFG1_START_ADDR_LSB+:LB_ADDR_W]) |
      (pwdata[CFG1_START_ADDR_LSB+:LB_ADDR_W] & apb_wmask[CFG1_START_ADDR_LSB+:LB_ADDR_W]);
  assign wr_window = (cfg_window_q & ~apb_wmask[CFG1_WINDOW_LSB+:LB_WIN_W]) |
      (pwdata[CFG1_WINDOW_LSB+:LB_WIN_W] & apb_wmask[CFG1_WINDOW_LSB+:LB_WIN_W]);

  assign wr_start = pwdata[CTRL_START] && apb_wmask[CTRL_START];
  assign wr_abort = pwdata[CTRL_ABORT] && apb_wmask[CTRL_ABORT];
  assign wr_stop_on_fail = apb_wmask[CTRL_STOP_ON_FAIL] ? pwdata[CTRL_STOP_ON_FAIL] :
      ctrl_stop_on_fail_q;
  assign wr_done_irq_en = apb_wmask[CTRL_DONE_IRQ_EN] ? pwdata[CTRL_DONE_IRQ_EN] :
      ctrl_done_irq_en_q;
  assign wr_err_irq_en = (ctrl_err_irq_en_q & ~apb_wmask[CTRL_ERR_IRQ_EN_LSB+:LB_ERR_W]) |
      (pwdata[CTRL_ERR_IRQ_EN_LSB+:LB_ERR_W] & apb_wmask[CTRL_ERR_IRQ_EN_LSB+:LB_ERR_W]);
  assign wr_err_clear = pwdata[LB_ERR_W-1:0] & apb_wmask[LB_ERR_W-1:0];

  assign wr_cmd_write = pwdata[PROG_CMD_WRITE] && apb_wmask[PROG_CMD_WRITE];
  assign wr_cmd_read = pwdata[PROG_CMD_READ] && apb_wmask[PROG_CMD_READ];
  assign wr_cmd_increment = pwdata[PROG_CMD_INCREMENT] && apb_wmask[PROG_CMD_INCREMENT];
  assign wr_prog_addr = (prog_addr_q & ~apb_wmask[LB_ADDR_W-1:0]) |
      (pwdata[LB_ADDR_W-1:0] & apb_wmask[LB_ADDR_W-1:0]);
  assign wr_stage_mask = {{(LB_WORD_W - DATA_W) {1'b0}}, apb_wmask} << {apb_data_index, 5'd0};

  // WRITE CHECKS
  // Only the reduced build needs an upper bound on N, because 511 fills the field.
  wire chains_above;
  wire cfg0_legal;
  wire cfg1_legal;
  wire ctrl_refused;
  wire cmd_refused;

  generate
    if (LB_NCH < (1 << LB_CHAIN_W) - 1) begin : g_chains_bound
      assign chains_above = wr_chains > LB_NCH[LB_CHAIN_W-1:0];
    end else begin : g_chains_full
      assign chains_above = 1'b0;
    end
  endgenerate

  assign cfg0_legal = (wr_chains >= LB_N_MIN[LB_CHAIN_W-1:0]) && !chains_above &&
      !wr_length_m1[CFG0_LENGTH_W-1];
  assign cfg1_legal = wr_window >= LB_WIN_MIN[LB_WIN_W-1:0];
  assign ctrl_refused = (wr_start && wr_abort) || (wr_start && seq_busy) ||
      ((wr_start || wr_abort) && !ctl_rst_n);
  assign cmd_refused = (wr_cmd_write && wr_cmd_read) || !ctl_rst_n;

  // ACCEPTED WRITES
  // Each write strobe carries its own refusal terms rather than the shared
  // error decode, which keeps the start pulse shallow for its large fanout.
  // A transfer that meets the register domain in reset is refused.
  wire apb_write_ok;
  wire write_ctrl;
  wire write_cfg0;
  wire write_cfg1;
  wire write_err;
  wire write_prog_addr;
  wire write_prog_cmd;
  wire write_prog_data;

  assign apb_write_ok = apb_write && rst_n;
  assign write_ctrl = apb_write_ok && (apb_index == INDEX_CTRL) && !ctrl_refused;
  assign write_cfg0 = apb_write_ok && (apb_index == INDEX_CFG0) && !seq_busy && cfg0_legal;
  assign write_cfg1 = apb_write_ok && (apb_index == INDEX_CFG1) && !seq_busy && cfg1_legal;
  assign write_err = apb_write_ok && (apb_index == INDEX_ERR);
  assign write_prog_addr = apb_write_ok && (apb_index == INDEX_PROG_ADDR) && !seq_busy;
  assign write_prog_cmd = apb_write_ok && (apb_index == INDEX_PROG_CMD) && !seq_busy &&
      !cmd_refused;
  assign write_prog_data = apb_write_ok && apb_prog_data && !seq_busy;

  // CONTROL PULSES
  wire prog_cmd_valid;

  assign reg_start = write_ctrl && wr_start;
  assign reg_abort = write_ctrl && wr_abort;
  assign prog_cmd_valid = write_prog_cmd && (wr_cmd_write || wr_cmd_read);

  // CONFIGURATION AND CONTROL REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_chains_q        <= CHAINS_RESET;
      cfg_length_m1_q     <= {LB_LEN_W{1'b0}};
      cfg_cadence_m1_q    <= {LB_CAD_W{1'b0}};
      cfg_start_addr_q    <= {LB_ADDR_W{1'b0}};
      cfg_window_q        <= WINDOW_RESET;
      ctrl_stop_on_fail_q <= 1'b0;
      ctrl_done_irq_en_q  <= 1'b0;
      ctrl_err_irq_en_q   <= {LB_ERR_W{1'b0}};
    end else begin
      if (write_cfg0) begin
        cfg_chains_q    <= wr_chains;
        cfg_length_m1_q <= wr_length_m1[LB_LEN_W-1:0];
      end
      if (write_cfg1) begin
        cfg_cadence_m1_q <= wr_cadence_m1;
        cfg_start_addr_q <= wr_start_addr;
        cfg_window_q     <= wr_window;
      end
      if (write_ctrl) begin
        ctrl_stop_on_fail_q <= wr_stop_on_fail;
        ctrl_done_irq_en_q  <= wr_done_irq_en;
        ctrl_err_irq_en_q   <= wr_err_irq_en;
      end
    end
  end

  // CONTROLLER EVENTS
  // Events count only for a run started since the last register reset, and
  // not in the cycle before that reset, so a run aborted by presetn writes
  // nothing.
  wire                record_en;
  wire [LB_ERR_W-1:0] err_event;
  wire                cmp_event;
  wire                fail_event;
  wire                end_event;
  wire                first_fail;
  wire                run_clean;

  assign record_en = owned_q && rst_early_n;
  assign err_event = record_en ? seq_err_event : {LB_ERR_W{1'b0}};
  assign cmp_event = record_en && seq_cmp_valid;
  assign fail_event = cmp_event && seq_cmp_fail;
  assign end_event = record_en && seq_run_end;
  assign first_fail = fail_event && (fails_q == {LB_PHASES_W{1'b0}});
  assign run_clean = (fails_q == {LB_PHASES_W{1'b0}}) && !fail_event &&
      ((run_err_q | err_event) == {LB_ERR_W{1'b0}});

  // STICKY ERRORS
  wire [LB_ERR_W-1:0] err_clear;

  assign err_clear = write_err ? wr_err_clear : {LB_ERR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= {LB_ERR_W{1'b0}};
    end else begin
      err_q <= (err_q & ~err_clear) | err_event;
    end
  end

  // RUN RESULTS
  // A start clears the results at the end of its access cycle. Controller
  // events cannot meet it, because the controller is idle in that cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q      <= 1'b0;
      started_q    <= 1'b0;
      done_q       <= 1'b0;
      pass_q       <= 1'b0;
      run_err_q    <= {LB_ERR_W{1'b0}};
      phases_run_q <= {LB_PHASES_W{1'b0}};
      fails_q      <= {LB_PHASES_W{1'b0}};
      first_fail_q <= {LB_PHASE_W{1'b0}};
    end else if (reg_start) begin
      owned_q      <= 1'b1;
      started_q    <= 1'b1;
      done_q       <= 1'b0;
      pass_q       <= 1'b0;
      run_err_q    <= {LB_ERR_W{1'b0}};
      phases_run_q <= {LB_PHASES_W{1'b0}};
      fails_q      <= {LB_PHASES_W{1'b0}};
      first_fail_q <= {LB_PHASE_W{1'b0}};
    end else begin
      run_err_q <= run_err_q | err_event;
      if (cmp_event) begin
        phases_run_q <= phases_run_q + 1'b1;
      end
      if (fail_event) begin
        fails_q <= fails_q + 1'b1;
      end
      if (first_fail) begin
        first_fail_q <= seq_phase;
      end
      if (end_event) begin
        done_q <= 1'b1;
        pass_q <= seq_run_complete && run_clean;
      end
    end
  end

  // SIGNATURES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_sig_q <= {LB_SIG_W{1'b0}};
      last_sig_q  <= {LB_SIG_W{1'b0}};
    end else if (reg_start) begin
      first_sig_q <= {LB_SIG_W{1'b0}};
      last_sig_q  <= {LB_SIG_W{1'b0}};
    end else begin
      if (first_fail) begin
        first_sig_q <= misr_signature;
      end
      if (cmp_event) begin
        last_sig_q <= misr_signature;
      end
    end
  end

  // PROGRAM ADDRESS AND STAGING
  // The staging registers take the macro output in the cycle after a read,
  // which is always the setup phase of the next transfer, so no APB write
  // can meet the load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_addr_q <= {LB_ADDR_W{1'b0}};
      prog_read_q <= 1'b0;
    end else begin
      prog_read_q <= prog_cmd_valid && !wr_cmd_write;
      if (write_prog_addr) begin
        prog_addr_q <= wr_prog_addr;
      end else if (prog_cmd_valid && wr_cmd_increment) begin
        prog_addr_q <= prog_addr_q + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {LB_WORD_W{1'b0}};
    end else if (prog_read_q) begin
      stage_q <= prog_rdata;
    end else if (write_prog_data) begin
      stage_q <= (stage_q & ~wr_stage_mask) | ({LB_STAGE_WORDS{pwdata}} & wr_stage_mask);
    end
  end

  // INTERRUPT
  wire [IRQ_W-1:0] irq_status;

  assign irq_status[IRQ_DONE] = done_q && ctrl_done_irq_en_q;
  assign irq_status[IRQ_ERR_LSB+:LB_ERR_W] = err_q & ctrl_err_irq_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |irq_status;
    end
  end

  // READ VIEWS
  wire [DATA_W-1:0] ctrl_word;
  wire [DATA_W-1:0] cfg0_word;
  wire [DATA_W-1:0] cfg1_word;
  wire [DATA_W-1:0] status_word;
  wire [DATA_W-1:0] result_word;
  wire [DATA_W-1:0] fails_word;

  assign ctrl_word = ({31'd0, ctrl_stop_on_fail_q} << CTRL_STOP_ON_FAIL) |
      ({31'd0, ctrl_done_irq_en_q} << CTRL_DONE_IRQ_EN) |
      ({28'd0, ctrl_err_irq_en_q} << CTRL_ERR_IRQ_EN_LSB);
  assign cfg0_word = ({23'd0, cfg_chains_q} << CFG0_CHAINS_LSB) |
      ({19'd0, cfg_length_m1_q} << CFG0_LENGTH_LSB);
  assign cfg1_word = ({29'd0, cfg_cadence_m1_q} << CFG1_CADENCE_LSB) |
      ({24'd0, cfg_start_addr_q} << CFG1_START_ADDR_LSB) |
      ({22'd0, cfg_window_q} << CFG1_WINDOW_LSB);
  assign status_word = ({31'd0, seq_busy} << STATUS_BUSY) |
      ({29'd0, seq_state} << STATUS_STATE_LSB) | ({24'd0, seq_phase} << STATUS_PHASE_LSB) |
      ({31'd0, lb_req_sel} << STATUS_REQ_SEL);
  assign result_word = ({31'd0, started_q} << RESULT_STARTED) |
      ({31'd0, done_q} << RESULT_DONE) | ({31'd0, pass_q} << RESULT_PASS) |
      ({28'd0, run_err_q} << RESULT_ERR_LSB) | ({23'd0, phases_run_q} << RESULT_PHASES_LSB);
  assign fails_word = ({23'd0, fails_q} << FAILS_COUNT_LSB) |
      ({24'd0, first_fail_q} << FAILS_FIRST_LSB);

  // READ MUX
  reg [DATA_W-1:0] read_word;

  always @(*) begin
    case (apb_index)
      INDEX_ID: read_word = ID_WORD;
      INDEX_CTRL: read_word = ctrl_word;
      INDEX_CFG0: read_word = cfg0_word;
      INDEX_CFG1: read_word = cfg1_word;
      INDEX_STATUS: read_word = status_word;
      INDEX_PATTERN: read_word = {8'd0, seq_pattern};
      INDEX_ERR: read_word = {28'd0, err_q};
      INDEX_RESULT: read_word = result_word;
      INDEX_FAILS: read_word = fails_word;
      INDEX_FIRST_SIG0: read_word = first_sig_q[31:0];
      INDEX_FIRST_SIG1: read_word = first_sig_q[63:32];
      INDEX_LAST_SIG0: read_word = last_sig_q[31:0];
      INDEX_LAST_SIG1: read_word = last_sig_q[63:32];
      INDEX_IRQ_STATUS: read_word = {27'd0, irq_status};
      INDEX_PROG_ADDR: read_word = {24'd0, prog_addr_q};
      default: read_word = apb_prog_data ? stage_q[{apb_data_index, 5'd0}+:DATA_W] : 32'd0;
    endcase
  end

  // ERROR RESPONSE
  reg apb_error;

  always @(*) begin
    apb_error = !apb_mapped;
    if (apb_prog) begin
      apb_error = seq_busy || (apb_write && (apb_index == INDEX_PROG_CMD) && cmd_refused);
    end else if (apb_write) begin
      case (apb_index)
        INDEX_CTRL: apb_error = ctrl_refused;
        INDEX_CFG0: apb_error = seq_busy || !cfg0_legal;
        INDEX_CFG1: apb_error = seq_busy || !cfg1_legal;
        default: ;
      endcase
    end else if ((apb_index == INDEX_STATUS) || (apb_index == INDEX_PATTERN)) begin
      apb_error = !ctl_rst_n;
    end
  end

  // APB RESPONSE
  assign pready = 1'b1;
  assign pslverr = apb_access && (apb_error || !rst_n);
  assign prdata = (apb_read && !apb_error && rst_n) ? read_word : 32'd0;

  // OUTPUTS
  assign reg_chains = cfg_chains_q;
  assign reg_length_m1 = cfg_length_m1_q;
  assign reg_cadence_m1 = cfg_cadence_m1_q;
  assign reg_window = cfg_window_q;
  assign reg_start_addr = cfg_start_addr_q;
  assign reg_stop_on_fail = ctrl_stop_on_fail_q;
  assign reg_prog_cmd_valid = prog_cmd_valid;
  assign reg_prog_cmd_write = wr_cmd_write;
  assign reg_prog_addr = prog_addr_q;
  assign reg_prog_wdata = stage_q;
  assign irq = irq_q;

endmodule
