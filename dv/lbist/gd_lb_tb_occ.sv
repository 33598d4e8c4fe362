module gd_lb_tb_occ (
    input  logic clk,
    input  logic occ_rst_n,  // reset by the test, independent of the controller resets
    input  logic occ_capture_req,
    output logic occ_capture_ack,
    output logic capture_pulse
);

  localparam int MODE_ANSWER = 0;
  localparam int MODE_SILENT = 1;
  localparam int MODE_STUCK = 2;

  typedef enum logic [1:0] {
    IDLE,
    RAISE,
    HOLD
  } occ_state_e;

  int mode;
  int latency;
  int count;
  int captures;
  int violations;
  occ_state_e state;

  initial begin
    mode = MODE_ANSWER;
    latency = 0;
    count = 0;
    captures = 0;
    violations = 0;
    state = IDLE;
    occ_capture_ack = 1'b0;
    capture_pulse = 1'b0;
  end

  function automatic void violation(input string text);
    violations++;
    if (violations <= 8) $display("ERROR occ: %s at %0t", text, $time);
  endfunction

  // HANDSHAKE
  // The acknowledge is a flop. A request seen in cycle x is answered in cycle
  // x + 1 + latency, and a request seen low in cycle y drops it in cycle y + 1.
  always @(posedge clk or negedge occ_rst_n) begin
    if (!occ_rst_n) begin
      occ_capture_ack <= 1'b0;
      capture_pulse <= 1'b0;
      state <= IDLE;
      count <= 0;
    end else begin
      capture_pulse <= 1'b0;
      if (mode == MODE_STUCK) begin
        occ_capture_ack <= 1'b1;
        state <= HOLD;
      end else if (mode == MODE_SILENT) begin
        occ_capture_ack <= 1'b0;
        state <= IDLE;
      end else
        case (state)
          IDLE: begin
            if (occ_capture_req === 1'b1) begin
              if (latency == 0) begin
                occ_capture_ack <= 1'b1;
                capture_pulse <= 1'b1;
                captures++;
                state <= HOLD;
              end else begin
                count <= latency - 1;
                state <= RAISE;
              end
            end
          end
          RAISE: begin
            if (occ_capture_req !== 1'b1) violation("request withdrawn before the acknowledge");
            if (count == 0) begin
              occ_capture_ack <= 1'b1;
              capture_pulse <= 1'b1;
              captures++;
              state <= HOLD;
            end else begin
              count <= count - 1;
            end
          end
          HOLD: begin
            if (occ_capture_req === 1'b0) begin
              occ_capture_ack <= 1'b0;
              state <= IDLE;
            end
          end
          default: state <= IDLE;
        endcase
    end
  end

endmodule
