// Ownership of the chains and of the capture request at the ports of the M = 4 controller.
module gd_lbist_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        presetn,
    input wire [14:0] lb_scan_out,
    input wire        lb_capture_ack,
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [ 2:0] pprot
);

  localparam integer M = 4;
  localparam integer POWER_UP = 5;  // both pins low from the first cycle
  localparam integer PULSE_MIN = 3;
  localparam integer HS_RESET_GAP = 6;  // a double reset withdraws the request

  // DESIGN UNDER TEST
  wire [14:0] lb_scan_in;
  wire        lb_shift_en;
  wire        lb_chain_sel;
  wire        lb_req_sel;
  wire        lb_capture_req;
  wire        pready;
  wire [31:0] prdata;
  wire        pslverr;
  wire        irq;

  gd_lbist #(
      .M(M)
  ) dut (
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

  // PORT HISTORY
  reg [3:0] cycles = 4'd0;
  reg [5:0] steps = 6'd0;
  reg [1:0] falls = 2'd0;  // requests that fell after an acknowledge
  reg [3:0] since_both_low = 4'd0;
  reg [1:0] rst_low_count = 2'd0;
  reg [1:0] presetn_low_count = 2'd0;
  reg       req_q = 1'b0;
  reg [2:0] ack_q = 3'd0;  // lb_capture_ack one, two and three clocks back
  reg       apb_setup_q = 1'b0;
  reg [11:0] paddr_q;
  reg        pwrite_q;
  reg [31:0] pwdata_q;
  reg [ 3:0] pstrb_q;

  wire checking = cycles >= POWER_UP[3:0];
  wire request_falls = req_q && !lb_capture_req;
  wire handshake_kept = since_both_low >= HS_RESET_GAP[3:0];

  always @(posedge clk) begin
    if (cycles != 4'hF) cycles <= cycles + 4'd1;
    if (steps != 6'h3F) steps <= steps + 6'd1;
    if (checking && handshake_kept && request_falls && falls != 2'd3) falls <= falls + 2'd1;
    if (!rst_n && !presetn) since_both_low <= 4'd0;
    else if (since_both_low != 4'hF) since_both_low <= since_both_low + 4'd1;
    rst_low_count <= rst_n ? 2'd0 : (rst_low_count == 2'd3 ? 2'd3 : rst_low_count + 2'd1);
    presetn_low_count <= presetn ? 2'd0 :
        (presetn_low_count == 2'd3 ? 2'd3 : presetn_low_count + 2'd1);
    req_q <= lb_capture_req;
    ack_q <= {ack_q[1:0], lb_capture_ack};
    apb_setup_q <= psel && !penable;
    paddr_q <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
    pstrb_q <= pstrb;
  end

  // ENVIRONMENT
  // Reset pulses last three clocks. The clock controller raises the
  // acknowledge only on a request and holds it until it sees the request low.
  // An acknowledge stuck high from power-up is allowed. APB transfers are legal.
  always @(*) begin
    if (!checking) assume (!rst_n && !presetn);
    if (checking && rst_low_count != 2'd0 && rst_low_count < PULSE_MIN[1:0]) assume (!rst_n);
    if (checking && presetn_low_count != 2'd0 && presetn_low_count < PULSE_MIN[1:0])
      assume (!presetn);
    if (checking && ack_q[0] && req_q) assume (lb_capture_ack);
    if (checking && !ack_q[0] && !req_q) assume (!lb_capture_ack);
    if (penable) assume (psel && apb_setup_q);
    if (apb_setup_q) assume (psel && penable);
    if (penable) assume (paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q &&
                         pstrb == pstrb_q);
  end

  // OWNERSHIP
  always @(*) begin
    if (checking) begin
      p_request_owned : assert (!lb_capture_req || lb_req_sel);
      p_shift_owned : assert (!lb_shift_en || lb_chain_sel);
      if (handshake_kept) begin
        p_request_falls_after_ack : assert (!request_falls || (ack_q[1] && ack_q[2]));
      end
    end
  end

  a_request_owned :
  assert property (@(posedge clk) !checking || !lb_capture_req || lb_req_sel);

  a_shift_owned :
  assert property (@(posedge clk) !checking || !lb_shift_en || lb_chain_sel);

  a_request_falls_after_ack :
  assert property (@(posedge clk) !(checking && handshake_kept && request_falls) ||
                   (ack_q[1] && ack_q[2]));

  // REACH
  // The bounded proof means something only if a run reaches these points,
  // and the late one shows that the assumptions hold to the full depth.
  always @(*) begin
    if (checking) begin
      c_shift : cover (lb_shift_en);
      c_request_falls : cover (handshake_kept && request_falls);
      c_request_outlives_chains : cover (lb_capture_req && !lb_chain_sel);
      c_request_falls_after_run : cover (handshake_kept && request_falls && !lb_chain_sel);
      c_second_handshake : cover (falls == 2'd1 && handshake_kept && request_falls);
      c_late_handshake : cover (steps >= 6'd55 && handshake_kept && request_falls);
    end
  end

endmodule
