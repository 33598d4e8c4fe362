// APB4 register file of the on-chip clock controller: settings, live status, sticky errors and capture records.
module gd_occ_regs #(
    parameter integer NDOM = 4
) (
    input wire clk,
    input wire rst_n, // register domain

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

    // SETTINGS
    output wire              cfg_stagger,
    output wire              cfg_chain,
    output wire [  NDOM-1:0] cfg_enable,
    output wire [  NDOM-1:0] cfg_slow,
    output wire [4*NDOM-1:0] cfg_cond,
    output wire [       3:0] cfg_pre,      // P - 1
    output wire [       3:0] cfg_post,     // Q - 1
    output wire [       7:0] cfg_limit,

    // SEQUENCER STATUS
    input wire            status_mode,
    input wire            status_busy,
    input wire            status_ack,
    input wire [NDOM-1:0] status_held,
    input wire [NDOM-1:0] status_join,
    input wire [NDOM-1:0] status_scan,

    // SEQUENCER EVENTS, one cycle after the event
    input wire [  NDOM-1:0] ev_lost,
    input wire              ev_mission,
    input wire              ev_withdrawn,
    input wire              ev_shift,
    input wire              ev_mode,
    input wire              ev_ack,
    input wire [      15:0] ev_latency,
    input wire              ev_start,
    input wire [4*NDOM-1:0] ev_cond,

    output wire irq
);

  `include "gd_occ_params.vh"

  localparam integer DATA_W = 32;
  localparam integer FIELD_W = 16;  // every field sits in the low half word
  localparam integer CTRL_W = 2;
  localparam integer ID_NDOM_LSB = 8;

  // CONSTANTS
  localparam integer ID_SIZES = NDOM << ID_NDOM_LSB;
  localparam [DATA_W-1:0] ID_WORD = ID_SIZES | {24'd0, OCC_VERSION};
  localparam [OCC_COND_W-1:0] COND_RESET = {NDOM{OCC_COND_RESET}};

  // REGISTER INDEX
  localparam integer INDEX_W = OCC_APB_AW - 2;
  localparam [INDEX_W-1:0] INDEX_ID = OCC_ADDR_ID[11:2];
  localparam [INDEX_W-1:0] INDEX_CTRL = OCC_ADDR_CTRL[11:2];
  localparam [INDEX_W-1:0] INDEX_DOMAIN = OCC_ADDR_DOMAIN[11:2];
  localparam [INDEX_W-1:0] INDEX_COND = OCC_ADDR_COND[11:2];
  localparam [INDEX_W-1:0] INDEX_SETTLE = OCC_ADDR_SETTLE[11:2];
  localparam [INDEX_W-1:0] INDEX_LIMIT = OCC_ADDR_LIMIT[11:2];
  localparam [INDEX_W-1:0] INDEX_STATUS = OCC_ADDR_STATUS[11:2];
  localparam [INDEX_W-1:0] INDEX_ERR = OCC_ADDR_ERR[11:2];
  localparam [INDEX_W-1:0] INDEX_IRQ_EN = OCC_ADDR_IRQ_EN[11:2];
  localparam [INDEX_W-1:0] INDEX_IRQ_STATUS = OCC_ADDR_IRQ_STATUS[11:2];
  localparam [INDEX_W-1:0] INDEX_CAPTURES = OCC_ADDR_CAPTURES[11:2];
  localparam [INDEX_W-1:0] INDEX_LATENCY = OCC_ADDR_LATENCY[11:2];
  localparam [INDEX_W-1:0] INDEX_LAST_COND = OCC_ADDR_LAST_COND[11:2];

  // STATE
  reg  [      CTRL_W-1:0] ctrl_q;
  reg  [        NDOM-1:0] enable_q;
  reg  [        NDOM-1:0] slow_q;
  reg  [  OCC_COND_W-1:0] cond_q;
  reg  [OCC_SETTLE_W-1:0] pre_q;
  reg  [OCC_SETTLE_W-1:0] post_q;
  reg  [ OCC_LIMIT_W-1:0] limit_q;
  reg  [   OCC_ERR_W-1:0] err_q;
  reg  [   OCC_ERR_W-1:0] irq_en_q;
  reg  [   OCC_CNT_W-1:0] captures_q;
  reg  [   OCC_LAT_W-1:0] latency_q;
  reg  [  OCC_COND_W-1:0] last_cond_q;
  reg                     irq_q;

  // APB DECODE
  wire                    apb_access;
  wire                    apb_read;
  wire                    apb_write;
  wire [     INDEX_W-1:0] apb_index;
  wire [     FIELD_W-1:0] apb_wmask;
  reg                     apb_mapped;
  reg                     apb_read_only;

  assign apb_access = psel && penable;
  assign apb_read   = apb_access && !pwrite;
  assign apb_write  = apb_access && pwrite;
  assign apb_index  = paddr[11:2];
  assign apb_wmask  = {{8{pstrb[1]}}, {8{pstrb[0]}}};

  always @(*) begin
    apb_mapped    = 1'b0;
    apb_read_only = 1'b0;
    case (apb_index)
      INDEX_CTRL, INDEX_DOMAIN, INDEX_COND, INDEX_SETTLE, INDEX_LIMIT, INDEX_ERR, INDEX_IRQ_EN: begin
        apb_mapped = 1'b1;
      end
      INDEX_ID, INDEX_STATUS, INDEX_IRQ_STATUS, INDEX_CAPTURES, INDEX_LATENCY, INDEX_LAST_COND: begin
        apb_mapped    = 1'b1;
        apb_read_only = 1'b1;
      end
      default: begin
        apb_mapped    = 1'b0;
        apb_read_only = 1'b0;
      end
    endcase
  end

  // ERROR RESPONSE
  wire apb_error;

  assign apb_error = !apb_mapped || (apb_write && apb_read_only) || !rst_n;

  // ACCEPTED WRITES
  wire apb_write_ok;
  wire write_ctrl;
  wire write_domain;
  wire write_cond;
  wire write_settle;
  wire write_limit;
  wire write_err;
  wire write_irq_en;

  assign apb_write_ok = apb_write && !apb_error;
  assign write_ctrl = apb_write_ok && (apb_index == INDEX_CTRL);
  assign write_domain = apb_write_ok && (apb_index == INDEX_DOMAIN);
  assign write_cond = apb_write_ok && (apb_index == INDEX_COND);
  assign write_settle = apb_write_ok && (apb_index == INDEX_SETTLE);
  assign write_limit = apb_write_ok && (apb_index == INDEX_LIMIT);
  assign write_err = apb_write_ok && (apb_index == INDEX_ERR);
  assign write_irq_en = apb_write_ok && (apb_index == INDEX_IRQ_EN);

  // WRITE DATA
  wire [      CTRL_W-1:0] wr_ctrl;
  wire [        NDOM-1:0] wr_enable;
  wire [        NDOM-1:0] wr_slow;
  wire [  OCC_COND_W-1:0] wr_cond;
  wire [OCC_SETTLE_W-1:0] wr_pre;
  wire [OCC_SETTLE_W-1:0] wr_post;
  wire [ OCC_LIMIT_W-1:0] wr_limit;
  wire [   OCC_ERR_W-1:0] wr_irq_en;

  assign wr_ctrl = (ctrl_q & ~apb_wmask[CTRL_W-1:0]) | (pwdata[CTRL_W-1:0] & apb_wmask[CTRL_W-1:0]);
  assign wr_enable = (enable_q & ~apb_wmask[OCC_DOMAIN_ENABLE+:NDOM]) |
      (pwdata[OCC_DOMAIN_ENABLE+:NDOM] & apb_wmask[OCC_DOMAIN_ENABLE+:NDOM]);
  assign wr_slow = (slow_q & ~apb_wmask[OCC_DOMAIN_SLOW+:NDOM]) |
      (pwdata[OCC_DOMAIN_SLOW+:NDOM] & apb_wmask[OCC_DOMAIN_SLOW+:NDOM]);
  assign wr_cond = (cond_q & ~apb_wmask[OCC_COND_W-1:0]) |
      (pwdata[OCC_COND_W-1:0] & apb_wmask[OCC_COND_W-1:0]);
  assign wr_pre = (pre_q & ~apb_wmask[OCC_SETTLE_PRE+:OCC_SETTLE_W]) |
      (pwdata[OCC_SETTLE_PRE+:OCC_SETTLE_W] & apb_wmask[OCC_SETTLE_PRE+:OCC_SETTLE_W]);
  assign wr_post = (post_q & ~apb_wmask[OCC_SETTLE_POST+:OCC_SETTLE_W]) |
      (pwdata[OCC_SETTLE_POST+:OCC_SETTLE_W] & apb_wmask[OCC_SETTLE_POST+:OCC_SETTLE_W]);
  assign wr_limit = (limit_q & ~apb_wmask[OCC_LIMIT_W-1:0]) |
      (pwdata[OCC_LIMIT_W-1:0] & apb_wmask[OCC_LIMIT_W-1:0]);
  assign wr_irq_en = (irq_en_q & ~apb_wmask[OCC_ERR_W-1:0]) |
      (pwdata[OCC_ERR_W-1:0] & apb_wmask[OCC_ERR_W-1:0]);

  // SETTINGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q   <= {CTRL_W{1'b0}};
      enable_q <= {NDOM{1'b1}};
      slow_q   <= {NDOM{1'b0}};
      cond_q   <= COND_RESET;
      pre_q    <= OCC_SETTLE_RESET;
      post_q   <= OCC_SETTLE_RESET;
      limit_q  <= OCC_LIMIT_RESET;
      irq_en_q <= {OCC_ERR_W{1'b0}};
    end else begin
      if (write_ctrl) begin
        ctrl_q <= wr_ctrl;
      end
      if (write_domain) begin
        enable_q <= wr_enable;
        slow_q   <= wr_slow;
      end
      if (write_cond) begin
        cond_q <= wr_cond;
      end
      if (write_settle) begin
        pre_q  <= wr_pre;
        post_q <= wr_post;
      end
      if (write_limit) begin
        limit_q <= wr_limit;
      end
      if (write_irq_en) begin
        irq_en_q <= wr_irq_en;
      end
    end
  end

  // STICKY ERRORS
  // An event wins over a clear of the same bit. The clock-lost bits of absent domains have no event.
  reg  [OCC_ERR_W-1:0] err_event;
  wire [OCC_ERR_W-1:0] err_clear;

  always @(*) begin
    err_event                     = {OCC_ERR_W{1'b0}};
    err_event[OCC_ERR_LOST+:NDOM] = ev_lost;
    err_event[OCC_ERR_MISSION]    = ev_mission;
    err_event[OCC_ERR_WITHDRAWN]  = ev_withdrawn;
    err_event[OCC_ERR_SHIFT]      = ev_shift;
    err_event[OCC_ERR_MODE]       = ev_mode;
  end

  assign err_clear = write_err ? pwdata[OCC_ERR_W-1:0] & apb_wmask[OCC_ERR_W-1:0] :
      {OCC_ERR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= {OCC_ERR_W{1'b0}};
    end else begin
      err_q <= (err_q & ~err_clear) | err_event;
    end
  end

  // CAPTURE RECORDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captures_q  <= {OCC_CNT_W{1'b0}};
      latency_q   <= {OCC_LAT_W{1'b0}};
      last_cond_q <= {OCC_COND_W{1'b0}};
    end else begin
      if (ev_ack) begin
        captures_q <= captures_q + 1'b1;
        latency_q  <= ev_latency;
      end
      if (ev_start) begin
        last_cond_q <= ev_cond;
      end
    end
  end

  // INTERRUPT
  wire [OCC_ERR_W-1:0] irq_status;

  assign irq_status = err_q & irq_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_status != {OCC_ERR_W{1'b0}};
    end
  end

  // READ VIEWS
  reg [DATA_W-1:0] ctrl_word;
  reg [DATA_W-1:0] domain_word;
  reg [DATA_W-1:0] cond_word;
  reg [DATA_W-1:0] settle_word;
  reg [DATA_W-1:0] status_word;

  always @(*) begin
    ctrl_word                                  = {DATA_W{1'b0}};
    ctrl_word[OCC_CTRL_STAGGER]                = ctrl_q[OCC_CTRL_STAGGER];
    ctrl_word[OCC_CTRL_CHAIN]                  = ctrl_q[OCC_CTRL_CHAIN];

    domain_word                                = {DATA_W{1'b0}};
    domain_word[OCC_DOMAIN_ENABLE+:NDOM]       = enable_q;
    domain_word[OCC_DOMAIN_SLOW+:NDOM]         = slow_q;

    cond_word                                  = {DATA_W{1'b0}};
    cond_word[OCC_COND_W-1:0]                  = cond_q;

    settle_word                                = {DATA_W{1'b0}};
    settle_word[OCC_SETTLE_PRE+:OCC_SETTLE_W]  = pre_q;
    settle_word[OCC_SETTLE_POST+:OCC_SETTLE_W] = post_q;

    status_word                                = {DATA_W{1'b0}};
    status_word[OCC_STATUS_MODE]               = status_mode;
    status_word[OCC_STATUS_BUSY]               = status_busy;
    status_word[OCC_STATUS_ACK]                = status_ack;
    status_word[OCC_STATUS_HELD+:NDOM]         = status_held;
    status_word[OCC_STATUS_JOIN+:NDOM]         = status_join;
    status_word[OCC_STATUS_SCAN+:NDOM]         = status_scan;
  end

  // READ MUX
  reg [DATA_W-1:0] read_word;

  always @(*) begin
    read_word = {DATA_W{1'b0}};
    case (apb_index)
      INDEX_ID: read_word = ID_WORD;
      INDEX_CTRL: read_word = ctrl_word;
      INDEX_DOMAIN: read_word = domain_word;
      INDEX_COND: read_word = cond_word;
      INDEX_SETTLE: read_word = settle_word;
      INDEX_LIMIT: read_word[OCC_LIMIT_W-1:0] = limit_q;
      INDEX_STATUS: read_word = status_word;
      INDEX_ERR: read_word[OCC_ERR_W-1:0] = err_q;
      INDEX_IRQ_EN: read_word[OCC_ERR_W-1:0] = irq_en_q;
      INDEX_IRQ_STATUS: read_word[OCC_ERR_W-1:0] = irq_status;
      INDEX_CAPTURES: read_word = captures_q;
      INDEX_LATENCY: read_word[OCC_LAT_W-1:0] = latency_q;
      INDEX_LAST_COND: read_word[OCC_COND_W-1:0] = last_cond_q;
      default: read_word = {DATA_W{1'b0}};
    endcase
  end

  // APB RESPONSE
  assign pready = 1'b1;
  assign pslverr = apb_access && apb_error;
  assign prdata = (apb_read && !apb_error) ? read_word : {DATA_W{1'b0}};

  // SETTINGS OUTPUTS
  assign cfg_stagger = ctrl_q[OCC_CTRL_STAGGER];
  assign cfg_chain = ctrl_q[OCC_CTRL_CHAIN];
  assign cfg_enable = enable_q;
  assign cfg_slow = slow_q;
  assign cfg_cond = cond_q;
  assign cfg_pre = pre_q;
  assign cfg_post = post_q;
  assign cfg_limit = limit_q;

  assign irq = irq_q;

endmodule
