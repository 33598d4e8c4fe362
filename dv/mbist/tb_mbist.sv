module tb_mbist #(
    parameter integer NMEM   = 4,
    parameter integer ADDR_W = 11
);

  import gd_mb_tb_pkg::*;

  `include "gd_mb_params.vh"

  localparam int WORDS = 1 << ADDR_W;
  localparam int ROWS = WORDS / 4;
  localparam int RUN_LIMIT = 4_000_000;  // clocks of one simulation
  localparam int RST_STAGES = 3;
  localparam int FN_SLOTS = 16;  // as in gd_mb_tb_fn

  localparam logic [31:0] ID_VALUE = (32'(ADDR_W) << 16) | (32'(NMEM) << 8) | 32'(MB_VERSION);
  localparam logic [31:0] CTRL_START = 32'h1;
  localparam logic [31:0] CTRL_ABORT = 32'h2;
  localparam logic [31:0] ST_BUSY = 32'h01;
  localparam logic [31:0] ST_STARTED = 32'h02;
  localparam logic [31:0] ST_DONE = 32'h04;
  localparam logic [31:0] ST_PASS = 32'h08;
  localparam logic [31:0] ST_ABORTED = 32'h10;
  localparam logic [31:0] ST_POWER_ON = 32'h20;
  localparam logic [31:0] ST_AUTO = 32'h40;
  localparam logic [31:0] ST_VERIFY = 32'h80;
  localparam logic [31:0] RESULT_COMPARED = 32'h8;
  localparam logic [31:0] RESULT_GOOD = 32'h4;
  localparam logic [NMEM-1:0] ALL_MEMORIES = {NMEM{1'b1}};

  // CLOCK AND RESETS
  logic clk;
  logic rst_n;
  logic presetn;
  logic mb_auto;
  bit   powered;  // outputs are checked from here on

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    presetn = 1'b0;
    mb_auto = 1'b0;
    powered = 1'b0;
    cycle = 0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT PINS
  logic [       NMEM-1:0] fn_en;
  logic [       NMEM-1:0] fn_we;
  logic [NMEM*ADDR_W-1:0] fn_addr;
  logic [    NMEM*36-1:0] fn_wdata;
  logic [    NMEM*36-1:0] fn_rdata;
  logic [       NMEM-1:0] mb_busy;
  logic                   mb_done;
  logic                   mb_pass;
  logic [           11:0] paddr;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic                   pready;
  logic [           31:0] prdata;
  logic                   pslverr;
  logic                   irq;

  gd_mbist #(
      .NMEM  (NMEM),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .presetn (presetn),
      .fn_en   (fn_en),
      .fn_we   (fn_we),
      .fn_addr (fn_addr),
      .fn_wdata(fn_wdata),
      .fn_rdata(fn_rdata),
      .mb_auto (mb_auto),
      .mb_busy (mb_busy),
      .mb_done (mb_done),
      .mb_pass (mb_pass),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .pready  (pready),
      .prdata  (prdata),
      .pslverr (pslverr),
      .irq     (irq)
  );

  gd_mb_tb_apb apb (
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

  gd_mb_tb_fn #(
      .NMEM  (NMEM),
      .ADDR_W(ADDR_W)
  ) fn (
      .clk     (clk),
      .rst_n   (rst_n),
      .mb_busy (mb_busy),
      .fn_en   (fn_en),
      .fn_we   (fn_we),
      .fn_addr (fn_addr),
      .fn_wdata(fn_wdata),
      .fn_rdata(fn_rdata)
  );

  gd_mb_tb_monitor #(
      .NMEM(NMEM)
  ) monitor (
      .clk    (clk),
      .powered(powered),
      .mb_busy(mb_busy),
      .mb_done(mb_done),
      .mb_pass(mb_pass),
      .irq    (irq)
  );

  // COVERAGE
  // A hit is held for one clock so that the cover statements see it.
  logic [COVER_POINTS-1:0] cover_hits;
  logic [COVER_POINTS-1:0] cover_pending;

  initial begin
    cover_hits = '0;
    cover_pending = '0;
  end

  function automatic void cover_hit(input int point);
    cover_pending[point] = 1'b1;
  endfunction

  always @(posedge clk) begin
    cover_hits <= cover_pending;
    cover_pending = '0;
  end

  gd_mb_tb_cover coverage (
      .clk (clk),
      .hits(cover_hits)
  );

  // RESULT
  string test_name;
  string run_name;
  int    watchdog_limit;

  initial watchdog_limit = RUN_LIMIT;

  always @(posedge clk)
    if (cycle == watchdog_limit) begin
      fail($sformatf("simulation watchdog after %0d clocks", watchdog_limit));
      finish_test();
    end

  // CYCLE TIMING
  // Waits return in the low half of a cycle, where every output is settled.
  task automatic at_cycle(input int target);
    if (clk !== 1'b0) @(negedge clk);
    if (cycle > target) fail($sformatf("cycle %0d already passed", target));
    while (cycle < target) @(negedge clk);
  endtask

  task automatic idle_cycles(input int count);
    if (clk !== 1'b0) @(negedge clk);
    repeat (count) @(negedge clk);
  endtask

  // Waits by time rather than clock by clock, for long runs.
  task automatic skip_to(input int target);
    if (clk !== 1'b0) @(negedge clk);
    if (target - 2 > cycle) #(10 * (target - 2 - cycle));
    at_cycle(target);
  endtask

  // RESET PINS
  // A pin driven at the edge that begins cycle p puts the logic behind it in
  // reset, or out of it, from cycle p + 3.
  task automatic set_pin(input int which, input int when, input logic level);
    at_cycle(when - 1);
    @(posedge clk);
    case (which)
      0: rst_n <= level;
      1: presetn <= level;
      default: mb_auto <= level;
    endcase
  endtask

  // Both pins low together, then released in cycle released. Both domains
  // are out of reset from released + 3.
  task automatic power_up(input logic auto_level, output int released);
    @(posedge clk);
    powered <= 1'b0;
    rst_n   <= 1'b0;
    presetn <= 1'b0;
    mb_auto <= auto_level;
    idle_cycles(RST_STAGES + 2);
    if (!mapped) void'(map_storage(NMEM, WORDS));

    // The synchronized resets are defined once the pins have been low for
    // three clocks, so the bound checkers are switched on only from here.
    $asserton;
    @(posedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;
    released = cycle + 1;
    powered <= 1'b1;
    fn.checking = 1'b1;
    forget_all();
    live_clear();
    idle_cycles(1);
  endtask

  task automatic power_up_idle();
    int released;
    power_up(1'b0, released);
    at_cycle(released + RST_STAGES + 2);
  endtask

  // Drives a pin low in cycles first to first + length - 1.
  task automatic pulse_pin(input int which, input int first, input int length);
    set_pin(which, first, 1'b0);
    set_pin(which, first + length, 1'b1);
  endtask

  // REGISTER VIEWS AT THE PINS
  // irq follows IRQ_STATUS one cycle later. mb_done and mb_pass equal STATUS
  // done, and done and pass, in the cycle of the read, and mb_busy is high only
  // while STATUS reads busy.
  logic done_seen[64];
  logic pass_seen[64];
  logic [NMEM-1:0] busy_seen[64];
  int transfers_seen;
  int irq_due;
  logic irq_wanted;

  initial begin
    transfers_seen = 0;
    irq_due = -1;
  end

  always @(negedge clk) begin
    done_seen[cycle%64] = mb_done;
    pass_seen[cycle%64] = mb_pass;
    busy_seen[cycle%64] = mb_busy;
    if (apb.transfers != transfers_seen) begin
      int access;
      logic [31:0] data;
      transfers_seen = apb.transfers;
      access = apb.last_access;
      data = apb.last_read;
      if (!apb.last_write && !apb.last_error && powered) begin
        if ((apb.last_address & 12'hffc) == MB_REG_IRQ_STATUS) begin
          irq_due = access + 1;
          irq_wanted = |data[2:0];
        end
        if ((apb.last_address & 12'hffc) == MB_REG_STATUS) begin
          if (done_seen[access%64] !== data[2] || pass_seen[access%64] !== (data[2] & data[3]))
            fail($sformatf(
                 "STATUS 0x%08x in cycle %0d with mb_done %b mb_pass %b",
                 data,
                 access,
                 done_seen[access%64],
                 pass_seen[access%64]
                 ));
          if (!data[0] && busy_seen[access%64] !== '0)
            fail($sformatf(
                 "STATUS 0x%08x in cycle %0d with mb_busy %b", data, access, busy_seen[access%64]));
        end
      end
    end
    if (irq_due == cycle) begin
      if (irq !== irq_wanted)
        fail($sformatf("irq %b in cycle %0d after IRQ_STATUS read %b", irq, cycle, irq_wanted));
      irq_due = -1;
    end
  end

  // LIVE REPAIR SETS
  // The testbench's own copy, used to predict the storage pins of functional
  // accesses. It follows the APB writes, takes the verify pass's set when a
  // repair run completes and is cleared by a reset of both domains.
  logic [31:0] live_rows[NMEM];
  logic [31:0] live_cols[NMEM];

  function automatic void live_clear();
    for (int k = 0; k < NMEM; k++) begin
      live_rows[k] = '0;
      live_cols[k] = '0;
    end
  endfunction

  function automatic void forget_all();
    for (int k = 0; k < NMEM; k++) fn.forget(k);
  endfunction

  // REGISTER ADDRESSES
  function automatic logic [11:0] mem_reg(input int k, input logic [5:0] offset);
    return MB_REG_MEM + 12'(k) * MB_MEM_STRIDE + 12'(offset);
  endfunction

  function automatic logic [11:0] elem_reg(input int i);
    return MB_REG_ELEM + 12'(4 * i);
  endfunction

  `include "gd_mb_tb_sched.svh"
  `include "gd_mb_tb_pins.svh"
  `include "gd_mb_tb_player.svh"
  `include "tb_mbist_tests.svh"

  function automatic void finish_test();
    int storage;
    int reads;
    storage = 0;
    reads = 0;
    for (int k = 0; k < NMEM; k++) begin
      storage += pins_seen[k];
      reads += fn.reads_checked[k];
    end
    $display("checked %0d storage accesses, %0d functional reads, %0d APB transfers", storage, reads,
             apb.transfers);
    if (failures == 0) $display("PASS %s", run_name);
    else $display("FAIL %s: %s", run_name, first_failure);
    $finish;
  endfunction

  // TEST SELECTION
  initial begin
    $assertoff;
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("name=%s", run_name)) run_name = test_name;
    if (!$value$plusargs("case=%s", case_folder)) case_folder = "";
    run_test(test_name);
    idle_cycles(4);
    finish_test();
  end

endmodule
