// Gate-level stand-in for gd_codec that carries the M parameter of the RTL top.
module gd_codec #(
    parameter integer M = 4
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,

    // TESTER CHANNELS
    input  wire           tst_en,
    input  wire [   15:0] tst_in,
    output wire           tst_ready,
    output wire [2*M-1:0] tst_out,
    output wire           tst_out_valid,

    // SCAN CHAINS
    output wire [(1<<M)-2:0] scan_in,
    input  wire [(1<<M)-2:0] scan_out,
    output wire              chain_shift_en,

    // CLOCK CONTROLLER
    output wire occ_capture_req,
    input  wire occ_capture_ack,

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

  // The netlist is synthesized for M = 4 only, so any other build stops here.
  initial begin
    if (M != 4) begin
      $display("FAIL gls: the netlist is the M = 4 build, the testbench asks for M = %0d", M);
      $finish;
    end
  end

  gd_codec_netlist u_netlist (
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

endmodule
