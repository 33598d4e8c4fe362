// Shared sizes, fields and register map of the GD on-chip clock controller.
// Included inside each module body after its parameter NDOM.

// BUILD SIZES
localparam integer OCC_DOM_MAX = 4;  // domains the register map has room for
localparam integer OCC_SLOTS = 4;  // burst slots, one condition bit each
localparam integer OCC_COND_W = NDOM * OCC_SLOTS;  // condition chain and capture fields
localparam integer OCC_SETTLE_W = 4;  // settle count minus one
localparam integer OCC_LIMIT_W = 8;  // watchdog limit in clk cycles
localparam integer OCC_LAT_W = 16;  // latency counter, saturating
localparam integer OCC_CNT_W = 32;  // capture counter, wrapping

// RESET VALUES OF THE SETTINGS
localparam [OCC_SLOTS-1:0] OCC_COND_RESET = 4'b0011;
localparam [OCC_SETTLE_W-1:0] OCC_SETTLE_RESET = 4'd3;  // four cycles
localparam [OCC_LIMIT_W-1:0] OCC_LIMIT_RESET = 8'd255;

// ERRORS, bit positions in ERR and IRQ_EN
localparam integer OCC_ERR_LOST = 0;  // [3:0] clock lost, one bit per domain
localparam integer OCC_ERR_MISSION = 4;  // request in mission mode
localparam integer OCC_ERR_WITHDRAWN = 5;  // request withdrawn, or cut by a control reset
localparam integer OCC_ERR_SHIFT = 6;  // chain_shift_en high outside shift
localparam integer OCC_ERR_MODE = 7;  // test_mode differs from its value at the reset release
localparam integer OCC_ERR_W = 8;

// REGISTER MAP, byte addresses
localparam integer OCC_APB_AW = 12;
localparam [11:0] OCC_ADDR_ID = 12'h000;
localparam [11:0] OCC_ADDR_CTRL = 12'h004;
localparam [11:0] OCC_ADDR_DOMAIN = 12'h008;
localparam [11:0] OCC_ADDR_COND = 12'h00C;
localparam [11:0] OCC_ADDR_SETTLE = 12'h010;
localparam [11:0] OCC_ADDR_LIMIT = 12'h014;
localparam [11:0] OCC_ADDR_STATUS = 12'h018;
localparam [11:0] OCC_ADDR_ERR = 12'h01C;
localparam [11:0] OCC_ADDR_IRQ_EN = 12'h020;
localparam [11:0] OCC_ADDR_IRQ_STATUS = 12'h024;
localparam [11:0] OCC_ADDR_CAPTURES = 12'h028;
localparam [11:0] OCC_ADDR_LATENCY = 12'h02C;
localparam [11:0] OCC_ADDR_LAST_COND = 12'h030;
localparam [7:0] OCC_VERSION = 8'h10;

// FIELDS
localparam integer OCC_CTRL_STAGGER = 0;
localparam integer OCC_CTRL_CHAIN = 1;
localparam integer OCC_DOMAIN_ENABLE = 0;  // [3:0]
localparam integer OCC_DOMAIN_SLOW = 8;  // [11:8]
localparam integer OCC_SETTLE_PRE = 0;  // [3:0], P - 1
localparam integer OCC_SETTLE_POST = 8;  // [11:8], Q - 1
localparam integer OCC_STATUS_MODE = 0;
localparam integer OCC_STATUS_BUSY = 1;
localparam integer OCC_STATUS_ACK = 2;
localparam integer OCC_STATUS_HELD = 4;  // [7:4]
localparam integer OCC_STATUS_JOIN = 8;  // [11:8]
localparam integer OCC_STATUS_SCAN = 12;  // [15:12]
