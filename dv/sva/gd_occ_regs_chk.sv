// Bound checker of gd_occ_regs: APB responses, refused transfers, settings, sticky errors, records and interrupt.
module gd_occ_regs_chk #(
    parameter integer NDOM = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [      11:0] paddr,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [      15:0] pwdata,        // every field sits in the low half word
    input logic [       1:0] pstrb,
    input logic              pready,
    input logic [      31:0] prdata,
    input logic              pslverr,
    input logic              cfg_stagger,
    input logic              cfg_chain,
    input logic [  NDOM-1:0] cfg_enable,
    input logic [  NDOM-1:0] cfg_slow,
    input logic [4*NDOM-1:0] cfg_cond,
    input logic [       3:0] cfg_pre,
    input logic [       3:0] cfg_post,
    input logic [       7:0] cfg_limit,
    input logic              status_mode,
    input logic              status_busy,
    input logic              status_ack,
    input logic [  NDOM-1:0] status_held,
    input logic [  NDOM-1:0] status_join,
    input logic [  NDOM-1:0] status_scan,
    input logic [  NDOM-1:0] ev_lost,
    input logic              ev_mission,
    input logic              ev_withdrawn,
    input logic              ev_shift,
    input logic              ev_mode,
    input logic              ev_ack,
    input logic [      15:0] ev_latency,
    input logic              ev_start,
    input logic [4*NDOM-1:0] ev_cond,
    input logic              irq,
    input logic [       7:0] err_q,
    input logic [       7:0] irq_en_q,
    input logic [      31:0] captures_q,
    input logic [      15:0] latency_q,
    input logic [4*NDOM-1:0] last_cond_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  // ADDRESS MAP
  logic [11:0] byte_addr;
  logic listed;
  logic read_only;
  logic at_ctrl;
  logic at_domain;
  logic at_cond;
  logic at_settle;
  logic at_limit;
  logic at_err;
  logic at_irq_en;

  always_comb begin
    byte_addr = paddr & 12'hFFC;
    listed = byte_addr <= 12'h030;
    read_only = byte_addr == 12'h000 || byte_addr == 12'h018 || byte_addr == 12'h024 ||
        byte_addr == 12'h028 || byte_addr == 12'h02C || byte_addr == 12'h030;
    at_ctrl = byte_addr == 12'h004;
    at_domain = byte_addr == 12'h008;
    at_cond = byte_addr == 12'h00C;
    at_settle = byte_addr == 12'h010;
    at_limit = byte_addr == 12'h014;
    at_err = byte_addr == 12'h01C;
    at_irq_en = byte_addr == 12'h020;
  end

  // TRANSFERS
  logic access;
  logic read_done;
  logic write_done;
  logic [15:0] lane_mask;

  assign access = psel && penable;
  assign read_done = access && !pwrite && !pslverr;
  assign write_done = access && pwrite && !pslverr;
  assign lane_mask = {{8{pstrb[1]}}, {8{pstrb[0]}}};

  function automatic logic [15:0] merge(input logic [15:0] old_value);
    return (old_value & ~lane_mask) | (pwdata & lane_mask);
  endfunction

  // EXPECTED WORDS
  // Only some bits of the merged half words are compared in the reduced build.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] domain_now;
  logic [15:0] cond_now;
  logic [15:0] domain_next;
  logic [15:0] cond_next;
  logic [15:0] settle_next;
  logic [15:0] limit_next;
  logic [15:0] ctrl_next;
  logic [15:0] irq_en_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] id_word;
  logic [31:0] status_word;
  logic [ 7:0] err_event;
  logic [ 7:0] err_clear;
  logic [ 7:0] err_present;

  always_comb begin
    domain_now = '0;
    domain_now[NDOM-1:0] = cfg_enable;
    domain_now[8+:NDOM] = cfg_slow;
    cond_now = '0;
    cond_now[4*NDOM-1:0] = cfg_cond;

    ctrl_next = merge({14'd0, cfg_chain, cfg_stagger});
    domain_next = merge(domain_now);
    cond_next = merge(cond_now);
    settle_next = merge({4'd0, cfg_post, 4'd0, cfg_pre});
    limit_next = merge({8'd0, cfg_limit});
    irq_en_next = merge({8'd0, irq_en_q});

    id_word = 32'h10 | (32'(NDOM) << 8);
    status_word = '0;
    status_word[0] = status_mode;
    status_word[1] = status_busy;
    status_word[2] = status_ack;
    status_word[4+:NDOM] = status_held;
    status_word[8+:NDOM] = status_join;
    status_word[12+:NDOM] = status_scan;

    err_event = {ev_mode, ev_shift, ev_withdrawn, ev_mission, 4'd0};
    err_event[NDOM-1:0] = ev_lost;
    err_clear = (write_done && at_err) ? pwdata[7:0] & lane_mask[7:0] : 8'd0;
    err_present = 8'hF0;
    err_present[NDOM-1:0] = '1;
  end

  // APB RESPONSE
  a_ready :
  assert property (disable iff (1'b0) pready);

  a_idle_quiet :
  assert property (disable iff (1'b0) !access |-> !pslverr && prdata == 32'd0);

  a_error_reads_zero :
  assert property (disable iff (1'b0) pslverr |-> prdata == 32'd0);

  a_reset_refused :
  assert property (disable iff (1'b0) access && !rst_n |-> pslverr);

  a_unlisted_refused :
  assert property (access && !listed |-> pslverr);

  a_read_only_refused :
  assert property (access && pwrite && read_only |-> pslverr);

  a_listed_served :
  assert property (access && listed && !(pwrite && read_only) |-> !pslverr);

  a_write_reads_zero :
  assert property (access && pwrite |-> prdata == 32'd0);

  // READ DATA
  a_read_id :
  assert property (read_done && byte_addr == 12'h000 |-> prdata == id_word);

  a_read_status :
  assert property (read_done && byte_addr == 12'h018 |-> prdata == status_word);

  a_read_err :
  assert property (read_done && at_err |-> prdata == {24'd0, err_q});

  a_read_irq_status :
  assert property (read_done && byte_addr == 12'h024 |-> prdata == {24'd0, err_q & irq_en_q});

  a_read_captures :
  assert property (read_done && byte_addr == 12'h028 |-> prdata == captures_q);

  a_read_latency :
  assert property (read_done && byte_addr == 12'h02C |-> prdata == {16'd0, latency_q});

  a_read_last_cond :
  assert property (read_done && byte_addr == 12'h030 |-> prdata == 32'(last_cond_q));

  a_read_settings :
  assert property (read_done && (at_ctrl || at_domain || at_cond || at_settle || at_limit ||
                                 at_irq_en) |-> prdata == (at_ctrl ? {30'd0, cfg_chain, cfg_stagger} :
                                                           at_domain ? {16'd0, domain_now} :
                                                           at_cond ? {16'd0, cond_now} :
                                                           at_settle ? {20'd0, cfg_post, 4'd0, cfg_pre} :
                                                           at_limit ? {24'd0, cfg_limit} :
                                                           {24'd0, irq_en_q}));

  // SETTINGS
  a_ctrl_write :
  assert property (write_done && at_ctrl |=> {cfg_chain, cfg_stagger} == $past(ctrl_next[1:0]));

  a_domain_write :
  assert property (write_done && at_domain |=> cfg_enable == $past(
      domain_next[NDOM-1:0]
  ) && cfg_slow == $past(
      domain_next[8+:NDOM]
  ));

  a_cond_write :
  assert property (write_done && at_cond |=> cfg_cond == $past(cond_next[4*NDOM-1:0]));

  a_settle_write :
  assert property (write_done && at_settle |=> cfg_pre == $past(
      settle_next[3:0]
  ) && cfg_post == $past(
      settle_next[11:8]
  ));

  a_limit_write :
  assert property (write_done && at_limit |=> cfg_limit == $past(limit_next[7:0]));

  a_irq_en_write :
  assert property (write_done && at_irq_en |=> irq_en_q == $past(irq_en_next[7:0]));

  a_settings_held :
  assert property (!(write_done && (at_ctrl || at_domain || at_cond || at_settle || at_limit ||
                                    at_irq_en)) |=> $stable(
      {
        cfg_stagger,
        cfg_chain,
        cfg_enable,
        cfg_slow,
        cfg_cond,
        cfg_pre,
        cfg_post,
        cfg_limit,
        irq_en_q
      }
  ));

  // STICKY ERRORS
  a_err_set_by_event :
  assert property ($past(rst_n) |-> (err_q & ~$past(err_q) & ~$past(err_event)) == 8'd0);

  a_err_cleared_by_write :
  assert property ($past(rst_n) |-> ($past(err_q) & ~err_q & ~$past(err_clear)) == 8'd0);

  a_err_update :
  assert property ($past(
      rst_n
  ) |-> err_q == (($past(
      err_q
  ) & ~$past(
      err_clear
  )) | $past(
      err_event
  )));

  a_err_absent_domains :
  assert property (disable iff (1'b0) (err_q & ~err_present) == 8'd0);

  // CAPTURE RECORDS
  a_captures_step :
  assert property ($past(rst_n) |-> captures_q == $past(captures_q) + 32'($past(ev_ack)));

  a_latency_load :
  assert property ($past(
      rst_n
  ) |-> latency_q == ($past(
      ev_ack
  ) ? $past(
      ev_latency
  ) : $past(
      latency_q
  )));

  a_last_cond_load :
  assert property ($past(
      rst_n
  ) |-> last_cond_q == ($past(
      ev_start
  ) ? $past(
      ev_cond
  ) : $past(
      last_cond_q
  )));

  // INTERRUPT
  a_irq_follows :
  assert property ($past(rst_n) |-> irq == $past((err_q & irq_en_q) != 8'd0));

  // RESET
  // A flop sees the reset at the edge that ends the last reset cycle, so the reset values hold
  // through the first cycle after it as well. A reset that is low from time zero has no falling
  // edge, so only a falling reset is checked in its own cycle.
  a_reset_values :
  assert property (disable iff (1'b0) ($past(
      rst_n
  ) && !rst_n) || $past(
      !rst_n
  ) |-> !irq && err_q == 8'd0 && irq_en_q == 8'd0 && captures_q == 32'd0 && latency_q == 16'd0 &&
      last_cond_q == '0 && !cfg_stagger && !cfg_chain && cfg_enable == '1 && cfg_slow == '0 &&
      cfg_cond == {NDOM{4'b0011}} && cfg_pre == 4'd3 && cfg_post == 4'd3 && cfg_limit == 8'd255);

  // COVER POINTS
  c_read_only_write :
  cover property (access && pwrite && read_only);

  c_unlisted :
  cover property (access && !listed);

  c_reset_access :
  cover property (disable iff (1'b0) access && !rst_n);

  c_partial_write :
  cover property (write_done && pstrb == 2'b10);

  c_err_meets_clear :
  cover property ((err_event & err_clear) != 8'd0);

  c_irq :
  cover property ($rose(irq));

  c_record_answer :
  cover property (ev_ack && ev_latency == 16'd1);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind gd_occ_regs gd_occ_regs_chk #(
    .NDOM(NDOM)
) u_gd_occ_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .paddr       (paddr),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .pwdata      (pwdata[15:0]),
    .pstrb       (pstrb[1:0]),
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
    .status_ack  (status_ack),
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
    .irq         (irq),
    .err_q       (err_q),
    .irq_en_q    (irq_en_q),
    .captures_q  (captures_q),
    .latency_q   (latency_q),
    .last_cond_q (last_cond_q)
);
