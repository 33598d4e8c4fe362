module gd_occ_tb_clocks #(
    parameter integer NDOM = 4
) (
    output logic            clk,
    output logic [NDOM-1:0] dom_clk_in
);

  timeunit 1ps; timeprecision 1ps;

  localparam longint CLK_FIRST = 10000;  // first rising edge of clk
  localparam longint CLK_HALF = 1390;

  // EDGE LISTS
  // Each domain plays its own list of (time, level) pairs once started.
  longint edge_time [NDOM][$];
  bit     edge_level[NDOM][$];
  bit     started = 1'b0;  // set by the test once the lists are loaded

  initial begin
    dom_clk_in = '0;
    clk = 1'b0;
    #(CLK_FIRST);
    forever begin
      clk = 1'b1;
      #(CLK_HALF);
      clk = 1'b0;
      #(CLK_HALF);
    end
  end

  function automatic void clear(input int domain);
    edge_time[domain].delete();
    edge_level[domain].delete();
  endfunction

  function automatic void add_edge(input int domain, input longint time_ps, input bit level);
    edge_time[domain].push_back(time_ps);
    edge_level[domain].push_back(level);
  endfunction

  // A free-running clock from first_ps on, held low from stop_from until its
  // first rising edge at or after stop_to. Edges stay at 5 ps modulo 10, away
  // from clk, when first_ps does.
  function automatic void periodic(input int domain, input longint period_ps,
                                   input longint first_ps, input longint until_ps,
                                   input longint stop_from = 0, input longint stop_to = 0);
    longint now;
    bit level;
    bit out;
    clear(domain);
    add_edge(domain, 0, 1'b0);
    out = 1'b0;
    now = first_ps;
    level = 1'b1;
    while (now < until_ps) begin
      if (level != out && (now < stop_from || now >= stop_to || level == 1'b0)) begin
        add_edge(domain, now, level);
        out = level;
      end
      level = !level;
      now = now + period_ps / 2;
    end
  endfunction

  // PLAYERS
  genvar d;
  generate
    for (d = 0; d < NDOM; d = d + 1) begin : g_dom
      initial begin
        int index;
        wait (started);
        index = 0;
        while (index < edge_time[d].size()) begin
          if (edge_time[d][index] > $time) #(edge_time[d][index] - $time);
          dom_clk_in[d] = edge_level[d][index];
          index++;
        end
      end
    end
  endgenerate

endmodule
