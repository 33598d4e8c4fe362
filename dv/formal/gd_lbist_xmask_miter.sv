// Two M = 4 controllers whose chain tails differ only where the X-mask hides them.
module gd_lbist_xmask_miter (
    input wire        clk,
    input wire [14:0] lb_scan_out,
    input wire [14:0] masked_tails,  // what copy B shows where the tail is masked
    input wire        lb_capture_ack,
    input wire [31:0] pwdata  // free bits of the scripted writes
);

  localparam integer M = 4;

  `include "gd_lb_params.vh"

  localparam integer POWER_UP = 3;  // both pins low from the first cycle
  localparam integer SCRIPT_START = 5;  // the first access finds the register domain out of reset
  localparam integer SCRIPT_TRANSFERS = 11;
  localparam integer SCRIPT_END = SCRIPT_START + 2 * SCRIPT_TRANSFERS;
  localparam [31:0] PROG_WRITE_NEXT = 32'h5;  // write the staged word, then increment

  // CYCLE COUNT
  reg [5:0] cycles = 6'd0;

  always @(posedge clk) if (cycles != 6'h3f) cycles <= cycles + 6'd1;

  wire checking = cycles >= POWER_UP[5:0];
  wire in_script = cycles >= SCRIPT_START[5:0] && cycles < SCRIPT_END[5:0];
  wire after_script = cycles >= SCRIPT_END[5:0];
  wire [5:0] script_offset = cycles - SCRIPT_START[5:0];
  wire [3:0] transfer = script_offset[4:1];
  wire script_access = in_script && script_offset[0];

  // PROGRAM SCRIPT
  // Unwritten program words power up differently in the two copies, so the harness writes
  // every word the run reads and then leaves APB idle. The three words after the header are
  // one free staged word that holds the phase mask and cell entries 0 and 1. The script is
  // driven rather than assumed, which keeps the solver fast enough for a whole phase.
  reg [11:0] script_addr;
  reg [31:0] script_fixed;  // bits of the written word set by the script
  reg [31:0] script_value;

  always @(*) begin
    script_fixed = 32'hffff_ffff;
    script_value = 32'h0;
    case (transfer)
      4'd0: begin  // seed
        script_addr  = LB_REG_PROG_DATA0;
        script_value = 32'h0000_0001;
      end
      4'd1: begin  // new mask, new cells, last phase
        script_addr  = LB_REG_PROG_DATA0 + 12'h010;
        script_value = 32'h0e00_0000;
      end
      4'd3: begin
        script_addr  = LB_REG_PROG_DATA0;
        script_fixed = 32'h0;
      end
      4'd4: begin
        script_addr  = LB_REG_PROG_DATA0 + 12'h004;
        script_fixed = 32'h0;
      end
      4'd8: begin  // N, L = 2
        script_addr  = LB_REG_CFG0;
        script_fixed = 32'hffff_fff0;
        script_value = 32'h0001_0000;
      end
      4'd9: begin  // cadence 1, start address 0, shortest window
        script_addr  = LB_REG_CFG1;
        script_value = LB_WIN_MIN << 16;
      end
      4'd10: begin  // start
        script_addr  = LB_REG_CTRL;
        script_value = 32'h0000_0001;
      end
      default: begin
        script_addr  = LB_REG_PROG_CMD;
        script_value = PROG_WRITE_NEXT;
      end
    endcase
  end

  reg  [31:0] script_wdata_q;
  wire [31:0] script_wdata = script_offset[0] ? script_wdata_q :
      (pwdata & ~script_fixed) | script_value;

  always @(posedge clk) script_wdata_q <= script_wdata;

  wire apb_penable = in_script && script_offset[0];
  wire [31:0] apb_pwdata = in_script ? script_wdata : 32'h0;
  wire pin_reset_n = checking;  // both pins

  // X-MASKED TAILS
  wire [14:0] masked;
  wire [14:0] lb_scan_out_b = (lb_scan_out & ~masked) | (masked_tails & masked);

  // DESIGN UNDER TEST
  wire [14:0] lb_scan_in_a, lb_scan_in_b;
  wire lb_shift_en_a, lb_shift_en_b;
  wire lb_chain_sel_a, lb_chain_sel_b;
  wire lb_req_sel_a, lb_req_sel_b;
  wire lb_capture_req_a, lb_capture_req_b;
  wire pready_a, pready_b;
  wire [31:0] prdata_a, prdata_b;
  wire pslverr_a, pslverr_b;
  wire irq_a, irq_b;

  gd_lbist #(
      .M(M)
  ) copy_a (
      .clk           (clk),
      .rst_n         (pin_reset_n),
      .presetn       (pin_reset_n),
      .lb_scan_in    (lb_scan_in_a),
      .lb_shift_en   (lb_shift_en_a),
      .lb_scan_out   (lb_scan_out),
      .lb_chain_sel  (lb_chain_sel_a),
      .lb_req_sel    (lb_req_sel_a),
      .lb_capture_req(lb_capture_req_a),
      .lb_capture_ack(lb_capture_ack),
      .paddr         (script_addr),
      .psel          (in_script),
      .penable       (apb_penable),
      .pwrite        (in_script),
      .pwdata        (apb_pwdata),
      .pstrb         (4'hf),
      .pprot         (3'b000),
      .pready        (pready_a),
      .prdata        (prdata_a),
      .pslverr       (pslverr_a),
      .irq           (irq_a)
  );

  gd_lbist #(
      .M(M)
  ) copy_b (
      .clk           (clk),
      .rst_n         (pin_reset_n),
      .presetn       (pin_reset_n),
      .lb_scan_in    (lb_scan_in_b),
      .lb_shift_en   (lb_shift_en_b),
      .lb_scan_out   (lb_scan_out_b),
      .lb_chain_sel  (lb_chain_sel_b),
      .lb_req_sel    (lb_req_sel_b),
      .lb_capture_req(lb_capture_req_b),
      .lb_capture_ack(lb_capture_ack),
      .paddr         (script_addr),
      .psel          (in_script),
      .penable       (apb_penable),
      .pwrite        (in_script),
      .pwdata        (apb_pwdata),
      .pstrb         (4'hf),
      .pprot         (3'b000),
      .pready        (pready_b),
      .prdata        (prdata_b),
      .pslverr       (pslverr_b),
      .irq           (irq_b)
  );

  // SIGNATURE AND RESULTS
  wire [63:0] misr_a = copy_a.u_misr.misr_signature;
  wire [63:0] misr_b = copy_b.u_misr.misr_signature;
  wire [8:0] phases_run_a = copy_a.u_regs.phases_run_q;
  wire [214:0] results_a = {
    copy_a.u_regs.started_q,
    copy_a.u_regs.done_q,
    copy_a.u_regs.pass_q,
    copy_a.u_regs.run_err_q,
    copy_a.u_regs.phases_run_q,
    copy_a.u_regs.fails_q,
    copy_a.u_regs.first_fail_q,
    copy_a.u_regs.first_sig_q,
    copy_a.u_regs.last_sig_q,
    copy_a.u_regs.err_q
  };
  wire [214:0] results_b = {
    copy_b.u_regs.started_q,
    copy_b.u_regs.done_q,
    copy_b.u_regs.pass_q,
    copy_b.u_regs.run_err_q,
    copy_b.u_regs.phases_run_q,
    copy_b.u_regs.fails_q,
    copy_b.u_regs.first_fail_q,
    copy_b.u_regs.first_sig_q,
    copy_b.u_regs.last_sig_q,
    copy_b.u_regs.err_q
  };

  // SHADOW OF THE PROGRAM
  reg [255:0] stage_shadow = 256'h0;
  reg [255:0] word_shadow[0:3];
  reg [  1:0] word_addr = 2'd0;
  reg [ 31:0] cfg0_shadow = 32'h0;

  always @(posedge clk) begin
    if (script_access) begin
      if (script_addr[11:5] == LB_REG_PROG_DATA0[11:5])
        stage_shadow[32*script_addr[4:2]+:32] <= apb_pwdata;
      if (script_addr == LB_REG_PROG_CMD) begin
        word_shadow[word_addr] <= stage_shadow;
        word_addr <= word_addr + 2'd1;
      end
      if (script_addr == LB_REG_CFG0) cfg0_shadow <= apb_pwdata;
    end
  end

  // REFERENCE X-MASK
  wire [255:0] header = word_shadow[0];
  wire phase_mask_on = header[HDR_NEW_MASK];
  wire cells_on = header[HDR_NEW_CELLS];
  wire [255:0] cell_word = phase_mask_on ? word_shadow[3] : word_shadow[1];
  wire [14:0] phase_mask = phase_mask_on ? word_shadow[1][14:0] : 15'h0;
  wire [LB_CHAIN_W-1:0] chains_active = cfg0_shadow[LB_CHAIN_W-1:0];
  wire [LB_LEN_W-1:0] length_m1 = cfg0_shadow[16+:LB_LEN_W];

  reg                loaded = 1'b0;  // the first load of the run is done
  reg [LB_LEN_W-1:0] load_count = {LB_LEN_W{1'b0}};
  reg [LB_LEN_W-1:0] unload_cycle = {LB_LEN_W{1'b0}};

  always @(posedge clk) begin
    if (!lb_chain_sel_a) begin
      loaded <= 1'b0;
      load_count <= {LB_LEN_W{1'b0}};
      unload_cycle <= {LB_LEN_W{1'b0}};
    end else if (lb_shift_en_a && !loaded) begin
      loaded <= load_count == length_m1;
      load_count <= load_count + 1'b1;
    end else if (lb_shift_en_a) begin
      unload_cycle <= unload_cycle == length_m1 ? {LB_LEN_W{1'b0}} : unload_cycle + 1'b1;
    end
  end

  wire unload = after_script && lb_shift_en_a && loaded;
  wire [14:0] chains_inactive = ~((15'h1 << chains_active) - 15'h1);
  reg [14:0] cell_hit;
  integer chain, entry;

  always @(*) begin
    for (chain = 0; chain < LB_NCH; chain = chain + 1) begin
      cell_hit[chain] = 1'b0;
      for (entry = 0; entry < LB_CELLS; entry = entry + 1) begin
        if (cells_on && cell_word[LB_CELL_W*entry+CELL_VALID] &&
            cell_word[LB_CELL_W*entry+CELL_CHAIN_LSB+:LB_CHAIN_W] == chain &&
            cell_word[LB_CELL_W*entry+CELL_CYCLE_LSB+:LB_LEN_W] == unload_cycle)
          cell_hit[chain] = 1'b1;
      end
    end
  end

  assign masked = unload ? (chains_inactive | phase_mask | cell_hit) : 15'h0;

  wire [14:0] tails_differ = lb_scan_out ^ lb_scan_out_b;

  // ENVIRONMENT
  // The clock controller raises the acknowledge only on a request and holds it until it
  // sees the request low.
  reg req_q = 1'b0;
  reg ack_q = 1'b0;

  always @(posedge clk) begin
    req_q <= lb_capture_req_a;
    ack_q <= lb_capture_ack;
  end

  always @(*) begin
    if (checking && ack_q && req_q) assume (lb_capture_ack);
    if (checking && !ack_q && !req_q) assume (!lb_capture_ack);
    if (in_script && !script_offset[0] && transfer == 4'd8) assume (pwdata[3:0] != 4'd0);
  end

  // EQUAL COPIES
  always @(*) begin
    if (checking) begin
      a_scan_in : assert (lb_scan_in_a == lb_scan_in_b);
      a_shift_en : assert (lb_shift_en_a == lb_shift_en_b);
      a_chain_sel : assert (lb_chain_sel_a == lb_chain_sel_b);
      a_req_sel : assert (lb_req_sel_a == lb_req_sel_b);
      a_capture_req : assert (lb_capture_req_a == lb_capture_req_b);
      a_apb : assert (pready_a == pready_b && prdata_a == prdata_b && pslverr_a == pslverr_b);
      a_irq : assert (irq_a == irq_b);
      a_misr : assert (misr_a == misr_b);
      a_results : assert (results_a == results_b);
    end
    if (script_access) a_script_accepted : assert (!pslverr_a);
  end

  // REACH
  // Each kind of mask must let a real difference in, and a run must compare after one.
  reg       chain_sel_q = 1'b0;
  reg [8:0] phases_run_prev = 9'd0;
  reg       masked_differed = 1'b0;  // in the current run

  always @(posedge clk) begin
    chain_sel_q <= lb_chain_sel_a;
    phases_run_prev <= phases_run_a;
    if (lb_chain_sel_a && !chain_sel_q) masked_differed <= 1'b0;
    else if (tails_differ != 15'h0) masked_differed <= 1'b1;
  end

  always @(*) begin
    if (checking) begin
      c_inactive_chain_differs : cover (unload && (tails_differ & chains_inactive) != 15'h0);
      c_phase_masked_differs :
      cover (unload && (tails_differ & phase_mask & ~chains_inactive) != 15'h0);
      c_cell_masked_differs :
      cover (unload && (tails_differ & cell_hit & ~phase_mask & ~chains_inactive) != 15'h0);
      c_compare_after_difference :
      cover (after_script && masked_differed && phases_run_a != phases_run_prev);
    end
  end

endmodule
