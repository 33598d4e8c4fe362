// Shared sizes, record fields, register map and codes of the GD logic BIST controller.
// Included inside each module body after its parameter M.

// BUILD SIZES
localparam integer LB_NCH = (1 << M) - 1;  // chains, 2^M - 1
localparam integer LB_N_MIN = (LB_NCH < 32) ? 1 : 32;  // smallest legal active chain count
localparam integer LB_CHAIN_W = 9;  // chain number field, both builds
localparam integer LB_LEN_W = 13;  // chain length - 1, unload cycle
localparam integer LB_CAD_W = 3;  // cadence - 1
localparam integer LB_WIN_W = 10;  // capture window
localparam integer LB_WIN_MIN = 16;
localparam integer LB_SINCE_MAX = 8;
localparam integer LB_LIMIT = 4096;  // clock-controller limit in clocks
localparam integer LB_LIMIT_W = 13;

// PRPG AND MISR
localparam integer LB_SIG_W = 64;
localparam [63:0] LB_POLY_LOW = 64'h1b;  // x^64 + x^4 + x^3 + x + 1
localparam integer LB_PS_OUTPUTS = 4;  // phase shifter outputs per chain
localparam integer LB_WEIGHT_W = 3;

// PROGRAM MEMORY AND RECORDS
localparam integer LB_WORD_W = 256;
localparam integer LB_ADDR_W = 8;
localparam integer LB_STAGE_WORDS = 8;  // 32-bit staging registers per program word
localparam integer LB_COUNT_W = 24;  // pattern count - 1
localparam integer LB_PHASE_W = 8;  // phase number within a run
localparam integer LB_PHASES_W = 9;  // phases run, failing phases: 0 to 256
localparam integer LB_CELLS = 8;
localparam integer LB_CELL_W = 23;  // valid, chain, unload cycle

// Header word
localparam integer HDR_SEED_LSB = 0;
localparam integer HDR_GOLDEN_LSB = 64;
localparam integer HDR_COUNT_LSB = 128;
localparam integer HDR_NEW_WEIGHTS = 152;
localparam integer HDR_NEW_MASK = 153;
localparam integer HDR_NEW_CELLS = 154;
localparam integer HDR_LAST = 155;

localparam integer REC_WEIGHT_WORDS = 6;
localparam integer REC_MASK_WORDS = 2;
localparam integer REC_CELL_WORDS = 1;

// Cell entry i sits at bits [23i + 22 : 23i] of the cell word
localparam integer CELL_CYCLE_LSB = 0;
localparam integer CELL_CHAIN_LSB = 13;
localparam integer CELL_VALID = 22;

// WEIGHT CODES
localparam [2:0] WEIGHT_HALF = 3'd0;
localparam [2:0] WEIGHT_QUARTER = 3'd1;
localparam [2:0] WEIGHT_THREE_QUARTERS = 3'd2;
localparam [2:0] WEIGHT_EIGHTH = 3'd3;
localparam [2:0] WEIGHT_SEVEN_EIGHTHS = 3'd4;
localparam [2:0] WEIGHT_SIXTEENTH = 3'd5;
localparam [2:0] WEIGHT_FIFTEEN_SIXTEENTHS = 3'd6;
localparam [2:0] WEIGHT_HALF_ALT = 3'd7;

// SEQUENCER STATE AS SEEN IN STATUS
localparam integer LB_STATE_W = 3;
localparam [2:0] LB_ST_IDLE = 3'd0;
localparam [2:0] LB_ST_WAIT = 3'd1;  // start waits for an idle handshake
localparam [2:0] LB_ST_FETCH = 3'd2;
localparam [2:0] LB_ST_SHIFT = 3'd3;  // load, or unload and load
localparam [2:0] LB_ST_CAPTURE = 3'd4;
localparam [2:0] LB_ST_FLUSH = 3'd5;
localparam [2:0] LB_ST_COMPARE = 3'd6;  // drain and compare
localparam [2:0] LB_ST_STOP = 3'd7;  // ending, an open handshake completes first

// ERROR BITS
localparam integer LB_ERR_W = 4;
localparam integer LB_ERR_PROGRAM = 0;
localparam integer LB_ERR_TIMEOUT = 1;
localparam integer LB_ERR_CLOCK = 2;
localparam integer LB_ERR_ABORTED = 3;

// REGISTER MAP (byte addresses)
localparam [11:0] LB_REG_ID = 12'h000;
localparam [11:0] LB_REG_CTRL = 12'h004;
localparam [11:0] LB_REG_CFG0 = 12'h008;
localparam [11:0] LB_REG_CFG1 = 12'h00c;
localparam [11:0] LB_REG_STATUS = 12'h010;
localparam [11:0] LB_REG_PATTERN = 12'h014;
localparam [11:0] LB_REG_ERR = 12'h018;
localparam [11:0] LB_REG_RESULT = 12'h01c;
localparam [11:0] LB_REG_FAILS = 12'h020;
localparam [11:0] LB_REG_FIRST_SIG0 = 12'h024;
localparam [11:0] LB_REG_FIRST_SIG1 = 12'h028;
localparam [11:0] LB_REG_LAST_SIG0 = 12'h02c;
localparam [11:0] LB_REG_LAST_SIG1 = 12'h030;
localparam [11:0] LB_REG_IRQ_STATUS = 12'h034;
localparam [11:0] LB_REG_PROG_ADDR = 12'h040;
localparam [11:0] LB_REG_PROG_CMD = 12'h044;
localparam [11:0] LB_REG_PROG_DATA0 = 12'h060;  // eight words to 0x07c

localparam [7:0] LB_VERSION = 8'h10;

// RESET SYNCHRONIZER
localparam integer LB_RST_STAGES = 3;
