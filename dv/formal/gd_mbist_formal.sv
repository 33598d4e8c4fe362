// Ownership and functional path of the line buffers of the reduced-build memory BIST and repair engine.
module gd_mbist_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        presetn,
    input wire [ 1:0] fn_en,
    input wire [ 1:0] fn_we,
    input wire [ 9:0] fn_addr,
    input wire [71:0] fn_wdata,
    input wire        mb_auto,
    input wire [11:0] paddr,
    input wire        psel,
    input wire        penable,
    input wire        pwrite,
    input wire [31:0] pwdata,
    input wire [ 3:0] pstrb,
    input wire [ 2:0] pprot,
    input wire [ 4:0] watch_addr_in,   // taken in the first cycle and held
    input wire [ 2:0] watch_spare_in,  // taken in the first cycle and held
    input wire [ 5:0] watch_bit_in     // taken in the first cycle and held
);

  localparam integer NMEM = 2;
  localparam integer ADDR_W = 5;
  localparam integer POWER_UP = 3;  // both pins low from the first cycle

  `include "gd_mb_params.vh"

  // Sequencer state codes, as in gd_mb_seq
  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_MARCH = 3'd2;

  // REFERENCE ADDRESS, WORD AND SHIFT
  function automatic [ADDR_W-1:0] address_of;
    input [ADDR_W-1:0] index;
    input down;
    input fast_row;
    reg [ADDR_W-1:0] j;
    begin
      j = down ? MB_WORDS - 1 - index : index;
      address_of = fast_row ? {j[MB_ROW_W-1:0], j[ADDR_W-1:MB_ROW_W]} : j;
    end
  endfunction

  function automatic [MB_PHYS_W-1:0] word_of;
    input [ADDR_W-1:0] addr;
    input [1:0] bg;
    input invert;
    integer b;
    begin
      for (b = 0; b < MB_PHYS_W; b = b + 1) begin
        case (bg)
          MB_BG_SOLID:      word_of[b] = 1'b0;
          MB_BG_CHECKER:    word_of[b] = addr[MB_WORD_SEL_W] ^ b[0];
          MB_BG_ROW_STRIPE: word_of[b] = addr[MB_WORD_SEL_W];
          default:          word_of[b] = b[0];
        endcase
        word_of[b] = word_of[b] ^ invert;
      end
    end
  endfunction

  // Logical bit i goes to the i-th physical column that is not skipped, other columns hold 0.
  // The count is six bits wide, because a 32-bit count slows the solver several times over.
  function automatic [MB_PHYS_W-1:0] spread;
    input [MB_DATA_W-1:0] data;
    input [MB_REP_W-1:0] set;
    integer p;
    reg [MB_COL_W-1:0] next_bit;
    reg skipped;
    begin
      spread   = {MB_PHYS_W{1'b0}};
      next_bit = {MB_COL_W{1'b0}};
      for (p = 0; p < MB_PHYS_W; p = p + 1) begin
        skipped = (set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] == p) ||
            (set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] == p);
        if (!skipped) begin
          if (next_bit < MB_DATA_W) spread[p] = data[next_bit];
          next_bit = next_bit + 1'b1;
        end
      end
    end
  endfunction

  // Physical column of logical bit i, the i-th column that is not skipped
  function automatic [MB_COL_W-1:0] column_of;
    input [MB_COL_W-1:0] index;
    input [MB_REP_W-1:0] set;
    integer p;
    reg [MB_COL_W-1:0] seen;
    reg found;
    reg skipped;
    begin
      column_of = {MB_COL_W{1'b0}};
      seen = {MB_COL_W{1'b0}};
      found = 1'b0;
      for (p = 0; p < MB_PHYS_W; p = p + 1) begin
        skipped = (set[MB_REP_COL0_V] && set[MB_REP_COL0+:MB_COL_W] == p) ||
            (set[MB_REP_COL1_V] && set[MB_REP_COL1+:MB_COL_W] == p);
        if (!skipped && !found) begin
          if (seen == index) begin
            column_of = p;
            found = 1'b1;
          end
          seen = seen + 1'b1;
        end
      end
    end
  endfunction

  // DESIGN UNDER TEST
  wire [NMEM*MB_DATA_W-1:0] fn_rdata;
  wire [          NMEM-1:0] mb_busy;
  wire                      mb_done;
  wire                      mb_pass;
  wire                      pready;
  wire [              31:0] prdata;
  wire                      pslverr;
  wire                      irq;

  gd_mbist #(
      .NMEM  (NMEM),
      .ADDR_W(ADDR_W)
  ) dut (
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

  // POWER-UP AND FUNCTIONAL DOMAIN RESET
  // The domain is in reset from the third clock after rst_n falls to the third clock after it
  // rises. Both pins are low for the first three cycles, and free from then on.
  reg  [         2:0] cycles = 3'd0;
  reg  [         2:0] rst_pins;
  reg  [  ADDR_W-1:0] watch_addr;
  reg  [         2:0] watch_spare;
  reg  [MB_COL_W-1:0] watch_bit;

  wire                checking = cycles >= POWER_UP[2:0];
  wire                up = rst_pins[2];

  always @(posedge clk) begin
    if (cycles != 3'd7) cycles <= cycles + 3'd1;
    rst_pins <= {rst_pins[1:0], rst_n};
    if (cycles == 3'd0) begin
      watch_addr  <= watch_addr_in;
      watch_spare <= watch_spare_in;
      watch_bit   <= watch_bit_in;
    end
  end

  always @(*) begin
    if (!checking) assume (!rst_n && !presetn);
  end

  // TEST OPERATIONS
  // Issued in schedule cycle c, expected at the storage pins in cycle c + 2.
  reg                  op_valid_s1;
  reg                  op_write_s1;
  reg                  op_raw_s1;
  reg  [   ADDR_W-1:0] op_addr_s1;
  reg  [MB_PHYS_W-1:0] op_word_s1;
  reg                  op_valid_s2;
  reg                  op_write_s2;
  reg                  op_raw_s2;
  reg  [   ADDR_W-1:0] op_addr_s2;
  reg  [MB_PHYS_W-1:0] op_word_s2;
  wire [   ADDR_W-1:0] issue_addr;

  assign issue_addr = address_of(dut.seq_op_index, dut.seq_op_down, dut.seq_fast_row);

  always @(posedge clk) begin
    op_valid_s1 <= dut.seq_op_valid;
    op_write_s1 <= dut.seq_op_write;
    op_raw_s1   <= dut.seq_raw;
    op_addr_s1  <= issue_addr;
    op_word_s1  <= word_of(issue_addr, dut.seq_bg, dut.seq_op_invert);
    op_valid_s2 <= op_valid_s1;
    op_write_s2 <= op_write_s1;
    op_raw_s2   <= op_raw_s1;
    op_addr_s2  <= op_addr_s1;
    op_word_s2  <= op_word_s1;
  end

  // SEQUENCER INVARIANTS
  // Operations are issued only in a march state of a run, a run owns exactly the memories it
  // selected and no memory outside it, and the staged set is in use only inside a run. They let
  // the induction discard sequencer states that no reset reaches.
  wire seq_busy = dut.u_seq.busy_q;
  wire [2:0] seq_state = dut.u_seq.state_q;

  always @(*) begin
    if (checking) begin
      p_op_in_march : assert (!dut.seq_op_valid || (seq_state == SEQ_MARCH && seq_busy));
      p_state_in_run : assert (seq_state == SEQ_IDLE || seq_busy);
      p_owned_in_run : assert (dut.seq_owned == 2'b00 || seq_busy);
      p_owned_is_select : assert (!seq_busy || dut.seq_owned == dut.seq_select);
      p_staged_in_run : assert (!dut.seq_use_staged || seq_busy);
    end
  end

  // PER MEMORY
  genvar k;
  generate
    for (k = 0; k < NMEM; k = k + 1) begin : g_own
      wire pin_en = dut.g_mem[k].u_ram.u_sram.g_array.u_ram.ce_in;
      wire pin_we = dut.g_mem[k].u_ram.u_sram.g_array.u_ram.we_in;
      wire [ADDR_W-1:0] pin_addr = dut.g_mem[k].u_ram.u_sram.g_array.u_ram.addr_in;
      wire [MB_MACRO_W-1:0] pin_wdata = dut.g_mem[k].u_ram.u_sram.g_array.u_ram.wd_in;
      wire [MB_MACRO_W-1:0] word = dut.g_mem[k].u_ram.u_sram.g_array.u_ram.mem[watch_addr];
      wire [MB_DATA_W-1:0] spare = dut.g_mem[k].u_ram.spare_q[watch_spare*MB_DATA_W+:MB_DATA_W];
      wire [MB_REP_W-1:0] rep_use = dut.g_mem[k].u_ram.rep_use;
      wire [MB_PHYS_W-1:0] pin_rdata = dut.g_mem[k].u_ram.u_sram.g_array.u_ram.rd_out[MB_PHYS_W-1:0];
      wire [MB_DATA_W*8-1:0] spare_rows = dut.g_mem[k].u_ram.spare_q;
      wire busy = mb_busy[k];
      wire fn_write = fn_en[k] && fn_we[k];
      wire test_write = op_valid_s2 && op_write_s2;
      wire [MB_MACRO_W-1:0] test_wdata = {
        1'b0, op_raw_s2 ? op_word_s2 : spread(op_word_s2[MB_DATA_W-1:0], rep_use)
      };

      // Owned access at the pins
      wire test_access = pin_en == op_valid_s2 && (!op_valid_s2 || (pin_we == op_write_s2 &&
          pin_addr == op_addr_s2 && (!pin_we || pin_wdata == test_wdata)));

      // Watched words and the test write of the cycle before
      reg owned_q = 1'b0;
      reg [MB_MACRO_W-1:0] word_q;
      reg [MB_DATA_W-1:0] spare_q;
      reg word_write_q;
      reg spare_write_q;
      reg [MB_MACRO_W-1:0] word_data_q;
      reg [MB_DATA_W-1:0] spare_data_q;

      always @(posedge clk) begin
        owned_q       <= checking && up && busy;
        word_q        <= word;
        spare_q       <= spare;
        word_write_q  <= test_write && op_addr_s2 == watch_addr;
        spare_write_q <= test_write && !op_raw_s2 && op_addr_s2[1:0] == watch_spare[1:0];
        word_data_q   <= test_wdata;
        spare_data_q  <= op_word_s2[MB_DATA_W-1:0];
      end

      wire word_kept = word == word_q || (word_write_q && word == word_data_q);
      wire spare_kept = spare == spare_q || (spare_write_q && spare == spare_data_q);

      always @(*) begin
        if (checking && up && busy) begin
          p_owned_access_is_test : assert (test_access);
          p_functional_write_dropped : assert (!(fn_write && !test_write && pin_en && pin_we));
        end
        if (owned_q) begin
          p_owned_word : assert (word_kept);
          p_owned_spare : assert (spare_kept);
        end
        if (checking && !up) begin
          p_reset_frees : assert (!busy && !pin_en);
        end
      end

      a_owned_access_is_test :
      assert property (@(posedge clk) !(checking && up && busy) || test_access);

      a_owned_word :
      assert property (@(posedge clk) !owned_q || word_kept);

      a_owned_spare :
      assert property (@(posedge clk) !owned_q || spare_kept);

      // Functional request through the live set
      wire [MB_REP_W-1:0] live = dut.rep_live[k*MB_REP_W+:MB_REP_W];
      wire [ADDR_W-1:0] fn_addr_k = fn_addr[k*ADDR_W+:ADDR_W];
      wire [MB_DATA_W-1:0] fn_wdata_k = fn_wdata[k*MB_DATA_W+:MB_DATA_W];
      wire [MB_DATA_W-1:0] fn_rdata_k = fn_rdata[k*MB_DATA_W+:MB_DATA_W];
      wire [MB_ROW_W-1:0] fn_row = fn_addr_k[ADDR_W-1:MB_WORD_SEL_W];
      wire fn_match0 = live[MB_REP_ROW0_V] && live[MB_REP_ROW0+:MB_ROW_W] == fn_row;
      wire fn_match1 = live[MB_REP_ROW1_V] && live[MB_REP_ROW1+:MB_ROW_W] == fn_row;
      wire fn_hit = fn_match0 || fn_match1;
      wire [2:0] fn_slot = {!fn_match0, fn_addr_k[MB_WORD_SEL_W-1:0]};  // entry 0 first
      wire fn_access = pin_en == fn_en[k] && (!pin_en || (pin_we == fn_we[k] &&
          pin_addr == fn_addr_k && (!pin_we || pin_wdata == {1'b0, spread(
          fn_wdata_k, live
      )})));

      // Functional spare write and read of the cycle before, and the read of two cycles before
      reg free_q = 1'b0;
      reg fn_spare_write_q;
      reg [MB_DATA_W-1:0] fn_spare_data_q;
      reg fn_read_s1 = 1'b0;
      reg fn_read_s2 = 1'b0;
      reg fn_hit_s1;
      reg fn_hit_s2;
      reg [MB_DATA_W-1:0] fn_spare_s1;
      reg [MB_DATA_W-1:0] fn_spare_s2;
      reg [MB_REP_W-1:0] fn_set_s1;
      reg [MB_REP_W-1:0] fn_set_s2;
      reg [MB_PHYS_W-1:0] pin_rdata_s2;

      always @(posedge clk) begin
        free_q           <= checking && !busy;
        fn_spare_write_q <= up && fn_write && fn_hit && fn_slot == watch_spare;
        fn_spare_data_q  <= fn_wdata_k;
        fn_read_s1       <= checking && up && !busy && fn_en[k] && !fn_we[k];
        fn_hit_s1        <= fn_hit;
        fn_spare_s1      <= spare_rows[fn_slot*MB_DATA_W+:MB_DATA_W];
        fn_set_s1        <= live;
        fn_read_s2       <= fn_read_s1 && up;
        fn_hit_s2        <= fn_hit_s1;
        fn_spare_s2      <= fn_spare_s1;
        fn_set_s2        <= fn_set_s1;
        pin_rdata_s2     <= pin_rdata;
      end

      wire fn_spare_kept = fn_spare_write_q ? spare == fn_spare_data_q : spare == spare_q;
      // The read data is compared at one watched bit, because comparing all 36 bits makes the
      // proof about half again as long.
      wire watch_read = fn_read_s2 && up && watch_bit < MB_DATA_W;
      wire fn_read_expect = fn_hit_s2 ? fn_spare_s2[watch_bit] : pin_rdata_s2[column_of(
          watch_bit, fn_set_s2
      )];
      wire fn_read_bit = fn_rdata_k[watch_bit];

      always @(*) begin
        if (checking && up && !busy) begin
          p_free_access_is_functional : assert (fn_access);
        end
        if (free_q) begin
          p_free_spare : assert (fn_spare_kept);
        end
        if (watch_read) begin
          p_free_read_data : assert (fn_read_bit == fn_read_expect);
        end
      end

      a_free_access_is_functional :
      assert property (@(posedge clk) !(checking && up && !busy) || fn_access);

      a_free_spare :
      assert property (@(posedge clk) !free_q || fn_spare_kept);

      a_free_read_data :
      assert property (@(posedge clk) !watch_read || fn_read_bit == fn_read_expect);

      // REACH
      always @(*) begin
        if (checking && up && busy) begin
          c_functional_write : cover (fn_write);
          c_test_write : cover (pin_en && pin_we);
          c_functional_meets_test_write : cover (fn_write && pin_en && pin_we);
          c_functional_write_alone : cover (fn_write && !pin_en);
        end
        if (owned_q) begin
          c_word_written : cover (word != word_q);
          c_spare_written : cover (spare != spare_q);
        end
        if (checking && up && !busy) begin
          c_free_write_row_and_column :
          cover (fn_write && fn_hit && (live[MB_REP_COL0_V] || live[MB_REP_COL1_V]));
        end
        if (free_q) begin
          c_free_spare_written : cover (fn_spare_write_q && spare != spare_q);
        end
        if (fn_read_s2 && up) begin
          c_free_read_spare_row : cover (fn_hit_s2 && fn_rdata_k != {MB_DATA_W{1'b0}});
          c_free_read_shifted :
          cover (!fn_hit_s2 && fn_set_s2[MB_REP_COL0_V] && fn_rdata_k != {MB_DATA_W{1'b0}});
        end
      end
    end
  endgenerate

endmodule
