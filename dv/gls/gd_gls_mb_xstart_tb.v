`timescale 1ns / 1ps

module gd_gls_mb_xstart_tb;

  localparam integer NMEM = 2;
  localparam integer ADDR_W = 5;
  localparam integer MEM_MAX = 8;  // memories the register map has room for
  localparam integer RST_STAGES = 3;
  localparam integer OUTPUTS = 8;
  localparam integer REPORT_LIMIT = 12;
  localparam integer READS = 8 + 16 + 9 * MEM_MAX + 1;
  localparam integer FN_READS = 2 * NMEM;

  // CLOCK AND RESETS
  reg clk;
  reg rst_n;
  reg presetn;

  initial clk = 1'b0;
  always #1.39 clk = ~clk;

  // DUT PINS
  reg  [       NMEM-1:0] fn_en;
  reg  [       NMEM-1:0] fn_we;
  reg  [NMEM*ADDR_W-1:0] fn_addr;
  reg  [    NMEM*36-1:0] fn_wdata;
  wire [    NMEM*36-1:0] fn_rdata;
  reg                    mb_auto;
  wire [       NMEM-1:0] mb_busy;
  wire                   mb_done;
  wire                   mb_pass;
  reg  [           11:0] paddr;
  reg                    psel;
  reg                    penable;
  reg                    pwrite;
  reg  [           31:0] pwdata;
  reg  [            3:0] pstrb;
  reg  [            2:0] pprot;
  wire                   pready;
  wire [           31:0] prdata;
  wire                   pslverr;
  wire                   irq;

  gd_mbist #(
      .NMEM  (NMEM),
      .ADDR_W(ADDR_W)
  ) u_mbist (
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

  // CYCLE COUNT
  // The edge that begins cycle c leaves cycle equal to c.
  integer cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // RESULTS
  integer errors;
  integer reset_clocks;
  integer idle_clocks;
  integer released;  // first cycle with both pins high
  integer checked_clocks;
  integer reads_done;
  integer fn_reads_done;
  reg     checking;
  reg     in_access;
  integer unknown_count[0:OUTPUTS-1];
  integer first_unknown[0:OUTPUTS-1];
  integer slot;

  // Read data due on fn_rdata, per memory
  integer rdata_due[0:NMEM-1];
  reg [35:0] rdata_expected[0:NMEM-1];

  function [8*16-1:0] output_name(input integer index);
    case (index)
      0: output_name = "mb_busy";
      1: output_name = "mb_done";
      2: output_name = "mb_pass";
      3: output_name = "irq";
      4: output_name = "pready";
      5: output_name = "pslverr";
      6: output_name = "fn_rdata";
      default: output_name = "prdata";
    endcase
  endfunction

  // Reduction XOR gives X for any X or Z bit.
  function output_unknown(input integer index);
    case (index)
      0: output_unknown = (^mb_busy) === 1'bx;
      1: output_unknown = (^mb_done) === 1'bx;
      2: output_unknown = (^mb_pass) === 1'bx;
      3: output_unknown = (^irq) === 1'bx;
      4: output_unknown = (^pready) === 1'bx;
      5: output_unknown = (^pslverr) === 1'bx;
      6: output_unknown = (^fn_rdata) === 1'bx;
      default: output_unknown = (^prdata) === 1'bx;
    endcase
  endfunction

  task miss(input [8*80-1:0] text);
    begin
      errors = errors + 1;
      if (errors <= REPORT_LIMIT)
        $display("FAIL gls_mb_xstart: cycle %0d %0s", cycle - released, text);
    end
  endtask

  // OUTPUT CHECK
  // Known on every clock after release. With mb_auto low no run starts, and with
  // every interrupt enable clear the control outputs keep their idle levels.
  // fn_rdata is 0 except in cycle t + 2 of a read in cycle t.
  integer index;
  integer memory;
  reg [35:0] rdata_seen;
  reg [35:0] rdata_wanted;

  always @(negedge clk) begin
    if (checking) begin
      checked_clocks = checked_clocks + 1;
      for (index = 0; index < OUTPUTS; index = index + 1) begin
        if (output_unknown(index)) begin
          unknown_count[index] = unknown_count[index] + 1;
          if (first_unknown[index] < 0) begin
            first_unknown[index] = cycle - released;
            $display("FAIL gls_mb_xstart: cycle %0d %0s is unknown", cycle - released,
                     output_name(index));
          end
        end
      end
      if (mb_busy !== {NMEM{1'b0}}) miss("mb_busy not low without a run");
      if (mb_done !== 1'b0) miss("mb_done not low without a run");
      if (mb_pass !== 1'b0) miss("mb_pass not low without a run");
      if (irq !== 1'b0) miss("irq not low with every enable clear");
      if (pready !== 1'b1) miss("pready not high");
      if (!in_access && pslverr !== 1'b0) miss("pslverr not low outside an access phase");
      for (memory = 0; memory < NMEM; memory = memory + 1) begin
        rdata_seen   = fn_rdata[36*memory+:36];
        rdata_wanted = cycle == rdata_due[memory] ? rdata_expected[memory] : 36'h0;
        if (rdata_seen !== rdata_wanted) begin
          errors = errors + 1;
          if (errors <= REPORT_LIMIT)
            $display("FAIL gls_mb_xstart: cycle %0d fn_rdata of memory %0d expected 0x%09h seen 0x%09h",
                     cycle - released, memory, rdata_wanted, rdata_seen);
        end
      end
    end
  end

  // APB READ
  // Entered at a rising edge. The address and controls return to X once the
  // transfer ends, so a read-out path that leaks them shows up as X.
  task read_register(input [11:0] address, input [31:0] expected, input [31:0] mask,
                     input expected_error);
    begin
      paddr   <= address;
      pwrite  <= 1'b0;
      pstrb   <= 4'h0;
      pprot   <= 3'b010;
      psel    <= 1'b1;
      penable <= 1'b0;
      @(posedge clk);
      penable <= 1'b1;
      in_access = 1'b1;
      @(negedge clk);
      if ((prdata & mask) !== (expected & mask)) begin
        errors = errors + 1;
        $display("FAIL gls_mb_xstart: cycle %0d read of 0x%03h expected 0x%08h mask 0x%08h seen 0x%08h",
                 cycle - released, address, expected, mask, prdata);
      end
      if (pslverr !== expected_error) miss("pslverr of a register read");
      reads_done = reads_done + 1;
      @(posedge clk);
      in_access = 1'b0;
      psel    <= 1'b0;
      penable <= 1'b0;
      paddr   <= 12'hxxx;
      pwrite  <= 1'bx;
      pstrb   <= 4'hx;
      pprot   <= 3'bxxx;
    end
  endtask

  // FUNCTIONAL ACCESS
  // Entered at the rising edge that begins the access cycle. Each memory takes
  // its own word and address, and the request returns to X afterwards.
  task functional(input write, input [NMEM*ADDR_W-1:0] address, input [NMEM*36-1:0] data);
    begin
      fn_en    <= {NMEM{1'b1}};
      fn_we    <= {NMEM{write}};
      fn_addr  <= address;
      fn_wdata <= write ? data : {NMEM * 36{1'bx}};
      if (!write) begin
        for (memory = 0; memory < NMEM; memory = memory + 1) begin
          rdata_due[memory] = cycle + 3;
          rdata_expected[memory] = data[36*memory+:36];
        end
        fn_reads_done = fn_reads_done + NMEM;
      end
      @(posedge clk);
      fn_en    <= {NMEM{1'b0}};
      fn_we    <= {NMEM{1'bx}};
      fn_addr  <= {NMEM * ADDR_W{1'bx}};
      fn_wdata <= {NMEM * 36{1'bx}};
    end
  endtask

  // STIMULUS
  // The functional masters and the APB bridge come out of the same reset idle,
  // so fn_en, psel and penable start low. mb_auto is held low, so the power-on
  // run never starts. Every other input stays X outside its own requests.
  localparam [NMEM*ADDR_W-1:0] WORD_ADDRESS = {5'd6, 5'd19};
  localparam [NMEM*36-1:0] WORD_DATA = {36'h6_5A3C_F0E1, 36'h9_A5C3_0F1E};

  integer word;
  integer k;

  initial begin
    errors = 0;
    released = 0;
    checked_clocks = 0;
    reads_done = 0;
    fn_reads_done = 0;
    checking = 1'b0;
    in_access = 1'b0;
    for (slot = 0; slot < OUTPUTS; slot = slot + 1) begin
      unknown_count[slot] = 0;
      first_unknown[slot] = -1;
    end
    for (slot = 0; slot < NMEM; slot = slot + 1) rdata_due[slot] = -1;

    rst_n = 1'b0;
    presetn = 1'b0;
    mb_auto = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    fn_en = {NMEM{1'b0}};
    fn_we = {NMEM{1'bx}};
    fn_addr = {NMEM * ADDR_W{1'bx}};
    fn_wdata = {NMEM * 36{1'bx}};
    paddr = 12'hxxx;
    pwrite = 1'bx;
    pwdata = 32'hxxxx_xxxx;
    pstrb = 4'hx;
    pprot = 3'bxxx;

    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 8;
    if (!$value$plusargs("idle_clocks=%d", idle_clocks)) idle_clocks = 200;

    // RESET FROM X
    repeat (reset_clocks) @(posedge clk);
    rst_n    <= 1'b1;
    presetn  <= 1'b1;
    released = cycle + 1;
    checking = 1'b1;

    // FIRST CYCLE OUT OF RESET
    // The synchronizers release both domains in cycle released + 3, so the write
    // falls in the first cycle after the reset and the read follows it.
    repeat (RST_STAGES) @(posedge clk);
    functional(1'b1, WORD_ADDRESS, WORD_DATA);
    functional(1'b0, WORD_ADDRESS, WORD_DATA);

    // IDLE STRETCH
    repeat (idle_clocks) @(posedge clk);

    // REGISTER READS AT RESET VALUES
    // STATUS bit 5, the power-on flag, is not compared.
    read_register(12'h000, 32'h0005_0210, 32'hFFFF_FFFF, 1'b0);  // ID
    read_register(12'h004, 32'h0000_0000, 32'hFFFF_FFFF, 1'b0);  // CTRL
    read_register(12'h008, 32'h0000_0110, 32'hFFFF_FFFF, 1'b0);  // MODE
    read_register(12'h00C, 32'h0000_0000, 32'hFFFF_FFFF, 1'b0);  // SELECT
    read_register(12'h010, 32'h0000_0000, 32'hFFFF_FFDF, 1'b0);  // STATUS
    read_register(12'h014, 32'h0000_0000, 32'hFFFF_FFFF, 1'b0);  // ERR
    read_register(12'h018, 32'h0000_0000, 32'hFFFF_FFFF, 1'b0);  // IRQ_EN
    read_register(12'h01C, 32'h0000_0000, 32'hFFFF_FFFF, 1'b0);  // IRQ_STATUS
    for (word = 0; word < 16; word = word + 1)
      read_register(12'h040 + 4 * word, 32'h0000_0000, 32'hFFFF_FFFF, 1'b0);  // ELEM0 to 15
    for (k = 0; k < MEM_MAX; k = k + 1) begin
      for (word = 0; word < 7; word = word + 1)
        read_register(12'h100 + 12'h040 * k + 4 * word, 32'h0000_0000, 32'hFFFF_FFFF, 1'b0);
      read_register(12'h120 + 12'h040 * k, 32'h0000_0000, 32'hFFFF_FFFF, 1'b0);  // REPAIR_ROWS
      read_register(12'h124 + 12'h040 * k, 32'h0000_0000, 32'hFFFF_FFFF, 1'b0);  // REPAIR_COLS
    end
    read_register(12'h020, 32'h0000_0000, 32'hFFFF_FFFF, 1'b1);  // unlisted

    // READ BACK
    // The words written in the first cycle are still there, so no access was
    // made to the storage while the block stood idle.
    functional(1'b0, WORD_ADDRESS, WORD_DATA);
    repeat (16) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    // SUMMARY
    for (slot = 0; slot < OUTPUTS; slot = slot + 1) begin
      if (unknown_count[slot] != 0) begin
        errors = errors + 1;
        $display("FAIL gls_mb_xstart: %0s unknown on %0d of %0d clocks, first at cycle %0d",
                 output_name(slot), unknown_count[slot], checked_clocks, first_unknown[slot]);
      end
    end
    if (reads_done != READS) miss("register reads missing");
    if (fn_reads_done != FN_READS) miss("functional reads missing");
    if (errors == 0)
      $display(
          "PASS gls_mb_xstart: %0d outputs known on %0d clocks after a %0d-clock reset, %0d reads, %0d functional reads",
          OUTPUTS, checked_clocks, reset_clocks, reads_done, fn_reads_done);
    else $display("FAIL gls_mb_xstart: %0d misses", errors);
    $finish;
  end

endmodule
