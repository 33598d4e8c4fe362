`timescale 1ns / 1ps

module gd_gls_lb_xstart_tb;

  localparam integer M = 4;
  localparam integer NCH = (1 << M) - 1;
  localparam integer OUTPUTS = 9;
  localparam integer REPORT_LIMIT = 12;
  localparam integer READS = 25;

  // CLOCK AND RESETS
  reg clk;
  reg rst_n;
  reg presetn;

  initial clk = 1'b0;
  always #1.39 clk = ~clk;

  // DUT PINS
  wire [NCH-1:0] lb_scan_in;
  wire           lb_shift_en;
  reg  [NCH-1:0] lb_scan_out;
  wire           lb_chain_sel;
  wire           lb_req_sel;
  wire           lb_capture_req;
  reg            lb_capture_ack;
  reg  [   11:0] paddr;
  reg            psel;
  reg            penable;
  reg            pwrite;
  reg  [   31:0] pwdata;
  reg  [    3:0] pstrb;
  reg  [    2:0] pprot;
  wire           pready;
  wire [   31:0] prdata;
  wire           pslverr;
  wire           irq;

  gd_lbist #(
      .M(M)
  ) u_lbist (
      .clk           (clk),
      .rst_n         (rst_n),
      .presetn       (presetn),
      .lb_scan_in    (lb_scan_in),
      .lb_shift_en   (lb_shift_en),
      .lb_scan_out   (lb_scan_out),
      .lb_chain_sel  (lb_chain_sel),
      .lb_req_sel    (lb_req_sel),
      .lb_capture_req(lb_capture_req),
      .lb_capture_ack(lb_capture_ack),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  // RESULTS
  integer errors;
  integer reset_clocks;
  integer idle_clocks;
  integer clock_number;  // counted from the release edge
  integer checked_clocks;
  integer reads_done;
  reg     checking;
  reg     in_access;
  integer unknown_count[0:OUTPUTS-1];
  integer first_unknown[0:OUTPUTS-1];
  integer slot;

  function [8*16-1:0] output_name(input integer index);
    case (index)
      0: output_name = "lb_chain_sel";
      1: output_name = "lb_req_sel";
      2: output_name = "lb_shift_en";
      3: output_name = "lb_capture_req";
      4: output_name = "irq";
      5: output_name = "pready";
      6: output_name = "pslverr";
      7: output_name = "lb_scan_in";
      default: output_name = "prdata";
    endcase
  endfunction

  // Reduction XOR gives X for any X or Z bit.
  function output_unknown(input integer index);
    case (index)
      0: output_unknown = (^lb_chain_sel) === 1'bx;
      1: output_unknown = (^lb_req_sel) === 1'bx;
      2: output_unknown = (^lb_shift_en) === 1'bx;
      3: output_unknown = (^lb_capture_req) === 1'bx;
      4: output_unknown = (^irq) === 1'bx;
      5: output_unknown = (^pready) === 1'bx;
      6: output_unknown = (^pslverr) === 1'bx;
      7: output_unknown = (^lb_scan_in) === 1'bx;
      default: output_unknown = (^prdata) === 1'bx;
    endcase
  endfunction

  task miss(input [8*80-1:0] text);
    begin
      errors = errors + 1;
      if (errors <= REPORT_LIMIT) $display("FAIL gls_lb_xstart: clock %0d %0s", clock_number, text);
    end
  endtask

  // OUTPUT CHECK
  // Known on every clock after release. Without a start and with every
  // interrupt enable clear the control outputs also have their idle levels.
  integer index;

  always @(negedge clk) begin
    if (checking) begin
      checked_clocks = checked_clocks + 1;
      for (index = 0; index < OUTPUTS; index = index + 1) begin
        if (output_unknown(index)) begin
          unknown_count[index] = unknown_count[index] + 1;
          if (first_unknown[index] < 0) begin
            first_unknown[index] = clock_number;
            $display("FAIL gls_lb_xstart: clock %0d %0s is unknown", clock_number,
                     output_name(index));
          end
        end
      end
      if (lb_chain_sel !== 1'b0) miss("lb_chain_sel not low without a start");
      if (lb_req_sel !== 1'b0) miss("lb_req_sel not low without a start");
      if (lb_shift_en !== 1'b0) miss("lb_shift_en not low without a start");
      if (lb_capture_req !== 1'b0) miss("lb_capture_req not low without a start");
      if (pready !== 1'b1) miss("pready not high");
      if (irq !== 1'b0) miss("irq not low with every enable clear");
      if (!in_access && pslverr !== 1'b0) miss("pslverr not low outside an access phase");
    end
  end

  always @(posedge clk) if (checking) clock_number <= clock_number + 1;

  // APB READ
  // Entered at a rising edge. The address and controls return to X once the
  // transfer ends, so a read-out path that leaks them shows up as X.
  task read_register(input [11:0] address, input [31:0] expected, input expected_error);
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
      if (prdata !== expected) begin
        errors = errors + 1;
        $display("FAIL gls_lb_xstart: clock %0d read of 0x%03h expected 0x%08h seen 0x%08h",
                 clock_number, address, expected, prdata);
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

  // STIMULUS
  // The acknowledge comes from a clock controller held in reset with the
  // controller, so it starts low. Every other input stays X for the whole run.
  integer word;

  initial begin
    errors = 0;
    clock_number = 0;
    checked_clocks = 0;
    reads_done = 0;
    checking = 1'b0;
    in_access = 1'b0;
    for (slot = 0; slot < OUTPUTS; slot = slot + 1) begin
      unknown_count[slot] = 0;
      first_unknown[slot] = -1;
    end

    rst_n = 1'b0;
    presetn = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    lb_capture_ack = 1'b0;
    lb_scan_out = {NCH{1'bx}};
    paddr = 12'hxxx;
    pwrite = 1'bx;
    pwdata = 32'hxxxx_xxxx;
    pstrb = 4'hx;
    pprot = 3'bxxx;

    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 8;
    if (!$value$plusargs("idle_clocks=%d", idle_clocks)) idle_clocks = 200;

    // RESET FROM X
    repeat (reset_clocks) @(posedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;
    checking = 1'b1;

    // IDLE STRETCH
    repeat (idle_clocks) @(posedge clk);

    // REGISTER READS AT RESET VALUES
    read_register(12'h000, 32'h000F_0410, 1'b0);  // ID
    read_register(12'h004, 32'h0000_0000, 1'b0);  // CTRL
    read_register(12'h008, 32'h0000_000F, 1'b0);  // CFG0
    read_register(12'h00C, 32'h0040_0000, 1'b0);  // CFG1
    read_register(12'h010, 32'h0000_0000, 1'b0);  // STATUS
    read_register(12'h014, 32'h0000_0000, 1'b0);  // PATTERN
    read_register(12'h018, 32'h0000_0000, 1'b0);  // ERR
    read_register(12'h01C, 32'h0000_0000, 1'b0);  // RESULT
    read_register(12'h020, 32'h0000_0000, 1'b0);  // FAILS
    read_register(12'h024, 32'h0000_0000, 1'b0);  // FIRST_SIG0
    read_register(12'h028, 32'h0000_0000, 1'b0);  // FIRST_SIG1
    read_register(12'h02C, 32'h0000_0000, 1'b0);  // LAST_SIG0
    read_register(12'h030, 32'h0000_0000, 1'b0);  // LAST_SIG1
    read_register(12'h034, 32'h0000_0000, 1'b0);  // IRQ_STATUS
    read_register(12'h040, 32'h0000_0000, 1'b0);  // PROG_ADDR
    read_register(12'h044, 32'h0000_0000, 1'b0);  // PROG_CMD
    for (word = 0; word < 8; word = word + 1)
      read_register(12'h060 + 4 * word, 32'h0000_0000, 1'b0);  // PROG_DATA0 to 7
    read_register(12'h038, 32'h0000_0000, 1'b1);  // unlisted
    repeat (16) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    // SUMMARY
    for (slot = 0; slot < OUTPUTS; slot = slot + 1) begin
      if (unknown_count[slot] != 0) begin
        errors = errors + 1;
        $display("FAIL gls_lb_xstart: %0s unknown on %0d of %0d clocks, first at clock %0d",
                 output_name(slot), unknown_count[slot], checked_clocks, first_unknown[slot]);
      end
    end
    if (reads_done != READS) miss("register reads missing");
    if (errors == 0)
      $display(
          "PASS gls_lb_xstart: %0d outputs known on %0d clocks after a %0d-clock reset, %0d reads",
          OUTPUTS, checked_clocks, reset_clocks, reads_done);
    else $display("FAIL gls_lb_xstart: %0d misses", errors);
    $finish;
  end

endmodule
