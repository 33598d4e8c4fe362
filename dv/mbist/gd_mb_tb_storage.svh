  localparam integer WORDS = 1 << $bits(addr_in);

  int slot;

  initial slot = gd_mb_tb_pkg::register_storage($sformatf("%m"), WORDS);

  // ACCESS
  // rd_out is defined only on the clock after a read, as in the macro.
  always @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= gd_mb_tb_pkg::storage_access(slot, 1'b0, int'(addr_in), wd_in);
    else begin
      if (ce_in) void'(gd_mb_tb_pkg::storage_access(slot, 1'b1, int'(addr_in), wd_in));
      rd_out <= {$urandom, $urandom} >> 25;
    end
  end
