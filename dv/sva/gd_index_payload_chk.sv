// Bound checker of the index decoder's payload assembly.
module gd_index_payload_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       pay_load,
    input wire       pay_step,
    input wire [8:0] left_q,
    input wire [4:0] slot_q,
    input wire [4:0] pay_chunk_len
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET STATE
  // Every literal or write item raises pay_load before its first chunk, so a wrong reset value
  // of the chunk count is seen only here.
  reg loaded_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (pay_load) loaded_q <= 1'b1;
  end

  a_chunk_count_reset :
  assert property (!loaded_q |-> left_q == 9'd0 && slot_q == 5'd0 && pay_chunk_len == 5'd0);

  a_step_after_load :
  assert property (pay_step |-> loaded_q && !pay_load);

endmodule

bind gd_index_payload gd_index_payload_chk u_index_payload_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pay_load     (pay_load),
    .pay_step     (pay_step),
    .left_q       (left_q),
    .slot_q       (slot_q),
    .pay_chunk_len(pay_chunk_len)
);
