// On-chip clock controller top: registers, capture sequencer, condition chain and one clock path per domain.
module gd_occ #(
    parameter integer NDOM = 4
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,
    input wire test_mode,

    // DOMAIN CLOCKS
    input  wire [NDOM-1:0] dom_clk_in,
    output wire [NDOM-1:0] dom_clk_out,
    output wire [NDOM-1:0] dom_scan_en,

    // SCAN AND CAPTURE HANDSHAKE
    input  wire chain_shift_en,
    input  wire occ_capture_req,
    output wire occ_capture_ack,
    input  wire occ_cond_si,
    output wire occ_cond_so,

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

    output wire irq
);

  `include "gd_occ_params.vh"

  // RESETS
  wire ctl_rst_early_n;
  wire ctl_rst_n;
  wire reg_rst_n;

  gd_rst_sync u_ctl_rst (
      .clk        (clk),
      .rst_in_n   (rst_n),
      .rst_early_n(ctl_rst_early_n),
      .rst_out_n  (ctl_rst_n)
  );

  gd_rst_sync u_reg_rst (
      .clk        (clk),
      .rst_in_n   (presetn),
      .rst_early_n(),
      .rst_out_n  (reg_rst_n)
  );

  // SETTINGS
  wire                    cfg_stagger;
  wire                    cfg_chain;
  wire [        NDOM-1:0] cfg_enable;
  wire [        NDOM-1:0] cfg_slow;
  wire [  OCC_COND_W-1:0] cfg_cond;
  wire [OCC_SETTLE_W-1:0] cfg_pre;
  wire [OCC_SETTLE_W-1:0] cfg_post;
  wire [ OCC_LIMIT_W-1:0] cfg_limit;

  // STATUS AND EVENTS
  wire                    status_mode;
  wire                    status_busy;
  wire [        NDOM-1:0] status_held;
  wire [        NDOM-1:0] status_join;
  wire [        NDOM-1:0] status_scan;
  wire [        NDOM-1:0] ev_lost;
  wire                    ev_mission;
  wire                    ev_withdrawn;
  wire                    ev_shift;
  wire                    ev_mode;
  wire                    ev_ack;
  wire [   OCC_LAT_W-1:0] ev_latency;
  wire                    ev_start;
  wire [  OCC_COND_W-1:0] ev_cond;

  // CONDITION BITS
  wire                    cond_shift;
  wire [  OCC_COND_W-1:0] cond_bits;
  wire [  OCC_COND_W-1:0] cap_cond;

  // DOMAIN HANDSHAKES AND GATES
  wire [        NDOM-1:0] fire;
  wire [        NDOM-1:0] done;
  wire [        NDOM-1:0] closed;
  wire [        NDOM-1:0] fast_en;
  wire [        NDOM-1:0] slow_en;

  gd_occ_regs #(
      .NDOM(NDOM)
  ) u_regs (
      .clk         (clk),
      .rst_n       (reg_rst_n),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .pready      (pready),
      .prdata      (prdata),
      .pslverr     (pslverr),
      .cfg_stagger (cfg_stagger),
      .cfg_chain   (cfg_chain),
      .cfg_enable  (cfg_enable),
      .cfg_slow    (cfg_slow),
      .cfg_cond    (cfg_cond),
      .cfg_pre     (cfg_pre),
      .cfg_post    (cfg_post),
      .cfg_limit   (cfg_limit),
      .status_mode (status_mode),
      .status_busy (status_busy),
      .status_ack  (occ_capture_ack),
      .status_held (status_held),
      .status_join (status_join),
      .status_scan (status_scan),
      .ev_lost     (ev_lost),
      .ev_mission  (ev_mission),
      .ev_withdrawn(ev_withdrawn),
      .ev_shift    (ev_shift),
      .ev_mode     (ev_mode),
      .ev_ack      (ev_ack),
      .ev_latency  (ev_latency),
      .ev_start    (ev_start),
      .ev_cond     (ev_cond),
      .irq         (irq)
  );

  gd_occ_cond #(
      .NDOM(NDOM)
  ) u_cond (
      .clk      (clk),
      .rst_n    (ctl_rst_n),
      .shift    (cond_shift),
      .cond_si  (occ_cond_si),
      .cond_so  (occ_cond_so),
      .cfg_chain(cfg_chain),
      .cfg_cond (cfg_cond),
      .cond_bits(cond_bits)
  );

  gd_occ_seq #(
      .NDOM(NDOM)
  ) u_seq (
      .clk            (clk),
      .rst_n          (ctl_rst_n),
      .rst_early_n    (ctl_rst_early_n),
      .test_mode      (test_mode),
      .occ_capture_req(occ_capture_req),
      .occ_capture_ack(occ_capture_ack),
      .chain_shift_en (chain_shift_en),
      .cond_shift     (cond_shift),
      .cond_bits      (cond_bits),
      .cfg_stagger    (cfg_stagger),
      .cfg_enable     (cfg_enable),
      .cfg_slow       (cfg_slow),
      .cfg_pre        (cfg_pre),
      .cfg_post       (cfg_post),
      .cfg_limit      (cfg_limit),
      .fire           (fire),
      .done           (done),
      .closed         (closed),
      .cap_cond       (cap_cond),
      .slow_en        (slow_en),
      .dom_scan_en    (dom_scan_en),
      .status_mode    (status_mode),
      .status_busy    (status_busy),
      .status_held    (status_held),
      .status_join    (status_join),
      .status_scan    (status_scan),
      .ev_lost        (ev_lost),
      .ev_mission     (ev_mission),
      .ev_withdrawn   (ev_withdrawn),
      .ev_shift       (ev_shift),
      .ev_mode        (ev_mode),
      .ev_ack         (ev_ack),
      .ev_latency     (ev_latency),
      .ev_start       (ev_start),
      .ev_cond        (ev_cond)
  );

  // ONE PULSE GENERATOR AND CLOCK PATH PER DOMAIN
  genvar d;
  generate
    for (d = 0; d < NDOM; d = d + 1) begin : g_dom
      gd_occ_pulse u_pulse (
          .dom_clk(dom_clk_in[d]),
          .rst_n  (rst_n),
          .fire   (fire[d]),
          .cond   (cap_cond[d*OCC_SLOTS+:OCC_SLOTS]),
          .fast_en(fast_en[d]),
          .done   (done[d]),
          .closed (closed[d])
      );

      gd_occ_clkout u_clkout (
          .dom_clk_in (dom_clk_in[d]),
          .clk        (clk),
          .test_mode  (test_mode),
          .fast_en    (fast_en[d]),
          .slow_en    (slow_en[d]),
          .dom_clk_out(dom_clk_out[d])
      );
    end
  endgenerate

endmodule
