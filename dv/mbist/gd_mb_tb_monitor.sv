module gd_mb_tb_monitor #(
    parameter integer NMEM = 4
) (
    input logic            clk,
    input logic            powered,
    input logic [NMEM-1:0] mb_busy,
    input logic            mb_done,
    input logic            mb_pass,
    input logic            irq
);

  import gd_mb_tb_pkg::*;

  // EXPECTED VALUES
  // A list of changes, each with the values from its cycle on, checked in
  // every cycle while enabled. irq is compared only where a change gives it.
  outputs_t changes[$];
  outputs_t now;
  bit checking;
  int errors;

  initial begin
    checking = 1'b0;
    errors   = 0;
  end

  function automatic void expect_change(input int when, input logic [7:0] busy, input bit done,
                                        input bit pass);
    outputs_t entry;
    entry.cycle = when;
    entry.busy = busy;
    entry.done = done;
    entry.pass = pass;
    entry.irq = 1'b0;
    entry.irq_known = 1'b0;
    add(entry);
  endfunction

  function automatic void add(input outputs_t entry);
    if (changes.size() > 0 && changes[$].cycle > entry.cycle)
      fail($sformatf("output change for cycle %0d listed out of order", entry.cycle));
    changes.push_back(entry);
  endfunction

  // Drops the changes listed after cycle last.
  function automatic void cut_after(input int last);
    while (changes.size() > 0 && changes[$].cycle > last) void'(changes.pop_back());
  endfunction

  function automatic logic [7:0] latest_busy();
    return changes.size() > 0 ? changes[$].busy : now.busy;
  endfunction

  function automatic void start(input logic [7:0] busy, input bit done, input bit pass);
    changes.delete();
    now.cycle = cycle;
    now.busy = busy;
    now.done = done;
    now.pass = pass;
    now.irq_known = 1'b0;
    checking = 1'b1;
  endfunction

  always @(negedge clk) begin
    if (powered && mb_pass === 1'b1 && mb_done !== 1'b1) fail("mb_pass high without mb_done");
    if (checking) begin
      while (changes.size() > 0 && changes[0].cycle <= cycle) now = changes.pop_front();
      if (8'(mb_busy) !== now.busy || mb_done !== now.done || mb_pass !== now.pass ||
          (now.irq_known && irq !== now.irq)) begin
        errors++;
        if (errors <= 4)
          fail($sformatf(
               "mb_busy %b mb_done %b mb_pass %b irq %b, expected %b %b %b %s",
               mb_busy,
               mb_done,
               mb_pass,
               irq,
               now.busy[NMEM-1:0],
               now.done,
               now.pass,
               now.irq_known ? (now.irq ? "1" : "0") : "-"
               ));
      end
    end
  end

endmodule
