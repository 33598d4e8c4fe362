// Shared sizes, fields, codes and register map of the GD memory BIST and repair engine.
// Included inside each module body after its parameters NMEM and ADDR_W.

// BUILD SIZES
localparam integer MB_MEM_MAX = 8;  // memories the register map has room for
localparam integer MB_ROW_W = ADDR_W - 2;  // row address, four words a row
localparam integer MB_WORD_SEL_W = 2;  // word in the row
localparam integer MB_WORDS = 1 << ADDR_W;
localparam integer MB_FULL_ADDR_W = 11;  // the width of one fakeram7_2048x39

// WORD AND COLUMNS
localparam integer MB_DATA_W = 36;  // logical bits, three 12-bit pixels
localparam integer MB_PHYS_W = 38;  // physical columns 0 to 37, data and spares
localparam integer MB_MACRO_W = 39;  // bit 38 is written 0 and never compared
localparam integer MB_COL_W = 6;  // physical column number
localparam [5:0] MB_COL_LAST = 6'd37;

// REPAIR SET
// Two spare rows and two skipped columns, each with a valid bit.
localparam integer MB_REP_ROW0 = 0;
localparam integer MB_REP_ROW0_V = MB_ROW_W;
localparam integer MB_REP_ROW1 = MB_ROW_W + 1;
localparam integer MB_REP_ROW1_V = 2 * MB_ROW_W + 1;
localparam integer MB_REP_COL0 = 2 * MB_ROW_W + 2;
localparam integer MB_REP_COL0_V = 2 * MB_ROW_W + 8;
localparam integer MB_REP_COL1 = 2 * MB_ROW_W + 9;
localparam integer MB_REP_COL1_V = 2 * MB_ROW_W + 15;
localparam integer MB_REP_W = 2 * MB_ROW_W + 16;

// MODES
localparam integer MB_MODE_W = 2;
localparam [1:0] MB_MODE_TEST = 2'd0;
localparam [1:0] MB_MODE_REPAIR = 2'd1;
localparam [1:0] MB_MODE_VERIFY = 2'd2;  // code 3 is a program error

// BACKGROUNDS, in run order
localparam integer MB_BG_W = 2;
localparam integer MB_BGS = 4;
localparam [1:0] MB_BG_SOLID = 2'd0;
localparam [1:0] MB_BG_CHECKER = 2'd1;
localparam [1:0] MB_BG_ROW_STRIPE = 2'd2;
localparam [1:0] MB_BG_COL_STRIPE = 2'd3;

// ELEMENT TABLE ENTRY
localparam integer MB_ELEMS = 16;
localparam integer MB_ELEM_IDX_W = 4;
localparam integer MB_ELEM_W = 18;
localparam integer MB_OPS_MAX = 6;
localparam integer MB_OP_IDX_W = 3;
localparam integer MB_EL_KIND = 0;  // [1:0]
localparam integer MB_EL_DOWN = 2;
localparam integer MB_EL_COUNT = 3;  // [5:3] operations, 1 to 6
localparam integer MB_EL_OPS = 6;  // operation j at [6 + 2j + 1 : 6 + 2j]
localparam integer MB_EL_PAUSE = 3;  // [7:3] pause exponent k
localparam integer MB_PAUSE_W = 5;
localparam integer MB_PAUSE_MAX = 24;
localparam integer MB_OP_WRITE = 0;  // bit of an operation pair
localparam integer MB_OP_INVERT = 1;
localparam [1:0] MB_KIND_END = 2'd0;
localparam [1:0] MB_KIND_MARCH = 2'd1;
localparam [1:0] MB_KIND_PAUSE = 2'd2;  // kind 3 is a program error

// Built-in March C-: up w0, up r0 w1, up r1 w0, down r0 w1, down r1 w0, up r0
localparam [MB_ELEMS*MB_ELEM_W-1:0] MB_MARCH_C_MINUS = {
  {9{18'h00000}},
  18'h00000,  // end
  18'h00009,  // up r0
  18'h00195,  // down r1 w0
  18'h00315,  // down r0 w1
  18'h00191,  // up r1 w0
  18'h00311,  // up r0 w1
  18'h00049  // up w0
};

// PIPELINE
localparam integer MB_PORT_LAG = 2;  // schedule clock to macro pins
localparam integer MB_DRAIN = 6;  // last schedule clock to pass end
localparam integer MB_PASS_GAP = 2;  // pass end to the next pass's first clock
localparam integer MB_COUNT_W = 16;  // saturating fail count

// ANALYSIS OUTCOME
localparam integer MB_OUT_W = 2;
localparam [1:0] MB_OUT_NONE = 2'd0;
localparam [1:0] MB_OUT_NO_FAIL = 2'd1;
localparam [1:0] MB_OUT_REPAIRED = 2'd2;
localparam [1:0] MB_OUT_UNREPAIRABLE = 2'd3;

// Six analyzer orders, R = 0 and C = 1, first entry in bit 0
localparam integer MB_ORDERS = 6;
localparam [23:0] MB_ORDER_TABLE = {
  4'b0011,  // 5 CCRR
  4'b0101,  // 4 CRCR
  4'b1001,  // 3 CRRC
  4'b0110,  // 2 RCCR
  4'b1010,  // 1 RCRC
  4'b1100  // 0 RRCC
};

// FIRST FAIL RECORD
localparam integer MB_FIRST_W = 1 + MB_BG_W + MB_ELEM_IDX_W + MB_OP_IDX_W + ADDR_W + MB_PHYS_W;

// REGISTER MAP (byte addresses)
localparam [11:0] MB_REG_ID = 12'h000;
localparam [11:0] MB_REG_CTRL = 12'h004;
localparam [11:0] MB_REG_MODE = 12'h008;
localparam [11:0] MB_REG_SELECT = 12'h00C;
localparam [11:0] MB_REG_STATUS = 12'h010;
localparam [11:0] MB_REG_ERR = 12'h014;
localparam [11:0] MB_REG_IRQ_EN = 12'h018;
localparam [11:0] MB_REG_IRQ_STATUS = 12'h01C;
localparam [11:0] MB_REG_ELEM = 12'h040;  // 16 entries, 4 bytes apart
localparam [11:0] MB_REG_MEM = 12'h100;  // memory k at 0x100 + 0x40 k
localparam [11:0] MB_MEM_STRIDE = 12'h040;
localparam [5:0] MB_MEM_RESULT = 6'h00;
localparam [5:0] MB_MEM_FAILS = 6'h04;
localparam [5:0] MB_MEM_FIRST = 6'h08;
localparam [5:0] MB_MEM_FIRST_BITS0 = 6'h0C;
localparam [5:0] MB_MEM_FIRST_BITS1 = 6'h10;
localparam [5:0] MB_MEM_SOL_ROWS = 6'h14;
localparam [5:0] MB_MEM_SOL_COLS = 6'h18;
localparam [5:0] MB_MEM_REPAIR_ROWS = 6'h20;
localparam [5:0] MB_MEM_REPAIR_COLS = 6'h24;

localparam [7:0] MB_VERSION = 8'h10;

// Reset values
localparam [31:0] MB_MODE_RESET = 32'h0000_0110;  // test, built-in table, solid

// MODE fields
localparam integer MB_MODE_FAST_ROW = 2;
localparam integer MB_MODE_FRESH = 3;
localparam integer MB_MODE_BUILTIN = 4;
localparam integer MB_MODE_BG_LSB = 8;

// STATUS fields
localparam integer MB_ST_BUSY = 0;
localparam integer MB_ST_STARTED = 1;
localparam integer MB_ST_DONE = 2;
localparam integer MB_ST_PASS = 3;
localparam integer MB_ST_ABORTED = 4;
localparam integer MB_ST_POWER_ON = 5;
localparam integer MB_ST_AUTO = 6;
localparam integer MB_ST_VERIFY = 7;

// ERR and interrupt bits
localparam integer MB_ERR_PROGRAM = 0;
localparam integer MB_ERR_DROP_LSB = 8;
localparam integer MB_IRQ_DONE = 0;
localparam integer MB_IRQ_PROGRAM = 1;
localparam integer MB_IRQ_DROP = 2;
