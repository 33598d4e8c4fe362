// Bound checker of gd_lb_prog: SRAM use, record addresses and one fetch result per header.
module gd_lb_prog_chk #(
    parameter integer M = 9
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      reg_prog_cmd_valid,
    input logic                      reg_prog_cmd_write,
    input logic [               7:0] reg_prog_addr,
    input logic [             255:0] reg_prog_wdata,
    input logic                      reg_start,
    input logic [               7:0] seq_start_addr,
    input logic                      seq_fetch_first,
    input logic                      seq_fetch_next,
    input logic                      seq_abort_pending,
    input logic                      prog_fetch_done,
    input logic                      prog_fetch_error,
    input logic                      prog_seed_load,
    input logic [              63:0] prog_seed,
    input logic [(3*((1<<M)-1))-1:0] prog_weights,
    input logic [        (1<<M)-2:0] prog_mask,
    input logic [             183:0] prog_cells,
    input logic                      ram_en,
    input logic                      ram_we,
    input logic [               7:0] ram_addr,
    input logic [             255:0] ram_rdata,
    input logic                      header_seen_q,
    input logic [               8:0] word_seen_q
);

  `include "gd_lb_params.vh"

  // The reset only disables the properties here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  localparam integer MOST_WORDS = REC_WEIGHT_WORDS + REC_MASK_WORDS + REC_CELL_WORDS;

  function automatic logic [3:0] record_words(input logic [LB_WORD_W-1:0] header);
    record_words = (header[HDR_NEW_WEIGHTS] ? 4'(REC_WEIGHT_WORDS) : 4'd0) +
        (header[HDR_NEW_MASK] ? 4'(REC_MASK_WORDS) : 4'd0) +
        (header[HDR_NEW_CELLS] ? 4'(REC_CELL_WORDS) : 4'd0);
  endfunction

  logic fetch_read;
  logic word_used;
  logic header_request;

  assign fetch_read = ram_en && !reg_prog_cmd_valid;
  assign word_used = header_seen_q || (word_seen_q != '0);
  assign header_request = seq_fetch_first || seq_fetch_next;

  // SHADOW PROGRAM
  // The memory is never reset, so the shadow only learns from APB writes.
  logic [LB_WORD_W-1:0] shadow_word [256];
  logic                 shadow_known[256];

  initial begin
    for (int i = 0; i < 256; i++) shadow_known[i] = 1'b0;
  end

  logic [LB_WORD_W-1:0] shadow_read_q;
  logic                 shadow_read_known_q;

  always @(posedge clk) begin
    if (reg_prog_cmd_valid && reg_prog_cmd_write) begin
      shadow_word[reg_prog_addr]  <= reg_prog_wdata;
      shadow_known[reg_prog_addr] <= 1'b1;
    end
    shadow_read_q       <= shadow_word[ram_addr];
    shadow_read_known_q <= shadow_known[ram_addr];
  end

  // FETCH TRACKER
  // Counts the optional words read for the open header and remembers where the record began.
  logic               pending_q;
  logic [        3:0] age_q;
  logic [        3:0] words_q;
  logic [        3:0] words_expected_q;
  logic [LB_ADDR_W:0] header_addr_q;
  logic [LB_ADDR_W:0] next_addr;
  logic [        3:0] words_expected;

  assign next_addr = header_addr_q + 1'b1 + (LB_ADDR_W + 1)'(words_q);
  assign words_expected = header_seen_q ? record_words(ram_rdata) : words_expected_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q        <= 1'b0;
      age_q            <= '0;
      words_q          <= '0;
      words_expected_q <= '0;
      header_addr_q    <= '0;
    end else begin
      words_expected_q <= words_expected;
      if (seq_abort_pending || prog_fetch_done || prog_fetch_error) pending_q <= 1'b0;
      if (header_request && !prog_fetch_error) begin
        pending_q     <= 1'b1;
        age_q         <= '0;
        words_q       <= '0;
        header_addr_q <= {1'b0, ram_addr};
      end else begin
        if (pending_q) age_q <= age_q + 1'b1;
        if (pending_q && fetch_read) words_q <= words_q + 1'b1;
      end
    end
  end

  // SRAM USE
  a_word_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) word_used |-> $past(fetch_read && !ram_we));

  a_no_apb_with_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_prog_cmd_valid && header_request));

  a_no_read_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_abort_pending && fetch_read));

  a_apb_owns_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_prog_cmd_valid |-> ram_en && ram_we == reg_prog_cmd_write && ram_addr == reg_prog_addr);

  a_word_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_used && shadow_read_known_q |-> ram_rdata == shadow_read_q);

  // RECORD ADDRESSES
  a_first_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fetch_first |-> ram_en && !ram_we && ram_addr == seq_start_addr);

  a_next_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fetch_next && !pending_q |-> (next_addr[LB_ADDR_W] ? prog_fetch_error && !ram_en :
      ram_en && !ram_we && ram_addr == next_addr[LB_ADDR_W-1:0] && !prog_fetch_error));

  a_words_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_fetch_done |-> words_q == words_expected);

  a_word_addresses :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_q && !header_request && fetch_read |-> ram_addr == next_addr[LB_ADDR_W-1:0]);

  // FETCH RESULT
  // A header that is not an error gives exactly one done, at the latest ten clocks after its read,
  // unless an abort ends the run first.
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) prog_fetch_done |-> pending_q);

  a_done_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_q && age_q >= 4'(MOST_WORDS) |-> prog_fetch_done || prog_fetch_error);

  a_done_or_error :
  assert property (@(posedge clk) disable iff (!rst_n) !(prog_fetch_done && prog_fetch_error));

  a_error_in_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) prog_fetch_error |-> pending_q || seq_fetch_next);

  a_seed_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_seed_load |-> header_seen_q && pending_q && prog_seed != '0);

  a_zero_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_seen_q && ram_rdata[LB_SIG_W-1:0] == '0 |-> prog_fetch_error && !prog_seed_load);

  // FIRST-PHASE DEFAULTS
  a_start_defaults :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_start |=> prog_weights == '0 && prog_mask == '0 && prog_cells == '0);

  // COVER POINTS
  c_header_only :
  cover property (@(posedge clk) disable iff (!rst_n) prog_fetch_done && header_seen_q);

  c_full_record :
  cover property (@(posedge clk) disable iff (!rst_n) prog_fetch_done && words_q == 4'(MOST_WORDS));

  c_zero_seed :
  cover property (@(posedge clk) disable iff (!rst_n) prog_fetch_error && header_seen_q);

  c_end_of_memory :
  cover property (@(posedge clk) disable iff (!rst_n) prog_fetch_error && !header_seen_q);

  c_apb_read :
  cover property (@(posedge clk) disable iff (!rst_n) reg_prog_cmd_valid && !reg_prog_cmd_write);

  c_abort_in_fetch :
  cover property (@(posedge clk) disable iff (!rst_n)
      seq_abort_pending && word_used && !prog_fetch_done && !prog_fetch_error);

  /* verilator lint_on SYNCASYNCNET */

endmodule

// The sequencer's run state is not visible inside gd_lb_prog, so this check is bound at the top
// and reads the SRAM enable through the instance path.
/* verilator lint_off DECLFILENAME */
module gd_lb_prog_run_chk (
    input logic clk,
    input logic rst_n,
    input logic reg_prog_cmd_valid,
    input logic seq_busy,
    input logic abort_end,  // end cycle of an aborted run
    input logic ram_en
);

  // The reset only disables the property here, it is not flopped.
  /* verilator lint_off SYNCASYNCNET */

  // FETCH INSIDE A RUN
  // Outside APB program accesses the SRAM is read only while a run is active, and not in the end
  // cycle of an aborted run.
  a_read_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_en && !reg_prog_cmd_valid |-> seq_busy && !abort_end);

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on DECLFILENAME */

bind gd_lb_prog gd_lb_prog_chk #(
    .M(M)
) u_lb_prog_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .reg_prog_cmd_valid(reg_prog_cmd_valid),
    .reg_prog_cmd_write(reg_prog_cmd_write),
    .reg_prog_addr     (reg_prog_addr),
    .reg_prog_wdata    (reg_prog_wdata),
    .reg_start         (reg_start),
    .seq_start_addr    (seq_start_addr),
    .seq_fetch_first   (seq_fetch_first),
    .seq_fetch_next    (seq_fetch_next),
    .seq_abort_pending (seq_abort_pending),
    .prog_fetch_done   (prog_fetch_done),
    .prog_fetch_error  (prog_fetch_error),
    .prog_seed_load    (prog_seed_load),
    .prog_seed         (prog_seed),
    .prog_weights      (prog_weights),
    .prog_mask         (prog_mask),
    .prog_cells        (prog_cells),
    .ram_en            (ram_en),
    .ram_we            (ram_we),
    .ram_addr          (ram_addr),
    .ram_rdata         (ram_rdata),
    .header_seen_q     (header_seen_q),
    .word_seen_q       (word_seen_q)
);

bind gd_lbist gd_lb_prog_run_chk u_lb_prog_run_chk (
    .clk               (clk),
    .rst_n             (ctl_rst_n),
    .reg_prog_cmd_valid(reg_prog_cmd_valid),
    .seq_busy          (seq_busy),
    .abort_end         (seq_err_event[LB_ERR_ABORTED]),
    .ram_en            (u_prog.ram_en)
);
