// At-speed pulse generator of one domain, clocked by the domain clock.
module gd_occ_pulse (
    input  wire       dom_clk,
    input  wire       rst_n,
    input  wire       fire,
    input  wire [3:0] cond,
    output wire       fast_en,
    output wire       done,
    output wire       closed
);

  localparam integer SLOTS = 4;
  localparam integer ARM_W = 2;
  localparam [ARM_W-1:0] ARM_CLEAR = 2'd0;
  localparam [ARM_W-1:0] ARM_SET = 2'd2;  // two quiet edges in a row

  wire             dom_rst_early_n;
  wire             dom_rst_n;
  wire             fire_sync;
  wire             burst_busy;
  wire             burst_start;
  wire [SLOTS-1:0] slot_next;
  wire             fast_en_next;
  wire             closed_next;
  wire             arm_quiet;
  wire [ARM_W-1:0] arm_next;
  wire             armed_next;

  reg  [SLOTS-1:0] slot_q;  // one-hot, bit i is slot i
  reg              tail_q;  // after the last slot, enable low
  reg              fast_en_q;
  reg              done_q;
  reg              closed_q;
  reg  [ARM_W-1:0] arm_q;  // quiet edges since a reset the synchronizer missed

  // DOMAIN RESET AND FIRE
  // The flops take the synchronized reset as their asynchronous reset. Its assertion and release
  // then both follow a domain clock edge, while the latch of the fast gate is closed.
  gd_rst_sync u_rst (
      .clk        (dom_clk),
      .rst_in_n   (rst_n),
      .rst_early_n(dom_rst_early_n),
      .rst_out_n  (dom_rst_n)
  );

  gd_sync_2ff u_fire_sync (
      .clk  (dom_clk),
      .rst_n(dom_rst_n),
      .d    (fire),
      .q    (fire_sync)
  );

  // BURST CONTROL
  assign burst_busy = |slot_q || tail_q;
  assign burst_start = fire_sync && !done_q && !burst_busy;
  assign slot_next = {slot_q[SLOTS-2:0], burst_start};

  // The sequencer changes cond only while fire and done are both low, so it needs no synchronizer.
  assign fast_en_next = |(slot_next & cond);

  assign closed_next = !burst_start && !(|slot_q);

  // CLOSED ARMING
  // A control reset that the synchronizer misses can leave a stale fire in it. Closed is then
  // withheld until two edges in a row start no burst and see fire low.
  assign arm_quiet = !burst_start && !fire_sync;
  assign arm_next = (arm_q == ARM_SET) ? ARM_SET : arm_quiet ? arm_q + 1'b1 : ARM_CLEAR;
  assign armed_next = (arm_next == ARM_SET);

  // FLOPS
  always @(posedge dom_clk or negedge dom_rst_n) begin
    if (!dom_rst_n) begin
      slot_q    <= {SLOTS{1'b0}};
      tail_q    <= 1'b0;
      fast_en_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      slot_q    <= slot_next;
      tail_q    <= slot_q[SLOTS-1];
      fast_en_q <= fast_en_next;
      done_q    <= (tail_q || done_q) && fire_sync;
    end
  end

  // The raw control reset clears closed and the arming count even with the domain clock stopped.
  // Its release is safe because the synchronized reset still holds them for the next edges, or,
  // when the synchronizer missed the reset, arming keeps the D input of closed low. They are held
  // from the early stage of the synchronizer on, so a reset that the synchronizer took just before
  // its clock stopped does not let closed rise for one edge before the generator is reset.
  always @(posedge dom_clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q    <= ARM_CLEAR;
      closed_q <= 1'b0;
    end else if (!dom_rst_n || !dom_rst_early_n) begin
      arm_q    <= ARM_SET;
      closed_q <= 1'b0;
    end else begin
      arm_q    <= arm_next;
      closed_q <= closed_next && armed_next;
    end
  end

  assign fast_en = fast_en_q;
  assign done    = done_q;
  assign closed  = closed_q;

endmodule
