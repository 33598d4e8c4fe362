module tb_top #(
    parameter integer M = 9
);

  localparam integer NCH = (1 << M) - 1;
  localparam integer OUTW = 2 * M;
  localparam integer SCAN_W = ((NCH + 3) / 4) * 4;
  localparam integer N_MIN = (NCH < 32) ? 1 : 32;
  localparam integer MAX_LEN = 8192;
  localparam integer TRACE_MAX = 1 << 22;
  localparam integer SHIFT_MAX = 1 << 20;
  localparam integer RECORD_MAX = 1 << 16;
  localparam integer MODES_MAX = 1024;
  localparam integer REPORT_LIMIT = 8;

  // REGISTER MAP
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
  localparam logic [11:0] REG_LOG_PEEK0 = 12'h02C;
  localparam logic [11:0] REG_LOG_PEEK1 = 12'h030;
  localparam logic [11:0] REG_OVERFLOW = 12'h034;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h038;

  localparam logic [31:0] IRQ_ALL = 32'h0000_037F;
  localparam logic [31:0] HEAD0_MASK = 32'hE00F_FFFF;
  localparam logic [31:0] HEAD1_MASK = 32'h7FFF_FFFF;
  localparam logic [31:0] ERR_ORDER = 32'h8;
  localparam logic [31:0] ERR_ABORTED = 32'h20;

  typedef logic [NCH-1:0] word_t;

  // CLOCK AND RESETS
  logic clk;
  logic rst_n;
  logic presetn;
  bit   chains_checked;  // off until the first reset, like the checkers

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    presetn = 1'b0;
    chains_checked = 1'b0;
  end

  always #1.39 clk = ~clk;

  // DUT PINS
  logic            tst_en;
  logic [    15:0] tst_in;
  logic            tst_ready;
  logic [OUTW-1:0] tst_out;
  logic            tst_out_valid;
  logic [ NCH-1:0] scan_in;
  logic [ NCH-1:0] scan_out;
  logic            chain_shift_en;
  logic            occ_capture_req;
  logic            occ_capture_ack;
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
  logic            capture_pulse;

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
      .scan_in        (scan_in),
      .scan_out       (scan_out),
      .chain_shift_en (chain_shift_en),
      .occ_capture_req(occ_capture_req),
      .occ_capture_ack(occ_capture_ack),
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

  gd_tb_chains #(
      .M(M)
  ) u_chains (
      .clk           (clk),
      .chain_shift_en(chain_shift_en),
      .scan_in       (scan_in),
      .capture_pulse (capture_pulse),
      .handshake_busy(chains_checked && (occ_capture_req !== 1'b0 || occ_capture_ack !== 1'b0)),
      .scan_out      (scan_out)
  );

  gd_tb_occ u_occ (
      .clk            (clk),
      .reset_n        (rst_n | presetn),
      .occ_capture_req(occ_capture_req),
      .occ_capture_ack(occ_capture_ack),
      .capture_pulse  (capture_pulse)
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

  // RESULT REPORTING
  string test_name;
  int errors;
  longint clock_count;
  longint watchdog;

  initial begin
    errors = 0;
    clock_count = 0;
    watchdog = 2_000_000;
  end

  function automatic void mismatch(input string text);
    errors++;
    if (errors <= REPORT_LIMIT) $display("FAIL %s: %s", test_name, text);
  endfunction

  function automatic void check_value(input string what, input logic [63:0] expected,
                                      input logic [63:0] seen);
    if (seen !== expected)
      mismatch($sformatf("%s expected 0x%0h seen 0x%0h", what, expected, seen));
  endfunction

  task automatic finish_test();
    if (u_chains.violations != 0)
      mismatch($sformatf("%0d chain model violations", u_chains.violations));
    if (u_occ.violations != 0)
      mismatch($sformatf("%0d clock controller violations", u_occ.violations));
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d mismatches in total", test_name, errors);
    $finish;
  endtask

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count == watchdog) begin
      mismatch($sformatf("watchdog expired after %0d clocks", clock_count));
      finish_test();
    end
  end

  // SHIFT MONITOR
  // Directed tests compare the words that entered the chains with their own list.
  word_t shift_log[$];
  bit log_shifts;

  initial log_shifts = 1'b0;

  always @(negedge clk) begin
    if (log_shifts && chain_shift_en === 1'b1) shift_log.push_back(scan_in);
  end

  // RESETS AND REGISTER ACCESS
  // The checkers stay off until the first reset has passed the synchronizers,
  // because the state before that is random.
  initial $assertoff;

  task automatic reset_all();
    @(posedge clk);
    rst_n   <= 1'b0;
    presetn <= 1'b0;
    repeat (6) @(posedge clk);
    $asserton;
    chains_checked = 1'b1;
    repeat (2) @(posedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;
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

  task automatic expect_reg(input string name, input logic [11:0] address, input logic [31:0] mask,
                            input logic [31:0] expected);
    logic [31:0] data;
    reg_read(address, data);
    if ((data & mask) !== (expected & mask)) begin
      mismatch(
          $sformatf(
          "%s expected 0x%08h seen 0x%08h (mask 0x%08h)", name, expected & mask, data & mask, mask
          ));
    end
  endtask

  task automatic write_modes(input logic [95:0] modes);
    reg_write(REG_MODE0, modes[31:0]);
    reg_write(REG_MODE1, modes[63:32]);
    reg_write(REG_MODE2, modes[95:64]);
  endtask

  // GF(2^M) REFERENCE
  // Own implementation for the directed tests, from the polynomials of the builds.
  logic [8:0] alpha_power[NCH];
  int alpha_log[512];

  initial begin
    logic [9:0] value;
    logic [9:0] poly;
    poly  = (M == 9) ? 10'h211 : 10'h013;
    value = 10'd1;
    for (int e = 0; e < NCH; e++) begin
      alpha_power[e] = value[8:0];
      alpha_log[value[8:0]] = e;
      value = value << 1;
      if (value[M]) value = value ^ poly;
    end
  end

  function automatic logic [8:0] gf_multiply(input logic [8:0] a, input logic [8:0] b);
    if (a == 0 || b == 0) return 9'd0;
    return alpha_power[(alpha_log[a]+alpha_log[b])%NCH];
  endfunction

  function automatic logic [OUTW-1:0] compact(input word_t bits);
    logic [8:0] s1;
    logic [8:0] s3;
    s1 = '0;
    s3 = '0;
    for (int j = 0; j < NCH; j++) begin
      if (bits[j]) begin
        s1 ^= alpha_power[j];
        s3 ^= alpha_power[(3*j)%NCH];
      end
    end
    return {s3[M-1:0], s1[M-1:0]};
  endfunction

  // Fail record {LOG_HEAD0, LOG_HEAD1} of a non-zero syndrome, by the branch rule.
  function automatic logic [63:0] fail_record(input logic [OUTW-1:0] syndrome, input int active,
                                              input int pattern, input int cycle);
    logic [8:0] s1;
    logic [8:0] s3;
    int zero_branches;
    int cube_branches;
    int first;
    int second;
    int zero_branch;
    logic [1:0] kind;
    logic [8:0] chain_a;
    logic [8:0] chain_b;
    s1 = 9'(syndrome[M-1:0]);
    s3 = 9'(syndrome[OUTW-1:M]);
    zero_branches = 0;
    cube_branches = 0;
    first = -1;
    second = -1;
    zero_branch = -1;
    for (int j = 0; j < active; j++) begin
      logic [8:0] b1;
      logic [8:0] b3;
      b1 = s1 ^ alpha_power[j];
      b3 = s3 ^ alpha_power[(3*j)%NCH];
      if (b1 == 0 && b3 == 0) begin
        zero_branches++;
        zero_branch = j;
      end else if (b1 != 0 && b3 == gf_multiply(b1, gf_multiply(b1, b1))) begin
        cube_branches++;
        if (first < 0) first = j;
        else second = j;
      end
    end
    if (s1 != 0 && s3 == gf_multiply(s1, gf_multiply(s1, s1)) && zero_branches == 1) begin
      kind = 2'd1;
      chain_a = 9'(zero_branch);
      chain_b = 9'd0;
    end else if (s1 != 0 && s3 != gf_multiply(s1, gf_multiply(s1, s1)) && cube_branches == 2) begin
      kind = 2'd2;
      chain_a = 9'(first);
      chain_b = 9'(second);
    end else begin
      kind = 2'd3;
      chain_a = s1;
      chain_b = s3;
    end
    return {1'b1, kind, 9'd0, 20'(pattern), 1'b0, chain_b, chain_a, 13'(cycle)};
  endfunction

  `include "gd_tb_vectors.svh"
  `include "gd_tb_directed.svh"

  // TEST SELECTION
  initial begin
    string  folder;
    string  name;
    longint limit;
    if ($value$plusargs("watchdog=%d", limit)) watchdog = limit;
    if ($value$plusargs("vectors=%s", folder)) begin
      test_name = folder;
      if ($value$plusargs("name=%s", name)) test_name = name;
      run_vectors(folder);
    end else if ($value$plusargs("test=%s", folder)) begin
      test_name = folder;
      if ($value$plusargs("name=%s", name)) test_name = name;
      run_directed(folder);
    end else begin
      test_name = "tb_top";
      mismatch("neither +vectors= nor +test= given");
    end
    finish_test();
  end

endmodule
