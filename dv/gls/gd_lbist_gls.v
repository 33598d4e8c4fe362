// Gate-level stand-in for gd_lbist that carries the M parameter of the RTL top.
module gd_lbist #(
    parameter integer M = 4
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,

    // CHAINS
    output wire [(1<<M)-2:0] lb_scan_in,
    output wire              lb_shift_en,
    input  wire [(1<<M)-2:0] lb_scan_out,
    output wire              lb_chain_sel,
    output wire              lb_req_sel,

    // CLOCK CONTROLLER
    output wire lb_capture_req,
    input  wire lb_capture_ack,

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

  gd_lbist_netlist u_netlist (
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

endmodule
