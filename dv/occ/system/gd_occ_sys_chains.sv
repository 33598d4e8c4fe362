module gd_occ_sys_chains #(
    parameter integer M = 9,
    parameter integer NDOM = 4
) (
    input  logic              clk,
    input  logic [  NDOM-1:0] dom_clk,
    input  logic [  NDOM-1:0] dom_scan_en,
    input  logic [(1<<M)-2:0] scan_in,
    input  logic              occ_cond_so,
    input  logic              occ_capture_ack,
    output logic [(1<<M)-2:0] scan_out
);

  localparam integer NCH = (1 << M) - 1;
  localparam integer MAX_LEN = 8192;
  localparam integer MAX_ITEMS = 4096;
  localparam integer COND_CELLS = NDOM * 4;
  localparam realtime HOLD = 0.1;  // scan_out follows a clk edge after this delay
  localparam realtime CLK_HALF = 1.39;

  typedef logic [NCH-1:0] word_t;

  // CHAIN STATE
  // Bit j of position p is at chain_mem[(head[domain of j] + p) % length].
  word_t chain_mem[MAX_LEN];
  word_t before_mem[MAX_LEN];  // state at the start of the current time step
  int head[NDOM];
  int before_head[NDOM];
  realtime before_time;
  bit before_valid;
  int length;
  int active;

  // DOMAINS AND THE CONDITION CHAIN
  int domain_of[NCH];
  word_t domain_bits[NDOM];
  int cond_chain;  // chain whose first COND_CELLS positions are the clock controller's flops
  int cond_known;  // shifts since the condition positions were last cleared
  word_t scan_in_word;
  logic cond_so_held;
  logic [NDOM-1:0] scan_en_held;
  realtime clk_fall;

  // FAULT ITEMS
  word_t x_source;
  word_t stuck_zero;
  word_t stuck_one;
  logic [63:0] flips[MAX_ITEMS];
  int flip_count;

  // COUNTS
  int pattern;
  int shifts[NDOM];
  int pulses[NDOM];  // capture edges since the last acknowledge
  int violations;
  bit checking;

  initial begin
    length = 1;
    active = NCH;
    cond_chain = -1;
    cond_known = 0;
    x_source = '0;
    stuck_zero = '0;
    stuck_one = '0;
    flip_count = 0;
    pattern = 0;
    violations = 0;
    checking = 1'b0;
    before_valid = 1'b0;
    before_time = 0;
    clk_fall = -1.0;
    scan_out = '0;
    scan_in_word = '0;
    cond_so_held = 1'b0;
    scan_en_held = '0;
    for (int d = 0; d < NDOM; d++) begin
      head[d] = 0;
      shifts[d] = 0;
      pulses[d] = 0;
      domain_bits[d] = '0;
    end
    for (int j = 0; j < NCH; j++) begin
      domain_of[j] = j * NDOM / NCH;
      domain_bits[domain_of[j]][j] = 1'b1;
    end
    for (int p = 0; p < MAX_LEN; p++) chain_mem[p] = '0;
  end

  function automatic void violation(input string text);
    violations++;
    if (violations <= 8) $display("ERROR chains: %s at %0t", text, $time);
  endfunction

  // GEOMETRY AND MAP
  // Chains restart at zero whenever the length changes.
  function automatic void set_geometry(input int new_length, input int new_active);
    if (new_length != length) begin
      for (int p = 0; p < MAX_LEN; p++) chain_mem[p] = '0;
      for (int d = 0; d < NDOM; d++) head[d] = 0;
      cond_known = 0;
    end
    length = new_length;
    active = new_active;
    before_valid = 1'b0;
  endfunction

  function automatic int load_map(input string file_name);
    logic [3:0] lines[NCH];
    if (count_lines(file_name) != NCH) begin
      violation($sformatf("%s does not have %0d lines", file_name, NCH));
      return -1;
    end
    $readmemh(file_name, lines, 0, NCH - 1);
    for (int d = 0; d < NDOM; d++) domain_bits[d] = '0;
    for (int j = 0; j < NCH; j++) begin
      if (int'(lines[j]) >= NDOM) begin
        violation($sformatf("%s puts chain %0d in domain %0d", file_name, j, lines[j]));
        return -1;
      end
      domain_of[j] = int'(lines[j]);
      domain_bits[domain_of[j]][j] = 1'b1;
    end
    for (int d = 1; d < NDOM; d++) begin
      if (head[d] != head[0]) violation("domain map changed while the domains are out of step");
    end
    return 0;
  endfunction

  function automatic void clear_faults();
    x_source   = '0;
    stuck_zero = '0;
    stuck_one  = '0;
    flip_count = 0;
  endfunction

  // ITEM LIST
  function automatic int load_items(input string file_name);
    logic [63:0] items[MAX_ITEMS];
    int count;
    int lines;
    lines = count_lines(file_name);
    if (lines < 1 || lines > MAX_ITEMS) begin
      violation($sformatf("%s has %0d lines", file_name, lines));
      return -1;
    end
    for (int i = 0; i < MAX_ITEMS; i++) items[i] = '0;
    $readmemh(file_name, items, 0, lines - 1);
    clear_faults();
    count = 0;
    for (int i = 0; i < lines; i++) begin
      if (items[i] == 64'h0) break;
      if (i == lines - 1) begin
        violation($sformatf("%s has no terminating zero line", file_name));
        return -1;
      end
      count++;
      if (int'(items[i][8:0]) >= NCH) begin
        violation($sformatf("%s line %0d names chain %0d", file_name, i, items[i][8:0]));
        return -1;
      end
      case (items[i][63:60])
        4'd1: x_source[int'(items[i][8:0])] = 1'b1;
        4'd2: stuck_zero[int'(items[i][8:0])] = 1'b1;
        4'd3: stuck_one[int'(items[i][8:0])] = 1'b1;
        4'd4: begin
          flips[flip_count] = items[i];
          flip_count++;
        end
        default: begin
          violation($sformatf("%s line %0d has unknown type %0d", file_name, i, items[i][63:60]));
          return -1;
        end
      endcase
    end
    return count;
  endfunction

  function automatic int count_lines(input string file_name);
    int handle;
    int lines;
    string text;
    handle = $fopen(file_name, "r");
    if (handle == 0) return -1;
    lines = 0;
    while ($fgets(
        text, handle
    ) > 0) begin
      if (text.len() > 0 && text[0] != "\n" && text[0] != "\r") lines++;
    end
    $fclose(handle);
    return lines;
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

  // SAME-INSTANT READS
  // Every domain edge of one time step reads the chains as they were before
  // that step, as flops would, so the first change of a step saves them.
  function automatic void save_before();
    if (before_valid && before_time == $realtime) return;
    for (int p = 0; p < length; p++) before_mem[p] = chain_mem[p];
    for (int d = 0; d < NDOM; d++) before_head[d] = head[d];
    before_time  = $realtime;
    before_valid = 1'b1;
  endfunction

  // Position p of every chain, each from its own domain's head.
  function automatic word_t row_before(input int p);
    word_t row;
    row = '0;
    for (int d = 0; d < NDOM; d++)
      row |= before_mem[(before_head[d] + p) % length] & domain_bits[d];
    return row;
  endfunction

  // SHIFT
  function automatic void shift(input int d);
    int slot;
    save_before();
    head[d] = (head[d] + length - 1) % length;
    chain_mem[head[d]] = (chain_mem[head[d]] & ~domain_bits[d]) | (scan_in_word & domain_bits[d]);
    if (cond_chain >= 0 && domain_of[cond_chain] == d && length > COND_CELLS) begin
      // The first model cell takes the tail of the clock controller's own
      // chain, which the condition positions mirror.
      slot = (head[d] + COND_CELLS) % length;
      if (checking && cond_known >= COND_CELLS && chain_mem[slot][cond_chain] !== cond_so_held)
        violation($sformatf("occ_cond_so is %b, the condition chain holds %b", cond_so_held,
                            chain_mem[slot][cond_chain]));
      chain_mem[slot][cond_chain] = cond_so_held;
      if (cond_known < COND_CELLS) cond_known++;
    end
    shifts[d]++;
  endfunction

  // CAPTURE FUNCTION
  // Position p holds the bit of shift L - 1 - p, which leaves at that unload
  // cycle. The condition positions hold.
  function automatic void capture(input int d);
    word_t write;
    word_t bits;
    word_t captured;
    int slot;
    save_before();
    for (int p = 0; p < length; p++) begin
      write = domain_bits[d];
      for (int j = active; j < NCH; j++) write[j] = 1'b0;
      if (cond_chain >= 0 && p < COND_CELLS) write[cond_chain] = 1'b0;
      bits = row_before(p);
      captured = bits ^ rotate_down(bits, 1) ^ rotate_down(bits, 3) ^ seven_mask(length - 1 - p);
      slot = (head[d] + p) % length;
      chain_mem[slot] = (chain_mem[slot] & ~write) | (captured & write);
    end
    pulses[d]++;
  endfunction

  // Flips belong to the pattern and are applied once the acknowledge rises,
  // after every pulse of the capture.
  function automatic void apply_flips();
    for (int i = 0; i < flip_count; i++) begin
      if (int'(flips[i][41:22]) == pattern && int'(flips[i][21:9]) < length) begin
        int chain;
        int slot;
        chain = int'(flips[i][8:0]);
        slot  = (head[domain_of[chain]] + length - 1 - int'(flips[i][21:9])) % length;
        if (chain == cond_chain && length - 1 - int'(flips[i][21:9]) < COND_CELLS)
          violation($sformatf("flip of chain %0d lands in the condition chain", chain));
        chain_mem[slot][chain] = ~chain_mem[slot][chain];
      end
    end
    pattern++;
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

  function automatic word_t tails();
    word_t tail;
    word_t random_mask;
    tail = '0;
    for (int d = 0; d < NDOM; d++) tail |= chain_mem[(head[d]+length-1)%length] & domain_bits[d];
    random_mask = x_source;
    for (int j = active; j < NCH; j++) random_mask[j] = 1'b1;
    return (tail & ~random_mask & ~stuck_zero & ~stuck_one) |
        (random_word() & random_mask & ~stuck_zero & ~stuck_one) | stuck_one;
  endfunction

  // INPUTS OF THE CYCLE
  // A gated shift edge comes with the clk edge, so the heads, the condition
  // chain tail and the scan enables are taken as they were in the middle of
  // the cycle that edge ends.
  always @(negedge clk) begin
    scan_in_word = scan_in;
    cond_so_held = occ_cond_so;
    scan_en_held = dom_scan_en;
    clk_fall = $realtime;
  end

  // The tails follow a shift edge after HOLD, as hold time would give. An
  // at-speed capture edge shows at the next clk edge, because a tail that
  // changed on a clk edge would race the codec's flops.
  always @(posedge clk) begin
    #(HOLD);
    scan_out = tails();
  end

  bit ack_previous;
  initial ack_previous = 1'b0;
  always @(negedge clk) begin
    if (occ_capture_ack === 1'b1 && !ack_previous) apply_flips();
    ack_previous = occ_capture_ack === 1'b1;
  end

  // DOMAIN EDGES
  genvar g;
  generate
    for (g = 0; g < NDOM; g = g + 1) begin : g_domain
      always @(posedge dom_clk[g]) begin
        bit with_clk;
        logic enable;
        with_clk = clk === 1'b1 && clk_fall >= 0 && ($realtime - clk_fall - CLK_HALF) < 0.0005 &&
            ($realtime - clk_fall - CLK_HALF) > -0.0005;
        enable = with_clk ? scan_en_held[g] : dom_scan_en[g];
        if (!checking) begin
        end else if (enable === 1'b1) begin
          if (!with_clk) violation($sformatf("domain %0d shifts on an edge away from clk", g));
          shift(g);
        end else if (enable === 1'b0) begin
          capture(g);
        end else begin
          violation($sformatf("dom_scan_en[%0d] is %b at an edge", g, enable));
        end
      end
    end
  endgenerate

endmodule
