// Gate-level stand-in for gd_mbist that carries the NMEM and ADDR_W parameters of the RTL top.
module gd_mbist #(
    parameter integer NMEM   = 4,
    parameter integer ADDR_W = 11
) (
    input wire clk,
    input wire rst_n,
    input wire presetn,

    // FUNCTIONAL PORTS
    input  wire [       NMEM-1:0] fn_en,
    input  wire [       NMEM-1:0] fn_we,
    input  wire [NMEM*ADDR_W-1:0] fn_addr,
    input  wire [    NMEM*36-1:0] fn_wdata,
    output wire [    NMEM*36-1:0] fn_rdata,

    // SAFETY MANAGER
    input  wire            mb_auto,
    output wire [NMEM-1:0] mb_busy,
    output wire            mb_done,
    output wire            mb_pass,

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

  // The netlist is the reduced build only, so any other build stops here.
  initial begin
    if (NMEM != 2 || ADDR_W != 5) begin
      $display("FAIL gls: the netlist is the NMEM = 2, ADDR_W = 5 build, the testbench asks for %0d, %0d",
               NMEM, ADDR_W);
      $finish;
    end
  end

  gd_mbist_netlist u_netlist (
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

endmodule
