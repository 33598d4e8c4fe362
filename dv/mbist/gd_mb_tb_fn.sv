module gd_mb_tb_fn #(
    parameter integer NMEM   = 4,
    parameter integer ADDR_W = 11
) (
    input logic clk,
    input logic rst_n,
    input logic [NMEM-1:0] mb_busy,

    output logic [       NMEM-1:0] fn_en,
    output logic [       NMEM-1:0] fn_we,
    output logic [NMEM*ADDR_W-1:0] fn_addr,
    output logic [    NMEM*36-1:0] fn_wdata,
    input  logic [    NMEM*36-1:0] fn_rdata
);

  import gd_mb_tb_pkg::*;

  localparam int WORDS = 1 << ADDR_W;
  localparam int SLOTS = 16;  // cycles kept in the per-cycle records

  typedef struct {
    int cycle;
    bit write;
    int address;
    logic [35:0] data;
    bit scripted;  // the read data is given, not taken from the scoreboard
  } request_t;

  // SCOREBOARD
  // A word is known when its generation is the memory's current one, so a
  // whole memory is forgotten in one step when a run or a repair moves it.
  logic [35:0] model[NMEM][WORDS];
  int generation[NMEM][WORDS];
  int current[NMEM];

  // REQUESTS AND TRAFFIC
  request_t pending[NMEM][$];
  int traffic_percent[NMEM];  // random accesses per hundred cycles, 0 for none
  int traffic_words[NMEM];  // random addresses below this

  // PER-CYCLE RECORDS, indexed by cycle % SLOTS
  bit driven[NMEM][SLOTS];
  request_t driven_request[NMEM][SLOTS];
  bit accepted[NMEM][SLOTS];  // served, so it reaches the storage pins in its cycle
  bit expect_valid[NMEM][SLOTS];  // fn_rdata is checked against expect_data
  bit expect_known[NMEM][SLOTS];
  logic [35:0] expect_data[NMEM][SLOTS];
  int expect_from[NMEM][SLOTS];

  // COUNTS
  int served[NMEM];
  int dropped[NMEM];
  int ignored[NMEM];
  int reads_checked[NMEM];
  bit checking;  // fn_rdata is compared from the first powered cycle
  logic [3:0] rst_pins;  // [i] is the pin in cycle t - 1 - i

  initial begin
    fn_en = '0;
    fn_we = '0;
    fn_addr = '0;
    fn_wdata = '0;
    checking = 1'b0;
    rst_pins = '0;
    for (int k = 0; k < NMEM; k++) begin
      current[k] = 1;
      traffic_percent[k] = 0;
      traffic_words[k] = WORDS;
      for (int a = 0; a < WORDS; a++) generation[k][a] = 0;
      for (int s = 0; s < SLOTS; s++) begin
        driven[k][s] = 1'b0;
        accepted[k][s] = 1'b0;
        expect_valid[k][s] = 1'b0;
      end
    end
    clear_counts();
  end

  function automatic void clear_counts();
    for (int k = 0; k < NMEM; k++) begin
      served[k] = 0;
      dropped[k] = 0;
      ignored[k] = 0;
      reads_checked[k] = 0;
    end
  endfunction

  function automatic void forget(input int k);
    current[k]++;
  endfunction

  function automatic bit known(input int k, input int address);
    return generation[k][address] == current[k];
  endfunction

  function automatic void request(input int k, input int when, input bit write, input int address,
                                  input logic [35:0] data, input bit scripted);
    request_t entry;
    entry.cycle = when;
    entry.write = write;
    entry.address = address;
    entry.data = data;
    entry.scripted = scripted;
    if (pending[k].size() > 0 && pending[k][$].cycle >= when)
      fail($sformatf("memory %0d: functional access in cycle %0d out of order", k, when));
    pending[k].push_back(entry);
  endfunction

  function automatic bit idle();
    for (int k = 0; k < NMEM; k++) if (pending[k].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // DRIVE
  // At the edge that begins cycle + 1.
  always @(posedge clk) begin
    for (int k = 0; k < NMEM; k++) begin
      request_t entry;
      bit active;
      int slot;
      slot   = (cycle + 1) % SLOTS;
      active = 1'b0;
      while (pending[k].size() > 0 && pending[k][0].cycle <= cycle) begin
        fail($sformatf(
             "memory %0d: functional access for cycle %0d posted late", k, pending[k][0].cycle));
        void'(pending[k].pop_front());
      end
      if (pending[k].size() > 0 && pending[k][0].cycle == cycle + 1) begin
        entry  = pending[k].pop_front();
        active = 1'b1;
      end else if (traffic_percent[k] > 0 && $urandom_range(99) < traffic_percent[k]) begin
        entry.cycle = cycle + 1;
        entry.write = $urandom_range(1);
        entry.address = $urandom_range(traffic_words[k] - 1);
        entry.data = {$urandom_range(15), $urandom};
        entry.scripted = 1'b0;
        active = 1'b1;
      end
      driven[k][slot] = active;
      driven_request[k][slot] = entry;
      fn_en[k] <= active;
      fn_we[k] <= active && entry.write;
      fn_addr[k*ADDR_W+:ADDR_W] <= active ? ADDR_W'(entry.address) : '0;
      fn_wdata[k*36+:36] <= active && entry.write ? entry.data : '0;
    end
  end

  // CHECK
  // In the middle of cycle t: the read data of t, then the access of t.
  always @(negedge clk) begin
    bit in_reset;
    in_reset = rst_pins[2] == 1'b0;
    for (int k = 0; k < NMEM; k++) begin
      int slot;
      logic [35:0] seen;
      slot = cycle % SLOTS;
      seen = fn_rdata[k*36+:36];
      if (checking) begin
        if (expect_valid[k][slot]) begin
          if (expect_known[k][slot] && seen !== expect_data[k][slot])
            fail($sformatf(
                 "memory %0d: fn_rdata 0x%09x for the read of cycle %0d, expected 0x%09x",
                 k,
                 seen,
                 expect_from[k][slot],
                 expect_data[k][slot]
                 ));
          if (expect_known[k][slot]) reads_checked[k]++;
        end else if (seen !== '0)
          fail($sformatf("memory %0d: fn_rdata 0x%09x outside a read's data cycle", k, seen));
      end
      expect_valid[k][slot] = 1'b0;
      accepted[k][slot] = 1'b0;

      if (driven[k][slot]) begin
        request_t entry;
        int later;
        entry = driven_request[k][slot];
        later = (cycle + 2) % SLOTS;
        if (fn_en[k] !== 1'b1 || fn_we[k] !== entry.write)
          fail($sformatf("memory %0d: functional pins differ from the request", k));
        if (in_reset) ignored[k]++;
        else if (mb_busy[k] === 1'b1) dropped[k]++;
        else begin
          served[k]++;
          accepted[k][slot] = 1'b1;
          if (entry.write && !entry.scripted) begin
            model[k][entry.address] = entry.data;
            generation[k][entry.address] = current[k];
          end
        end
        if (!entry.write && entry.scripted) begin
          expect_valid[k][later] = 1'b1;
          expect_known[k][later] = 1'b1;
          expect_data[k][later]  = entry.data;
          expect_from[k][later]  = cycle;
        end else if (!entry.write && accepted[k][slot]) begin
          // Data that falls due inside a functional reset is not predicted.
          expect_valid[k][later] = 1'b1;
          expect_known[k][later] = known(k, entry.address) && rst_pins[1:0] == 2'b11;
          expect_data[k][later]  = model[k][entry.address];
          expect_from[k][later]  = cycle;
        end
      end else if (fn_en[k] !== 1'b0) fail($sformatf("memory %0d: fn_en without a request", k));

      // A run rewrites the memory.
      if (mb_busy[k] === 1'b1) forget(k);
    end
  end

  always @(posedge clk) rst_pins <= {rst_pins[2:0], rst_n};

  // DIRECT ACCESSES
  // Blocking, for tests: the access is placed in the next free cycle.
  task automatic write_word(input int k, input int address, input logic [35:0] data);
    request(k, next_cycle(k), 1'b1, address, data, 1'b0);
  endtask

  task automatic read_word(input int k, input int address);
    request(k, next_cycle(k), 1'b0, address, '0, 1'b0);
  endtask

  function automatic int next_cycle(input int k);
    int when;
    when = cycle + 2;
    if (pending[k].size() > 0 && pending[k][$].cycle >= when) when = pending[k][$].cycle + 1;
    return when;
  endfunction

endmodule
