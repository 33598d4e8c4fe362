module gd_occ_sys_tb #(
    parameter integer M = 9
);

  localparam integer NCH = (1 << M) - 1;
  localparam integer OUTW = 2 * M;
  localparam integer SCAN_W = ((NCH + 3) / 4) * 4;
  localparam integer TRACE_MAX = 1 << 16;
  localparam integer SHIFT_MAX = 1 << 14;
  localparam integer RECORD_MAX = 1 << 12;
  localparam integer MODES_MAX = 64;
  localparam integer LB_SHIFT_MAX = 1 << 15;
  localparam integer LB_REQUEST_MAX = 1 << 12;
  localparam integer REPORT_LIMIT = 8;
  localparam integer NDOM = 4;

  `include "gd_lb_params.vh"
  `include "gd_occ_params.vh"

  // CODEC REGISTER MAP
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_MODE0 = 12'h008;
  localparam logic [11:0] REG_MODE1 = 12'h00C;
  localparam logic [11:0] REG_MODE2 = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_ERR = 12'h018;
  localparam logic [11:0] REG_IRQ_EN = 12'h01C;
  localparam logic [11:0] REG_LOG_STATUS = 12'h020;
  localparam logic [11:0] REG_LOG_HEAD0 = 12'h024;
  localparam logic [11:0] REG_LOG_HEAD1 = 12'h028;
  localparam logic [11:0] REG_OVERFLOW = 12'h034;

  localparam logic [31:0] IRQ_ALL = 32'h0000_037F;
  localparam logic [31:0] HEAD0_MASK = 32'hE00F_FFFF;
  localparam logic [31:0] HEAD1_MASK = 32'h7FFF_FFFF;

  typedef logic [NCH-1:0] word_t;

  // CLOCK AND RESETS
  logic clk;
  logic rst_n;  // codec
  logic presetn;  // codec
  logic lb_rst_n;
  logic lb_presetn;
  logic occ_rst_n;
  logic occ_presetn;
  bit   owners_checked;  // from the first clock after the power-up reset
  bit   powered;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    presetn = 1'b0;
    lb_rst_n = 1'b0;
    lb_presetn = 1'b0;
    occ_rst_n = 1'b0;
    occ_presetn = 1'b0;
    owners_checked = 1'b0;
    powered = 1'b0;
  end

  always #1.39 clk = ~clk;

  // DOMAIN CLOCKS
  // Periods are drawn per seed in ps from +period_low to +period_high, and
  // +period_pin gives every domain that period. Each clock starts at a random
  // phase, so the domains drift against clk and against each other. A held
  // clock stays high until it is released.
  logic [NDOM-1:0] dom_clk_in;
  int period_ps[NDOM];
  logic [NDOM-1:0] clock_held;

  initial clock_held = '0;

  genvar g;
  generate
    for (g = 0; g < NDOM; g = g + 1) begin : g_clock
      initial begin
        int low;
        int high;
        int pin;
        int offset;
        if (!$value$plusargs("period_low=%d", low)) low = 1000;
        if (!$value$plusargs("period_high=%d", high)) high = 10000;
        if (!$value$plusargs("period_pin=%d", pin)) pin = 0;
        period_ps[g] = pin != 0 ? pin : low + int'($urandom % (high - low + 1));
        offset = int'($urandom % period_ps[g]);
        dom_clk_in[g] = 1'b0;
        #(offset * 1ps);
        forever begin
          dom_clk_in[g] = 1'b1;
          #((period_ps[g] / 2) * 1ps);
          if (clock_held[g]) wait (!clock_held[g]);
          dom_clk_in[g] = 1'b0;
          #((period_ps[g] - period_ps[g] / 2) * 1ps);
        end
      end
    end
  endgenerate

  // CODEC PINS
  logic            tst_en;
  logic [    15:0] tst_in;
  logic            tst_ready;
  logic [OUTW-1:0] tst_out;
  logic            tst_out_valid;
  logic [ NCH-1:0] codec_scan_in;
  logic [ NCH-1:0] codec_scan_out;
  logic            codec_shift_en;
  logic            codec_capture_req;
  logic            codec_capture_ack;
  logic [    11:0] paddr;
  logic            psel;
  logic            penable;
  logic            pwrite;
  logic [    31:0] pwdata;
  logic [     3:0] pstrb;
  logic [     2:0] pprot;
  logic            pready;
  logic [    31:0] prdata;
  logic            pslverr;
  logic            irq;

  // CONTROLLER PINS
  logic [ NCH-1:0] lb_scan_in;
  logic [ NCH-1:0] lb_scan_out;
  logic            lb_shift_en;
  logic            lb_chain_sel;
  logic            lb_req_sel;
  logic            lb_capture_req;
  logic            lb_capture_ack;
  logic [    11:0] lb_paddr;
  logic            lb_psel;
  logic            lb_penable;
  logic            lb_pwrite;
  logic [    31:0] lb_pwdata;
  logic [     3:0] lb_pstrb;
  logic [     2:0] lb_pprot;
  logic            lb_pready;
  logic [    31:0] lb_prdata;
  logic            lb_pslverr;
  logic            lb_irq;

  // CHAINS AND CLOCK CONTROLLER
  logic [ NCH-1:0] scan_in;
  logic [ NCH-1:0] scan_out;
  logic            chain_shift_en;
  logic            occ_capture_req;
  logic            occ_capture_ack;
  logic [NDOM-1:0] dom_clk_out;
  logic [NDOM-1:0] dom_scan_en;
  logic            occ_cond_si;
  logic            occ_cond_so;
  logic [    11:0] occ_paddr;
  logic            occ_psel;
  logic            occ_penable;
  logic            occ_pwrite;
  logic [    31:0] occ_pwdata;
  logic [     3:0] occ_pstrb;
  logic [     2:0] occ_pprot;
  logic            occ_pready;
  logic [    31:0] occ_prdata;
  logic            occ_pslverr;
  logic            occ_irq;
  int              cond_chain;  // codec chain with the condition chain at its head, -1 for none

  initial if (!$value$plusargs("cond_chain=%d", cond_chain)) cond_chain = -1;

  assign occ_cond_si = cond_chain >= 0 ? scan_in[cond_chain] : 1'b0;

  gd_codec #(
      .M(M)
  ) u_codec (
      .clk            (clk),
      .rst_n          (rst_n),
      .presetn        (presetn),
      .tst_en         (tst_en),
      .tst_in         (tst_in),
      .tst_ready      (tst_ready),
      .tst_out        (tst_out),
      .tst_out_valid  (tst_out_valid),
      .scan_in        (codec_scan_in),
      .scan_out       (codec_scan_out),
      .chain_shift_en (codec_shift_en),
      .occ_capture_req(codec_capture_req),
      .occ_capture_ack(codec_capture_ack),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .irq            (irq)
  );

  gd_lbist #(
      .M(M)
  ) u_lbist (
      .clk           (clk),
      .rst_n         (lb_rst_n),
      .presetn       (lb_presetn),
      .lb_scan_in    (lb_scan_in),
      .lb_shift_en   (lb_shift_en),
      .lb_scan_out   (lb_scan_out),
      .lb_chain_sel  (lb_chain_sel),
      .lb_req_sel    (lb_req_sel),
      .lb_capture_req(lb_capture_req),
      .lb_capture_ack(lb_capture_ack),
      .paddr         (lb_paddr),
      .psel          (lb_psel),
      .penable       (lb_penable),
      .pwrite        (lb_pwrite),
      .pwdata        (lb_pwdata),
      .pstrb         (lb_pstrb),
      .pprot         (lb_pprot),
      .pready        (lb_pready),
      .prdata        (lb_prdata),
      .pslverr       (lb_pslverr),
      .irq           (lb_irq)
  );

  gd_chain_mux #(
      .M(M)
  ) u_mux (
      .lb_chain_sel     (lb_chain_sel),
      .lb_req_sel       (lb_req_sel),
      .codec_scan_in    (codec_scan_in),
      .codec_shift_en   (codec_shift_en),
      .codec_capture_req(codec_capture_req),
      .lb_scan_in       (lb_scan_in),
      .lb_shift_en      (lb_shift_en),
      .lb_capture_req   (lb_capture_req),
      .chain_scan_in    (scan_in),
      .chain_shift_en   (chain_shift_en),
      .occ_capture_req  (occ_capture_req),
      .chain_scan_out   (scan_out),
      .codec_scan_out   (codec_scan_out),
      .lb_scan_out      (lb_scan_out),
      .occ_capture_ack  (occ_capture_ack),
      .codec_capture_ack(codec_capture_ack),
      .lb_capture_ack   (lb_capture_ack)
  );

  gd_chain_mux_chk #(
      .M(M)
  ) u_mux_chk (
      .clk              (clk),
      .rst_n            (owners_checked),
      .lb_chain_sel     (lb_chain_sel),
      .lb_req_sel       (lb_req_sel),
      .codec_scan_in    (codec_scan_in),
      .codec_shift_en   (codec_shift_en),
      .codec_capture_req(codec_capture_req),
      .lb_scan_in       (lb_scan_in),
      .lb_shift_en      (lb_shift_en),
      .lb_capture_req   (lb_capture_req),
      .chain_scan_in    (scan_in),
      .chain_shift_en   (chain_shift_en),
      .occ_capture_req  (occ_capture_req),
      .chain_scan_out   (scan_out),
      .codec_scan_out   (codec_scan_out),
      .lb_scan_out      (lb_scan_out),
      .occ_capture_ack  (occ_capture_ack),
      .codec_capture_ack(codec_capture_ack),
      .lb_capture_ack   (lb_capture_ack)
  );

  gd_tb_tester #(
      .M(M)
  ) u_tester (
      .clk          (clk),
      .tst_en       (tst_en),
      .tst_in       (tst_in),
      .tst_ready    (tst_ready),
      .tst_out      (tst_out),
      .tst_out_valid(tst_out_valid)
  );

  gd_occ_sys_chains #(
      .M   (M),
      .NDOM(NDOM)
  ) u_chains (
      .clk            (clk),
      .dom_clk        (dom_clk_out),
      .dom_scan_en    (dom_scan_en),
      .scan_in        (scan_in),
      .occ_cond_so    (occ_cond_so),
      .occ_capture_ack(occ_capture_ack),
      .scan_out       (scan_out)
  );

  gd_occ #(
      .NDOM(NDOM)
  ) u_occ (
      .clk            (clk),
      .rst_n          (occ_rst_n),
      .presetn        (occ_presetn),
      .test_mode      (1'b1),
      .dom_clk_in     (dom_clk_in),
      .dom_clk_out    (dom_clk_out),
      .dom_scan_en    (dom_scan_en),
      .chain_shift_en (chain_shift_en),
      .occ_capture_req(occ_capture_req),
      .occ_capture_ack(occ_capture_ack),
      .occ_cond_si    (occ_cond_si),
      .occ_cond_so    (occ_cond_so),
      .paddr          (occ_paddr),
      .psel           (occ_psel),
      .penable        (occ_penable),
      .pwrite         (occ_pwrite),
      .pwdata         (occ_pwdata),
      .pstrb          (occ_pstrb),
      .pprot          (occ_pprot),
      .pready         (occ_pready),
      .prdata         (occ_prdata),
      .pslverr        (occ_pslverr),
      .irq            (occ_irq)
  );

  gd_tb_apb u_apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  gd_tb_apb u_lb_apb (
      .clk    (clk),
      .paddr  (lb_paddr),
      .psel   (lb_psel),
      .penable(lb_penable),
      .pwrite (lb_pwrite),
      .pwdata (lb_pwdata),
      .pstrb  (lb_pstrb),
      .pprot  (lb_pprot),
      .pready (lb_pready),
      .prdata (lb_prdata),
      .pslverr(lb_pslverr)
  );

  gd_tb_apb u_occ_apb (
      .clk    (clk),
      .paddr  (occ_paddr),
      .psel   (occ_psel),
      .penable(occ_penable),
      .pwrite (occ_pwrite),
      .pwdata (occ_pwdata),
      .pstrb  (occ_pstrb),
      .pprot  (occ_pprot),
      .pready (occ_pready),
      .prdata (occ_prdata),
      .pslverr(occ_pslverr)
  );

  // RESULT REPORTING
  string test_name;
  string stage;
  int errors;
  longint clock_count;
  longint stage_start;
  longint watchdog;

  initial begin
    errors = 0;
    clock_count = 0;
    stage_start = 0;
    watchdog = 2_000_000;
    stage = "setup";
  end

  function automatic void mismatch(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) $display("FAIL %s: %s: %s", test_name, stage, text);
  endfunction

  function automatic void check_value(input string what, input logic [63:0] expected,
                                      input logic [63:0] seen);
    if (seen !== expected)
      mismatch($sformatf("%s expected 0x%0h seen 0x%0h", what, expected, seen));
  endfunction

  task automatic finish_test();
    stage = "end";
    if (u_chains.violations != 0)
      mismatch($sformatf("%0d chain model violations", u_chains.violations));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d mismatches in total", test_name, errors);
    $finish;
  endtask

  function automatic void begin_stage(input string name);
    stage = name;
    stage_start = clock_count;
    watchdog = 2_000_000;
  endfunction

  function automatic void end_stage();
    $display("%s: %s ends after %0d clocks, %0d mismatches so far", test_name, stage,
             clock_count - stage_start, errors);
  endfunction

  // The codec flow sets the watchdog as a clock count from its own start.
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count - stage_start == watchdog) begin
      mismatch($sformatf("watchdog expired after %0d clocks", watchdog));
      finish_test();
    end
  end

  // OWNERSHIP
  // The chains and the clock controller must see exactly the selected owner,
  // and the idle owner must keep its shift enable and request low.
  logic [1:0] ack_history;  // occ_capture_ack one and two clocks back
  bit released;  // the controller's release is pending
  bit lb_previous_request;

  initial begin
    ack_history = '0;
    released = 1'b0;
    lb_previous_request = 1'b0;
  end

  always @(negedge clk) begin
    bit held;
    if (owners_checked) begin
      if (lb_chain_sel !== 1'b0 && lb_chain_sel !== 1'b1)
        mismatch($sformatf("lb_chain_sel is %b", lb_chain_sel));
      if (lb_req_sel !== 1'b0 && lb_req_sel !== 1'b1)
        mismatch($sformatf("lb_req_sel is %b", lb_req_sel));
      if (chain_shift_en !== (lb_chain_sel ? lb_shift_en : codec_shift_en))
        mismatch($sformatf("chain_shift_en %b with lb_chain_sel %b", chain_shift_en, lb_chain_sel));
      if (scan_in !== (lb_chain_sel ? lb_scan_in : codec_scan_in))
        mismatch($sformatf("chain heads differ from the owner with lb_chain_sel %b", lb_chain_sel));
      if (occ_capture_req !== (lb_req_sel ? lb_capture_req : codec_capture_req))
        mismatch($sformatf("occ_capture_req %b with lb_req_sel %b", occ_capture_req, lb_req_sel));
      if (codec_scan_out !== scan_out || lb_scan_out !== scan_out)
        mismatch("chain tails differ at the codec or the controller");
      if (codec_capture_ack !== occ_capture_ack || lb_capture_ack !== occ_capture_ack)
        mismatch("acknowledge differs at the codec or the controller");
      if (lb_chain_sel === 1'b1 && codec_shift_en !== 1'b0)
        mismatch("codec shifts while the controller owns the chains");
      if (lb_req_sel === 1'b1 && codec_capture_req !== 1'b0)
        mismatch("codec requests a capture while the controller owns the request");
      if (lb_chain_sel === 1'b0 && lb_shift_en !== 1'b0)
        mismatch($sformatf("lb_shift_en %b while lb_chain_sel is low", lb_shift_en));

      // The release ends with the first cycle whose synchronized acknowledge,
      // the acknowledge of two clocks back, is low, and lb_req_sel falls after it.
      if (lb_capture_req === 1'b0 && lb_previous_request) released = 1'b1;
      held = lb_chain_sel === 1'b1 || lb_capture_req === 1'b1 || released;
      if (lb_req_sel !== held)
        mismatch($sformatf("clock %0d lb_req_sel is %b, expected %b (lb_chain_sel %b, lb_capture_req %b, release pending %b)",
                           clock_count, lb_req_sel, held, lb_chain_sel, lb_capture_req, released));
      if (released && !ack_history[1]) released = 1'b0;
    end
    lb_previous_request = lb_capture_req === 1'b1;
    ack_history = {ack_history[0], occ_capture_ack === 1'b1};
  end

  // RESETS AND REGISTER ACCESS
  initial $assertoff;

  // Every reset pin is low together at power-up. The clock controller's
  // reset must cover four cycles of the slowest domain clock, so it is held
  // for 20 clocks.
  task automatic power_up();
    @(posedge clk);
    rst_n       <= 1'b0;
    presetn     <= 1'b0;
    lb_rst_n    <= 1'b0;
    lb_presetn  <= 1'b0;
    occ_rst_n   <= 1'b0;
    occ_presetn <= 1'b0;
    repeat (12) @(posedge clk);
    $asserton;
    repeat (8) @(posedge clk);
    rst_n       <= 1'b1;
    presetn     <= 1'b1;
    lb_rst_n    <= 1'b1;
    lb_presetn  <= 1'b1;
    occ_rst_n   <= 1'b1;
    occ_presetn <= 1'b1;
    powered = 1'b1;
    repeat (LB_RST_STAGES + 1) @(posedge clk);
    owners_checked = 1'b1;
    u_chains.checking = 1'b1;
    occ_join();
  endtask

  // Later codec runs start from the state the controller left, so only the
  // codec's counters, log and sticky errors are cleared.
  task automatic reset_all();
    if (!powered) power_up();
    reg_write(REG_CTRL, 32'h7);
    reg_write(REG_ERR, 32'h7F);
    u_chains.pattern = 0;
    repeat (16) @(posedge clk);
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    bit error;
    u_apb.write(address, data, error);
    if (error) mismatch($sformatf("write 0x%08h to 0x%03h completed with PSLVERR", data, address));
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    u_apb.read(address, data, error);
    if (error) mismatch($sformatf("read of 0x%03h completed with PSLVERR", address));
  endtask

  task automatic write_modes(input logic [95:0] modes);
    reg_write(REG_MODE0, modes[31:0]);
    reg_write(REG_MODE1, modes[63:32]);
    reg_write(REG_MODE2, modes[95:64]);
  endtask

  task automatic lb_write(input logic [11:0] address, input logic [31:0] data);
    bit error;
    u_lb_apb.write(address, data, error);
    if (error)
      mismatch($sformatf("controller write 0x%08h to 0x%03h completed with PSLVERR", data, address));
  endtask

  task automatic lb_read(input logic [11:0] address, output logic [31:0] data);
    bit error;
    u_lb_apb.read(address, data, error);
    if (error) mismatch($sformatf("controller read of 0x%03h completed with PSLVERR", address));
  endtask

  `include "gd_occ_sys_vectors.svh"
  `include "gd_occ_sys_lbist.svh"
  `include "gd_occ_sys_occ.svh"

  // CLOCK STOP
  // The clock of stop_domain stops high at its stop_pulses-th capture edge in
  // the capture of pattern stop_pattern.
  int stop_domain;
  int stop_pattern;
  int stop_pulses;
  int stop_count;
  bit stop_armed;
  longint stop_shift_cycles;  // chain_shift_en cycles before the stop

  initial begin
    stop_domain = -1;
    stop_pattern = 0;
    stop_pulses = 1;
    stop_count = 0;
    stop_armed = 1'b0;
    stop_shift_cycles = 0;
  end

  task automatic arm_stop(input int domain, input int pattern, input int pulses);
    stop_domain  = domain;
    stop_pattern = pattern;
    stop_pulses  = pulses;
    stop_count   = 0;
    stop_armed   = 1'b1;
  endtask

  // PHASES OF THE DOMAIN CLOCKS
  // Every high and low phase of dom_clk_out must last at least the shorter
  // half period of clk and of the domain's own clock.
  realtime phase_start[NDOM];

  generate
    for (g = 0; g < NDOM; g = g + 1) begin : g_stop
      initial phase_start[g] = -1.0;

      always @(posedge dom_clk_out[g]) begin
        if (stop_armed && g == stop_domain && dom_scan_en[g] === 1'b0 &&
            u_chains.pattern == stop_pattern) begin
          stop_count++;
          if (stop_count == stop_pulses) begin
            clock_held[g] = 1'b1;
            stop_armed = 1'b0;
            stop_shift_cycles = occ_shift_cycles;
            $display("%s: clock %0d of domain %0d stopped high at %0t", test_name, clock_count,
                     g, $time);
          end
        end
      end

      always @(dom_clk_out[g]) begin
        realtime shortest;
        shortest = period_ps[g] / 2 < 1390 ? real'(period_ps[g] / 2) / 1000.0 : 1.39;
        if (powered && phase_start[g] >= 0 && $realtime - phase_start[g] < shortest - 0.0005)
          mismatch($sformatf("dom_clk_out[%0d] %s phase of %0.3f ns ends at %0t, below %0.3f ns", g,
                             dom_clk_out[g] === 1'b1 ? "low" : "high", $realtime - phase_start[g],
                             $time, shortest));
        phase_start[g] = $realtime;
      end
    end
  endgenerate

  `include "gd_occ_sys_faults.svh"

  // TEST SEQUENCE
  // The stages flow runs a codec case and a controller run, each with its own
  // clock controller settings. The other flows are in gd_occ_sys_faults.svh.
  initial begin
    string codec_folder;
    string lbist_folder;
    string flow;
    bit need_codec;
    bit need_lbist;
    if (!$value$plusargs("name=%s", test_name)) test_name = "gd_occ_sys_tb";
    if (!$value$plusargs("flow=%s", flow)) flow = "stages";
    if (!$value$plusargs("codec=%s", codec_folder)) codec_folder = "";
    if (!$value$plusargs("lbist=%s", lbist_folder)) lbist_folder = "";
    need_codec = flow != "lbist_reset";
    need_lbist = flow == "stages" || flow == "lbist_reset";
    if ((need_codec && codec_folder == "") || (need_lbist && lbist_folder == "")) begin
      mismatch($sformatf("flow %s needs%s%s", flow, need_codec ? " +codec=" : "",
                         need_lbist ? " +lbist=" : ""));
      finish_test();
    end
    begin_stage("power-up");
    power_up();
    end_stage();
    $display("%s: domain periods %0d, %0d, %0d, %0d ps, condition chain %0d, flow %s", test_name,
             period_ps[0], period_ps[1], period_ps[2], period_ps[3], cond_chain, flow);

    if (flow == "stages") begin
      begin_stage("codec");
      occ_setup(codec_folder);
      run_vectors(codec_folder);
      occ_finish();
      end_stage();

      begin_stage("controller");
      occ_setup(lbist_folder);
      run_lbist(lbist_folder);
      occ_finish();
      end_stage();
    end else if (flow.substr(0, 10) == "clock_reset") begin
      clock_reset_flow(codec_folder, flow);
    end else if (flow == "clock_lost") begin
      clock_lost_flow(codec_folder);
    end else if (flow == "lbist_reset") begin
      lbist_reset_flow(lbist_folder);
    end else begin
      mismatch($sformatf("unknown flow %s", flow));
    end
    finish_test();
  end

endmodule
