Architecture
============

The codec is one clock domain with two resets. A stream enters on the tester
channels, is decoded into an ordered command sequence, expanded against the
dictionary into slices and shifted into the chains. The responses of the
previous pattern leave the chains in the same shift cycles and are masked and
compacted into one word per cycle. In diagnosis mode each word is compared on
chip and every difference is decoded into a fail record.

::

   tst_in ──► gd_stream_fe ──► gd_index_dec ──► gd_dict_store ──► gd_shift_seq ──► scan_in
   tst_ready   64-bit funnel    one codeword     SRAM, one          slice queue     chain_shift_en
                                per clock        access per clock   capture ◄──► gd_capture_hs ◄──► occ
                                                                       │ unload tags
   scan_out ─────────────────────────────────────────────────────► gd_xmask ──► gd_bch_compactor ──► tst_out
                                                                                      │ syndromes
   APB ◄──► gd_apb_regs ◄── gd_fail_log (64) ◄── gd_diag_decoder ◄── gd_diag_queue (32)

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``gd_stream_fe``
     - opens and closes streams, captures the mode, samples the active channels
       into a 64-bit funnel and presents a 48-bit window
   * - ``gd_index_dec``
     - decodes one codeword or payload chunk per clock, owns the stream
       structure and the error rules, issues commands against credits, and
       assembles literal and write data in ``gd_index_payload``
   * - ``gd_dict_store``
     - executes hits, mask reads and writes on one single-port SRAM in stream
       order, applies inversions, writes the slice queue
   * - ``gd_shift_seq``
     - holds the slice queue, applies the cadence, expands repeats, padding and
       flush, runs the capture window and tags unload shifts
   * - ``gd_capture_hs``
     - four-phase handshake with the clock controller, kept through a reset of
       one domain
   * - ``gd_xmask``
     - next and unloading masks, chain gating
   * - ``gd_bch_compactor``
     - two registered XOR stages from 2^M − 1 chains to 2M bits, compare
   * - ``gd_diag_queue``, ``gd_diag_decoder``, ``gd_fail_log``
     - syndrome queue, eight-step parallel decoder, fail log
   * - ``gd_apb_regs``
     - registers, sticky errors, log readout, overflow count, interrupt
   * - ``gd_fifo``, ``gd_sram_sp``, ``gd_rst_sync``, ``gd_sync_2ff``
     - shared wrappers

Pipeline
--------

The decoder issues a command in cycle t. The dictionary store registers it in
t + 1 and reads the SRAM, applies inversions in t + 2 and writes the slice
queue at the end of t + 3. The sequencer can pop it in t + 4 and returns the
credit in t + 5, which the decoder can spend in the same cycle. With six
credits the loop sustains one slice per clock.

A shift decided in cycle s drives the chains in s + 1. The X-mask registers the
tails in s + 1, the compactor's two stages follow, and the word leaves in
s + 4. The syndrome of a compared word is pushed in the same cycle.

We use a fixed capture window instead of waiting for the acknowledge, so the
schedule does not depend on the clock controller's latency, which may differ
between simulation and silicon by a clock or two.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - storage
     - size at M = 9
     - kept in
   * - dictionary
     - 256 × 511 bits
     - two fakeram7_256x256 macros
   * - slice queue
     - 7 × 544 bits
     - flops
   * - syndrome queue
     - 32 × 60 bits
     - flops
   * - fail log
     - 64 × 53 bits
     - flops

Logic BIST controller
---------------------

``gd_lbist`` is a second top that tests the same chains in the field. It has
its own file list (``rtl/gd_lbist.f``) and reuses the codec's SRAM wrapper,
capture handshake and reset synchronizers. ``gd_chain_mux`` sits between the
two blocks and the chains. Its ports, registers and schedule are specified in
``doc/lbist_interface.rst``.

::

   APB ◄──► gd_lb_regs ◄──── results, status, irq
               │ program words (idle only)
               ▼
            gd_lb_prog ──► phase registers: seed, count, golden, weights, mask, cells
               │                  │                        │            │
               ▼                  ▼                        ▼            ▼
            gd_lb_seq ──────► gd_lb_prpg ──► lb_scan_in    gd_lb_xmask ──► gd_lb_misr ──► compare
   lb_capture_req/ack ◄──► gd_capture_hs      lb_shift_en       ▲
   lb_chain_sel, lb_req_sel                                     │
   lb_scan_out ─────────────────────────────────────────────────┘

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``gd_lb_regs``
     - APB4 slave, configuration, control, sticky errors, results, program
       staging, interrupt, in the register reset domain
   * - ``gd_lb_prog``
     - one ``fakeram7_256x256``, APB access while idle, record fetch at one
       word per clock, phase registers, program errors
   * - ``gd_lb_prpg``
     - 64-bit PRPG, phase shifter with four outputs per chain, weight select,
       registered chain inputs
   * - ``gd_lb_seq``
     - phases, patterns and shifts under the cadence, capture window and limit,
       abort, stop on fail, end of run, chain ownership
   * - ``gd_lb_xmask``
     - inactive chains, phase mask and eight masked cells, decoded a clock
       ahead
   * - ``gd_lb_misr``
     - 511-to-64 space compactor in two registered stages, MISR, golden compare
   * - ``gd_chain_mux``
     - gives the chain inputs, shift enable and capture request to the codec or
       the controller

We chose these points of the design:

- The phase shifter and the compactor columns are generated constant tables
  (``rtl/include/gd_lb_tables.vh``, from ``gd_lb_tables.py`` beside it). The
  generator checks that any two of the 2,044 phase shifter outputs are at
  least 8,192 shifts apart and that no two columns cancel in the MISR within
  8,192 unload cycles. A weight-3 output of a Galois LFSR repeats itself one
  shift later in most of its neighbours, so a random choice fails, and the
  generator places each output greedily away from the outputs already chosen.
- The next header is read in the compare cycle, so a fetch costs k + 1 clocks
  for k optional words, at most 10.
- A capture begins on the cadence slot after the last load shift. A pattern
  then takes L · cadence + W + 1 clocks at every cadence, which keeps the
  schedule a simple function of the configuration.
- The handshake open flop that holds ``lb_req_sel`` lives in the sequencer on
  the handshake's own reset, so a controller reset alone never withdraws a
  raised request.
- The results and the owned-run flag live in the register domain. A run that a
  register reset aborted writes nothing when it ends.

Memory BIST and repair engine
-----------------------------

``gd_mbist`` is the third top. It contains the processor's line buffers and
tests and repairs them in the field. It has its own file list
(``rtl/gd_mbist.f``) and reuses the codec's reset synchronizer. Its ports,
registers and schedule are specified in ``doc/mbist_interface.rst``.

::

   APB4 ◄─► gd_mb_regs ◄── results, first fails, errors, irq, mb_done, mb_pass
               │ element table, mode, select          ▲ solution, live set
               ▼                                      │
            gd_mb_seq ─► gd_mb_pattern ══ test bus ══╗ │        one per memory
   fn port k ─────────► gd_mb_collar ◄══════════════╝─┼──► gd_mb_ram (repair decode, macro, spare rows)
                           │ fail word (row, 38 bits)  │           ▲ repair set
                           ▼                           │           │
                        gd_mb_bira (six analyzers) ──► gd_mb_repair (live, staged)

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``gd_mb_regs``
     - APB4 register file: run control, element table, status, errors,
       interrupt and per-memory results, in the register reset domain
   * - ``gd_mb_seq``
     - March sequencer: passes, backgrounds, entries, operations, drain,
       repair steps and abort
   * - ``gd_mb_pattern``
     - address order and data background, registered onto the test bus that
       every memory shares
   * - ``gd_mb_collar``
     - test collar of one line buffer: ownership, request mux, compare, fail
       word and results
   * - ``gd_mb_ram``
     - repairable line buffer: repair decode, storage, spare rows and read
       data register
   * - ``gd_mb_sram``, ``gd_mb_array``
     - single-port storage of 39-bit words, one ``fakeram7_2048x39`` at
       ADDR_W = 11 and otherwise ``gd_mb_array``, a flop array with the
       macro's ports and timing
   * - ``gd_mb_bira``
     - redundancy analyzer of one memory, six spare orders side by side on
       the raw fail words
   * - ``gd_mb_repair``
     - live repair set, staged solution and analysis outcome of one memory
   * - ``gd_rst_sync``
     - reset synchronizer, placed once for each domain and once for the reset
       of both

The sequencer issues at most one operation per cycle, the same for every
selected memory. An operation issued in schedule cycle c is registered onto
the test bus by ``gd_mb_pattern`` in c + 1 and by each owning collar in
c + 2, when it reaches the storage pins or the spare rows. The word read is in
the read data register in c + 4, where the collar compares it with the
expected word it has carried along. The fail word is registered in c + 5, and
the analyzer and the fail counter take it at the end of that cycle. A pass
whose last schedule cycle is c_last therefore ends in E = c_last + 6. A
functional access passes the request mux without a register, so its repair
decode and storage access fall in its own cycle t and its data leaves in
t + 2.

Every functional access and every access of a verify pass goes through a
repair set. ``gd_mb_ram`` shifts the 36 logical bits of a write around up to
two skipped columns onto the 38 physical columns. A read registers the row
match and the skip set with its request and unshifts through them, so the
read stage has only the macro output ahead of its muxes. A valid spare row
entry that matches the access's row takes the access in flops, entry 0 first,
and a write to it also writes the macro. Raw accesses bypass both.

``gd_mb_repair`` holds the live set that functional accesses use and the
solution and outcome that the analyzer leaves at the end of the raw pass. The
verify pass of a repair run goes through the solution unless the memory is
unrepairable. A completed repair run commits the solution to the live set at
the end of E when the outcome is no fail or repaired. Otherwise the live set
changes only by an APB write and by a reset of both domains.

The block has two reset domains, each behind a three-flop synchronizer.
``rst_n`` resets the functional domain: the sequencer, the test bus, the
collars' access and compare pipelines, the analyzers and the read pipeline of
each line buffer. ``presetn`` resets the register domain: the registers, the
collars' results, the solutions and the outcomes. A register reset also
requests an abort, so a run it meets drains as after a software abort. A third
synchronizer takes the OR of the two pins, so it asserts only when both are
low at one rising edge. It clears the live sets and sets the power-on flag,
which a reset of either domain alone leaves. The macros and the spare rows are
never reset.

On-chip clock controller
------------------------

``gd_occ`` is the fourth top. It owns the clock and the scan enable of every
clock domain of the processor in test mode and passes the functional clocks
through in mission mode. It answers the capture handshake that the codec and
the logic BIST controller send through ``gd_chain_mux``. It has its own file
list (``rtl/gd_occ.f``) and register header (``rtl/gd_occ_regs.h``), and
reuses the codec's reset and level synchronizers. Its ports, registers and
schedule are specified in ``doc/occ_interface.rst``.

::

   APB4 ◄─► gd_occ_regs ◄── errors, status, counts, irq
                │ order, domains, condition bits, settle, limit
                ▼
   occ_capture_req/ack ◄─► gd_occ_seq ◄── gd_occ_cond ◄── occ_cond_si, shift ──► occ_cond_so
   chain_shift_en ───────►     │ fire[d], slow_en[d], dom_scan_en[d]     ▲ done[d], closed[d]
                               ▼                                         │
                    gd_occ_pulse[d] (on dom_clk_in[d]) ── fast_en ──► gd_occ_clkout[d] ──► dom_clk_out[d]

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``gd_occ_regs``
     - APB4 register file: settings, status, sticky errors, interrupt,
       capture count, last latency and condition bits, in the register reset
       domain
   * - ``gd_occ_seq``
     - capture sequencer on ``clk``: mode, domain service, request and
       acknowledge, capture registers, settle counts, slow bursts, ``fire``
       of each domain in order, watchdog, slow gate enables and scan enables
   * - ``gd_occ_cond``
     - condition chain and the choice between it and ``COND``
   * - ``gd_occ_pulse``
     - one per domain on ``dom_clk_in[d]``: reset synchronizer, ``fire``
       synchronizer, four slots, fast gate enable, ``done`` and ``closed``
   * - ``gd_occ_clkout``
     - one per domain: fast gate, slow gate, OR and mission-mode mux
   * - ``gd_clk_gate``, ``gd_clk_or``, ``gd_clk_mux``
     - clock-cell wrappers, behavioural in simulation and fixed ASAP7 cells
       in synthesis (``ICGx1_ASAP7_75t_R``, an OR2, an inverter and an AO22)
   * - ``gd_rst_sync``, ``gd_sync_2ff``
     - reset and level synchronizers

Each domain's clock output is two gates, ORed, behind a static mux on
``test_mode``. The slow gate takes ``clk`` and the fast gate the domain's own
clock. The wrappers are the only logic in the clock paths, and in synthesis
they are cell instances, so the flow never restructures a clock path.

The sequencer keeps each domain in one of three service states. A domain
joins after a control reset once its pulse generator reports its gate closed.
It is then in service, shifts on ``chain_shift_en`` and takes part in
captures. It is held after its watchdog runs out, and comes back once its
handshake has returned to low and its gate reports closed, which needs its
clock to run. The slow gate of a domain opens only in service, so a clock that
stopped high with its fast gate open is never ORed with a shift pulse.

An at-speed burst is a four-phase handshake. The sequencer raises ``fire``,
which crosses into the domain through a two-flop synchronizer. The pulse
generator runs its four slots on consecutive edges of its own clock, closes
the gate and raises ``done`` and ``closed``. ``done`` crosses back, the sequencer lowers ``fire``, and the generator lowers ``done``. The
condition bits that the generator reads are the domain's own capture fields,
which change only while that domain's handshake is low, so they cross as
quasi-static data. The return to low overlaps the acknowledge and the next
shifts, and a new capture starts only once every domain that is not held has
returned.

The enable flops of each gate are reset by a reset synchronized to that
gate's clock in assertion as well as in release, so a reset never moves an
enable inside the gate's setup window. The scan enable of a domain changes
only at the start of a cycle whose slow gate was closed in the cycle before,
so it never changes at a shift edge.

The block has two reset domains on ``clk``, each behind a three-flop
synchronizer, and one more synchronizer of ``rst_n`` per domain clock.
``rst_n`` resets the control: the sequencer, the condition chain, the capture
registers and, on their own clocks, the pulse generators. The pin also clears
each generator's closed report directly, so a domain whose clock is stopped
through the reset never reports closed on a state from before it. A generator
whose synchronizer missed the reset reports closed again only after two of its
edges in a row with no burst starting and ``fire`` seen low, which flushes a
``fire`` that its synchronizer had taken before the clock stopped. ``presetn`` resets
the registers only, and a capture in progress goes on with the settings it
copied at its start.
