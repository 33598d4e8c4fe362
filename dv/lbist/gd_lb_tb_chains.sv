module gd_lb_tb_chains #(
    parameter integer M = 9
) (
    input  logic              clk,
    input  logic              checked,     // the controller has left its power-up state
    input  logic              shift_en,
    input  logic [(1<<M)-2:0] scan_in,
    input  logic              capture_pulse,
    input  logic              capture_req,
    input  logic              capture_ack,
    output logic [(1<<M)-2:0] scan_out
);

  localparam integer NCH = (1 << M) - 1;
  localparam integer MAX_LEN = 8192;
  localparam integer MAX_ITEMS = 1024;
  localparam integer MAX_CELLS = 256;

  typedef logic [NCH-1:0] word_t;

  word_t chain_mem[MAX_LEN];  // position p of the chains at chain_mem[(head + p) % length]
  int head;
  int length;
  int active;
  int unload_cycle;  // shifts since the last capture

  // FAULTS
  word_t x_source;
  word_t stuck_zero;
  word_t stuck_one;
  int cell_chain[MAX_CELLS];
  int cell_cycle[MAX_CELLS];
  int cell_count;
  int flip_chain[MAX_CELLS];
  int flip_cycle[MAX_CELLS];
  int flip_count;

  int shifts;
  int captures;
  int violations;

  initial begin
    head = 0;
    length = 1;
    active = NCH;
    unload_cycle = 0;
    x_source = '0;
    stuck_zero = '0;
    stuck_one = '0;
    cell_count = 0;
    flip_count = 0;
    shifts = 0;
    captures = 0;
    violations = 0;
    scan_out = '0;
    for (int p = 0; p < MAX_LEN; p++) chain_mem[p] = '0;
  end

  function automatic void violation(input string text);
    violations++;
    if (violations <= 8) $display("ERROR chains: %s at %0t", text, $time);
  endfunction

  function automatic void set_geometry(input int new_length, input int new_active);
    if (new_length < 1 || new_length > MAX_LEN) begin
      violation($sformatf("chain length %0d out of range", new_length));
      return;
    end
    for (int p = 0; p < MAX_LEN; p++) chain_mem[p] = '0;
    head = 0;
    unload_cycle = 0;
    length = new_length;
    active = new_active;
  endfunction

  function automatic void clear_faults();
    x_source   = '0;
    stuck_zero = '0;
    stuck_one  = '0;
    cell_count = 0;
    flip_count = 0;
  endfunction

  // Fault items end at the first zero line.
  function automatic int load_faults(input string file_name);
    logic [63:0] items[MAX_ITEMS];
    int count;
    int chain;
    for (int i = 0; i < MAX_ITEMS; i++) items[i] = '0;
    $readmemh(file_name, items);
    clear_faults();
    count = 0;
    for (int i = 0; i < MAX_ITEMS; i++) begin
      if (items[i] == 64'h0) return count;
      chain = int'(items[i][8:0]);
      if (chain >= NCH) begin
        violation($sformatf("%s line %0d names chain %0d", file_name, i, chain));
        return -1;
      end
      case (items[i][63:60])
        4'd1: x_source[chain] = 1'b1;
        4'd2: stuck_zero[chain] = 1'b1;
        4'd3: stuck_one[chain] = 1'b1;
        4'd5: begin
          if (cell_count == MAX_CELLS) begin
            violation($sformatf("%s has more than %0d X cells", file_name, MAX_CELLS));
            return -1;
          end
          cell_chain[cell_count] = chain;
          cell_cycle[cell_count] = int'(items[i][21:9]);
          cell_count++;
        end
        4'd6: begin
          if (flip_count == MAX_CELLS) begin
            violation($sformatf("%s has more than %0d inverted cells", file_name, MAX_CELLS));
            return -1;
          end
          flip_chain[flip_count] = chain;
          flip_cycle[flip_count] = int'(items[i][21:9]);
          flip_count++;
        end
        default: begin
          violation($sformatf("%s line %0d has unknown kind %0d", file_name, i, items[i][63:60]));
          return -1;
        end
      endcase
      count++;
    end
    violation($sformatf("%s has no terminating zero line", file_name));
    return -1;
  endfunction

  function automatic word_t rotate_down(input word_t value, input int amount);
    word_t result;
    result = '0;
    for (int j = 0; j < active; j++) result[j] = value[(j+amount)%active];
    return result;
  endfunction

  function automatic word_t seven_mask(input int cycle);
    word_t result;
    result = '0;
    for (int j = 0; j < active; j++) result[j] = ((5 * j + 3 * cycle) % 7) == 0;
    return result;
  endfunction

  // CAPTURE FUNCTION
  // Position p holds the bit that leaves at unload cycle L - 1 - p. Chains at
  // or above N keep their contents, their tails are random anyway.
  function automatic void capture();
    word_t masks[7];
    word_t keep;
    for (int r = 0; r < 7; r++) masks[r] = seven_mask(r);
    keep = '0;
    for (int j = 0; j < active; j++) keep[j] = 1'b1;
    for (int p = 0; p < length; p++) begin
      int slot;
      word_t bits;
      slot = (head + p) % length;
      bits = chain_mem[slot] & keep;
      chain_mem[slot] = (bits ^ rotate_down(bits, 1) ^ rotate_down(bits, 3) ^
                         masks[(length-1-p)%7]) | (chain_mem[slot] & ~keep);
    end
    unload_cycle = 0;
    captures++;
  endfunction

  function automatic word_t random_word();
    word_t result;
    for (int b = 0; b < NCH; b += 32) begin
      logic [31:0] chunk;
      chunk = $urandom;
      for (int i = 0; i < 32 && b + i < NCH; i++) result[b+i] = chunk[i];
    end
    return result;
  endfunction

  // SHIFT AND TAIL
  always @(posedge clk) begin
    word_t tail;
    word_t random_mask;
    if (shift_en === 1'b1) begin
      if (checked && (capture_req === 1'b1 || capture_ack === 1'b1))
        violation("chains shift during a capture handshake");
      if (checked && capture_pulse) violation("shift and capture on one clock");
      head = (head + length - 1) % length;
      chain_mem[head] = scan_in;
      shifts++;
      unload_cycle++;
    end else if (checked && shift_en !== 1'b0) begin
      violation($sformatf("shift_en is %b", shift_en));
    end
    if (capture_pulse) capture();

    tail = chain_mem[(head+length-1)%length];
    for (int i = 0; i < flip_count; i++)
      if (flip_cycle[i] == unload_cycle) tail[flip_chain[i]] = ~tail[flip_chain[i]];
    random_mask = x_source;
    for (int j = active; j < NCH; j++) random_mask[j] = 1'b1;
    for (int i = 0; i < cell_count; i++)
      if (cell_cycle[i] == unload_cycle) random_mask[cell_chain[i]] = 1'b1;
    scan_out <= (tail & ~random_mask & ~stuck_zero & ~stuck_one) |
        (random_word() & random_mask & ~stuck_zero & ~stuck_one) | stuck_one;
  end

endmodule
