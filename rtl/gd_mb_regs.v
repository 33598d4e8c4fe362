// APB4 register file of the memory BIST: run control, element table, status, errors, interrupt and per-memory results.
module gd_mb_regs #(
    parameter integer NMEM   = 4,
    parameter integer ADDR_W = 11
) (
    input wire clk,
    input wire rst_n,      // register domain
    input wire ctl_rst_n,  // functional domain
    input wire live_rst_n, // both domains together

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

    input wire mb_auto,

    // RUN CONFIGURATION AND CONTROL
    output wire                     reg_start,       // S + 1
    output wire                     reg_abort,       // A + 1
    output wire [              1:0] reg_mode,
    output wire                     reg_fast_row,
    output wire                     reg_fresh,
    output wire                     reg_builtin,
    output wire [              3:0] reg_bg_mask,
    output wire [         NMEM-1:0] reg_select,
    output wire [            287:0] reg_table,
    output wire                     reg_run_active,
    output wire [         NMEM-1:0] reg_rep_we,      // access cycle
    output wire [2*(ADDR_W-2)+15:0] reg_rep_wdata,   // the whole new live set

    // SEQUENCER
    input wire            seq_prog_ok,
    input wire            seq_busy,
    input wire            seq_verify,
    input wire            seq_run_end,
    input wire            seq_run_complete,
    input wire [NMEM-1:0] seq_select,

    // PER-MEMORY RESULTS
    input wire [                  NMEM-1:0] col_drop,
    input wire [                  NMEM-1:0] col_compared,
    input wire [                  NMEM-1:0] col_clean,
    input wire [               NMEM*16-1:0] col_fails_raw,
    input wire [               NMEM*16-1:0] col_fails_verify,
    input wire [                  NMEM-1:0] col_first_valid,
    input wire [      NMEM*(ADDR_W+48)-1:0] col_first,
    input wire [NMEM*(2*(ADDR_W-2)+16)-1:0] rep_live,
    input wire [NMEM*(2*(ADDR_W-2)+16)-1:0] rep_solution,
    input wire [                NMEM*2-1:0] rep_outcome,

    // SAFETY MANAGER
    output wire mb_done,
    output wire mb_pass,
    output wire irq
);

  `include "gd_mb_params.vh"

  localparam integer DATA_W = 32;
  localparam integer TABLE_W = MB_ELEMS * MB_ELEM_W;
  localparam integer IRQ_W = 3;

  // FIELD POSITIONS
  localparam integer ID_NMEM_LSB = 8;
  localparam integer ID_ADDR_W_LSB = 16;
  localparam integer CTRL_START = 0;
  localparam integer CTRL_ABORT = 1;
  localparam integer MODE_MODE_LSB = 0;
  localparam integer RESULT_OUTCOME_LSB = 0;
  localparam integer RESULT_GOOD = 2;
  localparam integer RESULT_COMPARED = 3;
  localparam integer FAILS_RAW_LSB = 0;
  localparam integer FAILS_VERIFY_LSB = 16;
  localparam integer FIRST_ADDR_LSB = 0;
  localparam integer FIRST_OP_LSB = 16;
  localparam integer FIRST_ELEM_LSB = 20;
  localparam integer FIRST_BG_LSB = 24;
  localparam integer FIRST_PASS = 28;
  localparam integer FIRST_VALID = 31;
  localparam integer ROWS_ROW0_LSB = 0;
  localparam integer ROWS_ROW0_VALID = 15;
  localparam integer ROWS_ROW1_LSB = 16;
  localparam integer ROWS_ROW1_VALID = 31;
  localparam integer COLS_COL0_LSB = 0;
  localparam integer COLS_COL0_VALID = 7;
  localparam integer COLS_COL1_LSB = 8;
  localparam integer COLS_COL1_VALID = 15;

  // FIRST FAIL RECORD, lowest field first
  localparam integer REC_BITS_LSB = 0;
  localparam integer REC_ADDR_LSB = REC_BITS_LSB + MB_PHYS_W;
  localparam integer REC_OP_LSB = REC_ADDR_LSB + ADDR_W;
  localparam integer REC_ELEM_LSB = REC_OP_LSB + MB_OP_IDX_W;
  localparam integer REC_BG_LSB = REC_ELEM_LSB + MB_ELEM_IDX_W;
  localparam integer REC_VERIFY = REC_BG_LSB + MB_BG_W;

  // CONSTANTS
  localparam integer ID_SIZES = (NMEM << ID_NMEM_LSB) | (ADDR_W << ID_ADDR_W_LSB);
  localparam integer PRESENT_VALUE = (1 << NMEM) - 1;
  localparam [DATA_W-1:0] ID_WORD = ID_SIZES | {24'd0, MB_VERSION};
  localparam [MB_MEM_MAX-1:0] MEM_PRESENT = PRESENT_VALUE[MB_MEM_MAX-1:0];
  localparam [MB_BGS-1:0] BG_ALL = {MB_BGS{1'b1}};
  localparam [MB_BGS-1:0] BG_MASK_RESET = MB_MODE_RESET[MB_MODE_BG_LSB+:MB_BGS];

  // REGISTER INDEX
  localparam integer INDEX_W = 10;
  localparam integer BLOCK_W = 6;  // 64-byte blocks of the element table and the memories
  localparam integer OFFSET_W = 4;  // word in a block
  localparam [INDEX_W-1:0] INDEX_ID = MB_REG_ID[11:2];
  localparam [INDEX_W-1:0] INDEX_CTRL = MB_REG_CTRL[11:2];
  localparam [INDEX_W-1:0] INDEX_MODE = MB_REG_MODE[11:2];
  localparam [INDEX_W-1:0] INDEX_SELECT = MB_REG_SELECT[11:2];
  localparam [INDEX_W-1:0] INDEX_STATUS = MB_REG_STATUS[11:2];
  localparam [INDEX_W-1:0] INDEX_ERR = MB_REG_ERR[11:2];
  localparam [INDEX_W-1:0] INDEX_IRQ_EN = MB_REG_IRQ_EN[11:2];
  localparam [INDEX_W-1:0] INDEX_IRQ_STATUS = MB_REG_IRQ_STATUS[11:2];
  localparam [BLOCK_W-1:0] BLOCK_ELEM = MB_REG_ELEM[11:6];
  localparam [BLOCK_W-1:0] BLOCK_MEM = MB_REG_MEM[11:6];
  localparam [OFFSET_W-1:0] OFFSET_RESULT = MB_MEM_RESULT[5:2];
  localparam [OFFSET_W-1:0] OFFSET_FAILS = MB_MEM_FAILS[5:2];
  localparam [OFFSET_W-1:0] OFFSET_FIRST = MB_MEM_FIRST[5:2];
  localparam [OFFSET_W-1:0] OFFSET_FIRST_BITS0 = MB_MEM_FIRST_BITS0[5:2];
  localparam [OFFSET_W-1:0] OFFSET_FIRST_BITS1 = MB_MEM_FIRST_BITS1[5:2];
  localparam [OFFSET_W-1:0] OFFSET_SOL_ROWS = MB_MEM_SOL_ROWS[5:2];
  localparam [OFFSET_W-1:0] OFFSET_SOL_COLS = MB_MEM_SOL_COLS[5:2];
  localparam [OFFSET_W-1:0] OFFSET_REPAIR_ROWS = MB_MEM_REPAIR_ROWS[5:2];
  localparam [OFFSET_W-1:0] OFFSET_REPAIR_COLS = MB_MEM_REPAIR_COLS[5:2];

  // STATE
  reg  [    MB_MODE_W-1:0] mode_q;
  reg                      fast_row_q;
  reg                      fresh_q;
  reg                      builtin_q;
  reg  [       MB_BGS-1:0] bg_mask_q;
  reg  [         NMEM-1:0] select_q;
  reg  [        IRQ_W-1:0] irq_en_q;
  reg                      err_program_q;
  reg  [         NMEM-1:0] err_drop_q;
  reg                      start_q;
  reg                      start_auto_q;  // the start in flight is the power-on start
  reg                      abort_q;
  reg                      active_q;  // a run started since the last register reset is active
  reg                      started_q;
  reg                      done_q;
  reg                      pass_q;
  reg                      aborted_q;
  reg  [         NMEM-1:0] good_q;
  reg                      drop_run_q;
  reg                      power_on_q;
  reg                      run_auto_q;  // the current or last run is the power-on run
  reg                      irq_q;
  wire [      TABLE_W-1:0] table_word;

  // APB DECODE
  wire                     apb_access;
  wire                     apb_read;
  wire                     apb_write;
  wire [      INDEX_W-1:0] apb_index;
  wire [       DATA_W-1:0] apb_wmask;
  wire                     elem_hit;
  wire [MB_ELEM_IDX_W-1:0] elem_index;
  wire [      BLOCK_W-1:0] mem_block;
  wire                     mem_hit;
  wire [              2:0] mem_slot;
  wire                     mem_present;
  wire [     OFFSET_W-1:0] mem_offset;
  wire                     mem_listed;
  wire                     repair_rows_hit;
  wire                     repair_cols_hit;
  reg                      global_hit;

  assign apb_access = psel && penable;
  assign apb_read = apb_access && !pwrite;
  assign apb_write = apb_access && pwrite;
  assign apb_index = paddr[11:2];
  assign apb_wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  assign elem_hit = paddr[11:6] == BLOCK_ELEM;
  assign elem_index = paddr[5:2];

  // Memory k sits in block 4 + k, so a block below 4 or above 11 wraps out of range here.
  assign mem_block = paddr[11:6] - BLOCK_MEM;
  assign mem_hit = mem_block[BLOCK_W-1:3] == 3'd0;
  assign mem_slot = mem_block[2:0];
  assign mem_present = MEM_PRESENT[mem_slot];
  assign mem_offset = paddr[5:2];
  assign repair_rows_hit = mem_hit && mem_present && (mem_offset == OFFSET_REPAIR_ROWS);
  assign repair_cols_hit = mem_hit && mem_present && (mem_offset == OFFSET_REPAIR_COLS);

  assign mem_listed = (mem_offset <= OFFSET_SOL_COLS) || (mem_offset == OFFSET_REPAIR_ROWS) ||
      (mem_offset == OFFSET_REPAIR_COLS);

  always @(*) begin
    case (apb_index)
      INDEX_ID, INDEX_CTRL, INDEX_MODE, INDEX_SELECT, INDEX_STATUS, INDEX_ERR, INDEX_IRQ_EN,
      INDEX_IRQ_STATUS:
      global_hit = 1'b1;
      default: global_hit = 1'b0;
    endcase
  end

  // ADDRESSED MEMORY
  reg                      sel_compared;
  reg                      sel_good;
  reg     [MB_COUNT_W-1:0] sel_fails_raw;
  reg     [MB_COUNT_W-1:0] sel_fails_verify;
  reg                      sel_first_valid;
  reg     [MB_FIRST_W-1:0] sel_first;
  reg     [  MB_REP_W-1:0] sel_live;
  reg     [  MB_REP_W-1:0] sel_solution;
  reg     [  MB_OUT_W-1:0] sel_outcome;
  integer                  slot;

  always @(*) begin
    sel_compared     = 1'b0;
    sel_good         = 1'b0;
    sel_fails_raw    = {MB_COUNT_W{1'b0}};
    sel_fails_verify = {MB_COUNT_W{1'b0}};
    sel_first_valid  = 1'b0;
    sel_first        = {MB_FIRST_W{1'b0}};
    sel_live         = {MB_REP_W{1'b0}};
    sel_solution     = {MB_REP_W{1'b0}};
    sel_outcome      = {MB_OUT_W{1'b0}};
    for (slot = 0; slot < NMEM; slot = slot + 1) begin
      if (mem_slot == slot[2:0]) begin
        sel_compared     = col_compared[slot];
        sel_good         = good_q[slot];
        sel_fails_raw    = col_fails_raw[slot*MB_COUNT_W+:MB_COUNT_W];
        sel_fails_verify = col_fails_verify[slot*MB_COUNT_W+:MB_COUNT_W];
        sel_first_valid  = col_first_valid[slot];
        sel_first        = col_first[slot*MB_FIRST_W+:MB_FIRST_W];
        sel_live         = rep_live[slot*MB_REP_W+:MB_REP_W];
        sel_solution     = rep_solution[slot*MB_REP_W+:MB_REP_W];
        sel_outcome      = rep_outcome[slot*MB_OUT_W+:MB_OUT_W];
      end
    end
  end

  // RUN CONTROL
  // A run is active from S + 1 to its end cycle. After a register reset the sequencer's busy
  // keeps it active until the aborted run has drained.
  wire run_active;
  wire wr_start;
  wire wr_abort;
  wire auto_start;
  wire ctrl_hit;
  wire start_refused;
  wire start_try;
  wire soft_start;
  wire program_error;
  wire abort_accept;

  assign run_active = active_q || seq_busy;
  assign wr_start = pwdata[CTRL_START] && pstrb[0];
  assign wr_abort = pwdata[CTRL_ABORT] && pstrb[0];
  assign auto_start = power_on_q && mb_auto && rst_n && ctl_rst_n && !run_active;
  assign ctrl_hit = apb_index == INDEX_CTRL;

  assign start_refused = wr_start && (wr_abort || run_active || !ctl_rst_n || auto_start);
  assign start_try = apb_write && rst_n && ctrl_hit && wr_start && !start_refused;
  assign soft_start = start_try && seq_prog_ok;
  assign program_error = start_try && !seq_prog_ok;
  assign abort_accept = apb_write && rst_n && ctrl_hit && wr_abort && !wr_start && run_active;

  // REPAIR SET WRITES
  // A partial write is checked as the register would read after it, so each field merges
  // its written byte lanes with the live set of the addressed memory.
  wire [MB_ROW_W-1:0] wr_row0;
  wire [MB_ROW_W-1:0] wr_row1;
  wire                wr_row0_valid;
  wire                wr_row1_valid;
  wire [MB_COL_W-1:0] wr_col0;
  wire [MB_COL_W-1:0] wr_col1;
  wire                wr_col0_valid;
  wire                wr_col1_valid;
  wire                cols_illegal;
  reg  [MB_REP_W-1:0] rows_set;
  reg  [MB_REP_W-1:0] cols_set;

  assign wr_row0 = (sel_live[MB_REP_ROW0+:MB_ROW_W] & ~apb_wmask[ROWS_ROW0_LSB+:MB_ROW_W]) |
      (pwdata[ROWS_ROW0_LSB+:MB_ROW_W] & apb_wmask[ROWS_ROW0_LSB+:MB_ROW_W]);
  assign wr_row1 = (sel_live[MB_REP_ROW1+:MB_ROW_W] & ~apb_wmask[ROWS_ROW1_LSB+:MB_ROW_W]) |
      (pwdata[ROWS_ROW1_LSB+:MB_ROW_W] & apb_wmask[ROWS_ROW1_LSB+:MB_ROW_W]);
  assign wr_row0_valid = apb_wmask[ROWS_ROW0_VALID] ? pwdata[ROWS_ROW0_VALID] :
      sel_live[MB_REP_ROW0_V];
  assign wr_row1_valid = apb_wmask[ROWS_ROW1_VALID] ? pwdata[ROWS_ROW1_VALID] :
      sel_live[MB_REP_ROW1_V];

  assign wr_col0 = (sel_live[MB_REP_COL0+:MB_COL_W] & ~apb_wmask[COLS_COL0_LSB+:MB_COL_W]) |
      (pwdata[COLS_COL0_LSB+:MB_COL_W] & apb_wmask[COLS_COL0_LSB+:MB_COL_W]);
  assign wr_col1 = (sel_live[MB_REP_COL1+:MB_COL_W] & ~apb_wmask[COLS_COL1_LSB+:MB_COL_W]) |
      (pwdata[COLS_COL1_LSB+:MB_COL_W] & apb_wmask[COLS_COL1_LSB+:MB_COL_W]);
  assign wr_col0_valid = apb_wmask[COLS_COL0_VALID] ? pwdata[COLS_COL0_VALID] :
      sel_live[MB_REP_COL0_V];
  assign wr_col1_valid = apb_wmask[COLS_COL1_VALID] ? pwdata[COLS_COL1_VALID] :
      sel_live[MB_REP_COL1_V];

  assign cols_illegal = (wr_col0_valid && (wr_col0 > MB_COL_LAST)) ||
      (wr_col1_valid && (wr_col1 > MB_COL_LAST)) ||
      (wr_col0_valid && wr_col1_valid && (wr_col0 == wr_col1));

  always @(*) begin
    rows_set                        = sel_live;
    rows_set[MB_REP_ROW0+:MB_ROW_W] = wr_row0;
    rows_set[MB_REP_ROW0_V]         = wr_row0_valid;
    rows_set[MB_REP_ROW1+:MB_ROW_W] = wr_row1;
    rows_set[MB_REP_ROW1_V]         = wr_row1_valid;

    cols_set                        = sel_live;
    cols_set[MB_REP_COL0+:MB_COL_W] = wr_col0;
    cols_set[MB_REP_COL0_V]         = wr_col0_valid;
    cols_set[MB_REP_COL1+:MB_COL_W] = wr_col1;
    cols_set[MB_REP_COL1_V]         = wr_col1_valid;
  end

  // ERROR RESPONSE
  // Registers that configure a run, and the live sets, are refused while a run is active.
  // Listed registers of an absent memory read 0 and ignore writes without error.
  wire locked_hit;
  wire apb_mapped;
  wire apb_error;

  assign locked_hit = (apb_index == INDEX_MODE) || (apb_index == INDEX_SELECT) || elem_hit ||
      repair_rows_hit || repair_cols_hit;
  assign apb_mapped = global_hit || elem_hit || (mem_hit && mem_listed);
  assign apb_error = !apb_mapped || (apb_write && ((locked_hit && run_active) ||
      (ctrl_hit && start_refused) || (repair_cols_hit && cols_illegal)));

  // ACCEPTED WRITES
  wire apb_write_ok;
  wire write_mode;
  wire write_select;
  wire write_err;
  wire write_irq_en;
  wire write_elem;
  wire write_rows;
  wire write_cols;

  assign apb_write_ok = apb_write && rst_n && !apb_error;
  assign write_mode = apb_write_ok && (apb_index == INDEX_MODE);
  assign write_select = apb_write_ok && (apb_index == INDEX_SELECT);
  assign write_err = apb_write_ok && (apb_index == INDEX_ERR);
  assign write_irq_en = apb_write_ok && (apb_index == INDEX_IRQ_EN);
  assign write_elem = apb_write_ok && elem_hit;
  assign write_rows = apb_write_ok && repair_rows_hit;
  assign write_cols = apb_write_ok && repair_cols_hit;

  // CONFIGURATION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q     <= MB_MODE_RESET[MODE_MODE_LSB+:MB_MODE_W];
      fast_row_q <= MB_MODE_RESET[MB_MODE_FAST_ROW];
      fresh_q    <= MB_MODE_RESET[MB_MODE_FRESH];
      builtin_q  <= MB_MODE_RESET[MB_MODE_BUILTIN];
      bg_mask_q  <= BG_MASK_RESET;
      select_q   <= {NMEM{1'b0}};
      irq_en_q   <= {IRQ_W{1'b0}};
    end else begin
      if (write_mode) begin
        mode_q <= (mode_q & ~apb_wmask[MODE_MODE_LSB+:MB_MODE_W]) |
            (pwdata[MODE_MODE_LSB+:MB_MODE_W] & apb_wmask[MODE_MODE_LSB+:MB_MODE_W]);
        fast_row_q <= apb_wmask[MB_MODE_FAST_ROW] ? pwdata[MB_MODE_FAST_ROW] : fast_row_q;
        fresh_q <= apb_wmask[MB_MODE_FRESH] ? pwdata[MB_MODE_FRESH] : fresh_q;
        builtin_q <= apb_wmask[MB_MODE_BUILTIN] ? pwdata[MB_MODE_BUILTIN] : builtin_q;
        bg_mask_q <= (bg_mask_q & ~apb_wmask[MB_MODE_BG_LSB+:MB_BGS]) |
            (pwdata[MB_MODE_BG_LSB+:MB_BGS] & apb_wmask[MB_MODE_BG_LSB+:MB_BGS]);
      end
      if (write_select) begin
        select_q <= (select_q & ~apb_wmask[NMEM-1:0]) | (pwdata[NMEM-1:0] & apb_wmask[NMEM-1:0]);
      end
      if (write_irq_en) begin
        irq_en_q <= (irq_en_q & ~apb_wmask[IRQ_W-1:0]) | (pwdata[IRQ_W-1:0] & apb_wmask[IRQ_W-1:0]);
      end
    end
  end

  // ELEMENT TABLE
  genvar entry;
  generate
    for (entry = 0; entry < MB_ELEMS; entry = entry + 1) begin : g_elem
      reg [MB_ELEM_W-1:0] elem_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          elem_q <= {MB_ELEM_W{1'b0}};
        end else if (write_elem && (elem_index == entry)) begin
          elem_q <= (elem_q & ~apb_wmask[MB_ELEM_W-1:0]) |
              (pwdata[MB_ELEM_W-1:0] & apb_wmask[MB_ELEM_W-1:0]);
        end
      end

      assign table_word[entry*MB_ELEM_W+:MB_ELEM_W] = elem_q;
    end
  endgenerate

  // STICKY ERRORS
  // An event wins over a clear of the same bit.
  wire            err_program_clear;
  wire [NMEM-1:0] err_drop_clear;

  assign err_program_clear = write_err && pwdata[MB_ERR_PROGRAM] && apb_wmask[MB_ERR_PROGRAM];
  assign err_drop_clear = write_err ?
      pwdata[MB_ERR_DROP_LSB+:NMEM] & apb_wmask[MB_ERR_DROP_LSB+:NMEM] : {NMEM{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_program_q <= 1'b0;
      err_drop_q    <= {NMEM{1'b0}};
    end else begin
      err_program_q <= (err_program_q && !err_program_clear) || program_error;
      err_drop_q    <= (err_drop_q & ~err_drop_clear) | col_drop;
    end
  end

  // START AND ABORT PULSES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q      <= 1'b0;
      start_auto_q <= 1'b0;
      abort_q      <= 1'b0;
    end else begin
      start_q      <= soft_start || auto_start;
      start_auto_q <= auto_start;
      abort_q      <= abort_accept;
    end
  end

  // RUN RECORD
  // A run ended by a functional reset is recorded in the first cycle of that reset.
  wire            run_drop;
  wire [NMEM-1:0] good_now;
  wire            run_pass;

  assign run_drop = drop_run_q || (col_drop != {NMEM{1'b0}});
  assign good_now = {NMEM{seq_run_complete}} & col_compared & col_clean;
  assign run_pass = seq_run_complete && ((good_now | ~seq_select) == {NMEM{1'b1}}) && !run_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      started_q  <= 1'b0;
      done_q     <= 1'b0;
      pass_q     <= 1'b0;
      aborted_q  <= 1'b0;
      good_q     <= {NMEM{1'b0}};
      drop_run_q <= 1'b0;
      run_auto_q <= 1'b0;
    end else if (soft_start || auto_start) begin
      active_q   <= 1'b1;
      started_q  <= 1'b1;
      done_q     <= 1'b0;
      pass_q     <= 1'b0;
      aborted_q  <= 1'b0;
      good_q     <= {NMEM{1'b0}};
      drop_run_q <= 1'b0;
      run_auto_q <= auto_start;
    end else if (active_q && !ctl_rst_n) begin
      active_q  <= 1'b0;
      done_q    <= 1'b1;
      aborted_q <= 1'b1;
    end else if (active_q && seq_run_end) begin
      active_q  <= 1'b0;
      done_q    <= 1'b1;
      pass_q    <= run_pass;
      aborted_q <= !seq_run_complete;
      good_q    <= good_now;
    end else if (active_q) begin
      drop_run_q <= run_drop;
    end
  end

  // POWER-ON FLAG
  // Set only by the reset of both domains that clears the live sets, so a reset of either domain
  // alone never starts a second power-on run, and one that cuts the run short lets it start again.
  always @(posedge clk or negedge live_rst_n) begin
    if (!live_rst_n) begin
      power_on_q <= 1'b1;
    end else if (active_q && run_auto_q &&
                 ((seq_run_end && seq_run_complete) || abort_accept)) begin
      power_on_q <= 1'b0;
    end
  end

  // INTERRUPT
  wire [IRQ_W-1:0] irq_status;

  assign irq_status[MB_IRQ_DONE] = done_q && irq_en_q[MB_IRQ_DONE];
  assign irq_status[MB_IRQ_PROGRAM] = err_program_q && irq_en_q[MB_IRQ_PROGRAM];
  assign irq_status[MB_IRQ_DROP] = (err_drop_q != {NMEM{1'b0}}) && irq_en_q[MB_IRQ_DROP];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_status != {IRQ_W{1'b0}};
    end
  end

  // READ VIEWS
  reg [DATA_W-1:0] mode_word;
  reg [DATA_W-1:0] status_word;
  reg [DATA_W-1:0] err_word;
  reg [DATA_W-1:0] result_word;
  reg [DATA_W-1:0] fails_word;
  reg [DATA_W-1:0] first_word;
  reg [DATA_W-1:0] live_rows_word;
  reg [DATA_W-1:0] live_cols_word;
  reg [DATA_W-1:0] sol_rows_word;
  reg [DATA_W-1:0] sol_cols_word;

  always @(*) begin
    mode_word                                 = {DATA_W{1'b0}};
    mode_word[MODE_MODE_LSB+:MB_MODE_W]       = mode_q;
    mode_word[MB_MODE_FAST_ROW]               = fast_row_q;
    mode_word[MB_MODE_FRESH]                  = fresh_q;
    mode_word[MB_MODE_BUILTIN]                = builtin_q;
    mode_word[MB_MODE_BG_LSB+:MB_BGS]         = bg_mask_q;

    status_word                               = {DATA_W{1'b0}};
    status_word[MB_ST_BUSY]                   = run_active;
    status_word[MB_ST_STARTED]                = started_q;
    status_word[MB_ST_DONE]                   = done_q;
    status_word[MB_ST_PASS]                   = pass_q;
    status_word[MB_ST_ABORTED]                = aborted_q;
    status_word[MB_ST_POWER_ON]               = power_on_q;
    status_word[MB_ST_AUTO]                   = run_auto_q;
    status_word[MB_ST_VERIFY]                 = seq_verify;

    err_word                                  = {DATA_W{1'b0}};
    err_word[MB_ERR_PROGRAM]                  = err_program_q;
    err_word[MB_ERR_DROP_LSB+:NMEM]           = err_drop_q;

    result_word                               = {DATA_W{1'b0}};
    result_word[RESULT_OUTCOME_LSB+:MB_OUT_W] = sel_outcome;
    result_word[RESULT_GOOD]                  = sel_good;
    result_word[RESULT_COMPARED]              = sel_compared;

    fails_word                                = {DATA_W{1'b0}};
    fails_word[FAILS_RAW_LSB+:MB_COUNT_W]     = sel_fails_raw;
    fails_word[FAILS_VERIFY_LSB+:MB_COUNT_W]  = sel_fails_verify;

    first_word                                = {DATA_W{1'b0}};
    first_word[FIRST_ADDR_LSB+:ADDR_W]        = sel_first[REC_ADDR_LSB+:ADDR_W];
    first_word[FIRST_OP_LSB+:MB_OP_IDX_W]     = sel_first[REC_OP_LSB+:MB_OP_IDX_W];
    first_word[FIRST_ELEM_LSB+:MB_ELEM_IDX_W] = sel_first[REC_ELEM_LSB+:MB_ELEM_IDX_W];
    first_word[FIRST_BG_LSB+:MB_BG_W]         = sel_first[REC_BG_LSB+:MB_BG_W];
    first_word[FIRST_PASS]                    = sel_first[REC_VERIFY];
    first_word[FIRST_VALID]                   = sel_first_valid;

    live_rows_word                            = {DATA_W{1'b0}};
    live_rows_word[ROWS_ROW0_LSB+:MB_ROW_W]   = sel_live[MB_REP_ROW0+:MB_ROW_W];
    live_rows_word[ROWS_ROW0_VALID]           = sel_live[MB_REP_ROW0_V];
    live_rows_word[ROWS_ROW1_LSB+:MB_ROW_W]   = sel_live[MB_REP_ROW1+:MB_ROW_W];
    live_rows_word[ROWS_ROW1_VALID]           = sel_live[MB_REP_ROW1_V];

    live_cols_word                            = {DATA_W{1'b0}};
    live_cols_word[COLS_COL0_LSB+:MB_COL_W]   = sel_live[MB_REP_COL0+:MB_COL_W];
    live_cols_word[COLS_COL0_VALID]           = sel_live[MB_REP_COL0_V];
    live_cols_word[COLS_COL1_LSB+:MB_COL_W]   = sel_live[MB_REP_COL1+:MB_COL_W];
    live_cols_word[COLS_COL1_VALID]           = sel_live[MB_REP_COL1_V];

    sol_rows_word                             = {DATA_W{1'b0}};
    sol_rows_word[ROWS_ROW0_LSB+:MB_ROW_W]    = sel_solution[MB_REP_ROW0+:MB_ROW_W];
    sol_rows_word[ROWS_ROW0_VALID]            = sel_solution[MB_REP_ROW0_V];
    sol_rows_word[ROWS_ROW1_LSB+:MB_ROW_W]    = sel_solution[MB_REP_ROW1+:MB_ROW_W];
    sol_rows_word[ROWS_ROW1_VALID]            = sel_solution[MB_REP_ROW1_V];

    sol_cols_word                             = {DATA_W{1'b0}};
    sol_cols_word[COLS_COL0_LSB+:MB_COL_W]    = sel_solution[MB_REP_COL0+:MB_COL_W];
    sol_cols_word[COLS_COL0_VALID]            = sel_solution[MB_REP_COL0_V];
    sol_cols_word[COLS_COL1_LSB+:MB_COL_W]    = sel_solution[MB_REP_COL1+:MB_COL_W];
    sol_cols_word[COLS_COL1_VALID]            = sel_solution[MB_REP_COL1_V];
  end

  // READ MUX
  reg [DATA_W-1:0] mem_word;
  reg [DATA_W-1:0] read_word;

  always @(*) begin
    case (mem_offset)
      OFFSET_RESULT: mem_word = result_word;
      OFFSET_FAILS: mem_word = fails_word;
      OFFSET_FIRST: mem_word = first_word;
      OFFSET_FIRST_BITS0: mem_word = sel_first[REC_BITS_LSB+:DATA_W];
      OFFSET_FIRST_BITS1:
      mem_word = {
        {(2 * DATA_W - MB_PHYS_W) {1'b0}}, sel_first[REC_BITS_LSB+DATA_W+:MB_PHYS_W-DATA_W]
      };
      OFFSET_SOL_ROWS: mem_word = sol_rows_word;
      OFFSET_SOL_COLS: mem_word = sol_cols_word;
      OFFSET_REPAIR_ROWS: mem_word = live_rows_word;
      OFFSET_REPAIR_COLS: mem_word = live_cols_word;
      default: mem_word = {DATA_W{1'b0}};
    endcase
  end

  always @(*) begin
    case (apb_index)
      INDEX_ID: read_word = ID_WORD;
      INDEX_MODE: read_word = mode_word;
      INDEX_SELECT: read_word = {{(DATA_W - NMEM) {1'b0}}, select_q};
      INDEX_STATUS: read_word = status_word;
      INDEX_ERR: read_word = err_word;
      INDEX_IRQ_EN: read_word = {{(DATA_W - IRQ_W) {1'b0}}, irq_en_q};
      INDEX_IRQ_STATUS: read_word = {{(DATA_W - IRQ_W) {1'b0}}, irq_status};
      default: begin
        if (elem_hit) begin
          read_word = {{(DATA_W - MB_ELEM_W) {1'b0}}, table_word[elem_index*MB_ELEM_W+:MB_ELEM_W]};
        end else if (mem_hit) begin
          read_word = mem_word;
        end else begin
          read_word = {DATA_W{1'b0}};
        end
      end
    endcase
  end

  // APB RESPONSE
  assign pready = 1'b1;
  assign pslverr = apb_access && (apb_error || !rst_n);
  assign prdata = (apb_read && !apb_error && rst_n) ? read_word : {DATA_W{1'b0}};

  // RUN CONFIGURATION
  // The power-on configuration is driven only in S + 1, where the sequencer takes it. The
  // table check of the sequencer then sees the registers again from S + 2.
  assign reg_start = start_q;
  assign reg_abort = abort_q;
  assign reg_mode = start_auto_q ? MB_MODE_REPAIR : mode_q;
  assign reg_fast_row = fast_row_q && !start_auto_q;
  assign reg_fresh = fresh_q || start_auto_q;
  assign reg_builtin = builtin_q || start_auto_q;
  assign reg_bg_mask = start_auto_q ? BG_ALL : bg_mask_q;
  assign reg_select = start_auto_q ? {NMEM{1'b1}} : select_q;
  assign reg_table = table_word;
  assign reg_run_active = active_q;

  // REPAIR SET WRITES
  genvar mem;
  generate
    for (mem = 0; mem < NMEM; mem = mem + 1) begin : g_rep_we
      assign reg_rep_we[mem] = (write_rows || write_cols) && (mem_slot == mem);
    end
  endgenerate

  assign reg_rep_wdata = write_cols ? cols_set : rows_set;

  // OUTPUTS
  assign mb_done = done_q;
  assign mb_pass = pass_q;
  assign irq = irq_q;

endmodule
