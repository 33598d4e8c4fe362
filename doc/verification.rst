Verification plan
=================

We verify the codec at the top level against one transaction-level model in
Python, written from the interface specification alone. The model compresses
synthetic test cubes into a stream and predicts every sample clock, every
slice that enters the chains, every output word, every fail record and the
sticky errors. The SystemVerilog testbench replays the stream on the tester
pins and checks the codec clock by clock. Expected values never come from the
RTL.

Two units also have a testbench of their own, because the top level reaches
their corners too slowly. The diagnosis decoder testbench runs every single
and double failure among 511 chains. In ``make test`` the singles and 1,000
sampled doubles are also decoded by galois, and ``make crosscheck`` decodes
every double with it. The testbench of the stream front end with the index
decoder checks bit exactness across channel changes.

A second reader of the stream (``dv/model/stream_check.py``) is written from
the stream format and schedule of the specification and shares no code with
the model. It replays every case's tester stimulus and modes, decodes the
stream itself and checks that every bit is consumed exactly once, that the
model's command log equals its own decode, and that the trace's
``tst_ready``, ``chain_shift_en``, ``tst_out_valid``, ``scan_in``, errors,
differences and records follow. It runs over every case in ``make test``. It
was written after the model had been read, so a reading of an unclear
sentence can still be shared.

Flow of one test
----------------

1. A case file in ``dv/tests/cases/`` describes the modes, the patterns, the
   stream defects, the chain faults and the clock controller latency.
2. ``dv/model/gd_gen.py`` reads it and writes the vector files below into the
   test's build folder.
3. The testbench binary for the build (M = 9 or M = 4) is run with
   ``+vectors=<folder>`` and prints one ``PASS`` or ``FAIL`` line per test.

Vector files
------------

All files are read with ``$readmemh``, one value per line, no comments.

.. list-table::
   :header-rows: 1

   * - file
     - line width
     - one line per
   * - ``summary.hex``
     - 32 bits
     - fixed entries, see below
   * - ``modes.hex``
     - 96 bits
     - stream: ``{MODE2, MODE1, MODE0}`` register values
   * - ``trace.hex``
     - 64 bits
     - clock cycle of the run
   * - ``scan_in.hex``
     - 512 bits (16 for M = 4)
     - shift, the value of ``scan_in`` while ``chain_shift_en`` is high
   * - ``records.hex``
     - 64 bits
     - expected fail record, ``{LOG_HEAD0, LOG_HEAD1}``, in log order
   * - ``chains.hex``
     - 64 bits
     - chain model item, terminated by a zero line

``summary.hex`` entries:

.. list-table::
   :header-rows: 1

   * - line
     - meaning
   * - 0
     - number of trace lines
   * - 1
     - number of shifts (lines of ``scan_in.hex``)
   * - 2
     - number of records
   * - 3
     - expected ``ERR`` at the end
   * - 4
     - expected ``OVERFLOW`` at the end, or 0xFFFFFFFF when only the sum rule
       is checked
   * - 5
     - compared cycles with a non-zero difference
   * - 6
     - clock-controller latency in clocks
   * - 7
     - log drain: 0 after the run, 1 during the run at one record per eight
       clocks, 2 during the run at one record per nine clocks
   * - 8
     - number of streams (lines of ``modes.hex``)

``trace.hex`` fields, line i applying to cycle i:

.. list-table::
   :header-rows: 1

   * - bits
     - meaning
   * - [15:0]
     - ``tst_in`` to drive
   * - [16]
     - ``tst_en`` to drive
   * - [17]
     - expected ``tst_ready``
   * - [18]
     - expected ``chain_shift_en``
   * - [19]
     - expected ``tst_out_valid``
   * - [37:20]
     - expected ``tst_out`` when [19] is set, zero-extended
   * - [38]
     - check enable for [17] to [37] in this cycle
   * - [39]
     - write the next ``modes.hex`` line over APB starting in this cycle

Cycle 0 is the first cycle after the testbench has released both resets,
waited 16 clocks, written ``IRQ_EN`` (0x37F) and the first ``modes.hex`` line. The
model places each later mode write at least 8 cycles before ``tst_en`` rises
for its stream and after the previous stream has opened.

``chains.hex`` items, ``[63:60]`` type, ``[41:22]`` pattern, ``[21:9]`` unload
cycle, ``[8:0]`` chain:

.. list-table::
   :header-rows: 1

   * - type
     - item
   * - 0
     - end of list
   * - 1
     - X source: the chain's ``scan_out`` is a fresh random bit every clock
   * - 2, 3
     - stuck at 0, stuck at 1: the chain's ``scan_out`` is that value always
   * - 4
     - flip the response bit of the chain at that unload cycle of that pattern

Chain model
-----------

The behavioural chain model has 2^M − 1 chains of the stream's length L.
Position 0 is the head. On a clock with ``chain_shift_en`` high every chain
shifts towards the tail and takes ``scan_in[j]`` at the head. ``scan_out[j]``
is the tail bit, except for the items above and for chains at and above N,
whose ``scan_out`` is a fresh random bit every clock. Chains start at zero and
are cleared when a stream opens with a different L.

The capture function is applied when the clock-controller model pulses
capture. With ``s_k[j]`` the bit that shift k of the pattern left in chain j,
the captured bit of chain j at the same position is::

    r_k[j] = s_k[j] ^ s_k[(j + 1) mod N] ^ s_k[(j + 3) mod N] ^ ((5j + 3k) mod 7 == 0)

Unload cycle k of the pattern then sees ``r_k[j]`` at ``scan_out[j]``, flipped
if a type-4 item names that pattern, cycle and chain.

Clock-controller model
----------------------

On a rising ``occ_capture_req`` the model waits the latency, applies the
capture function and raises ``occ_capture_ack``. After the request falls it
waits the latency and drops the acknowledge.

Directed tests
--------------

Directed tests drive hand-assembled streams from the testbench
(``dv/tb/gd_tb_directed.svh``) and predict shifts, words and records with the
testbench's own GF(2^M) functions and chain model. ``dv/run_tests.py`` runs
each one on both builds. A seeded test picks its reset point or pin order
from the run seed and runs on four seeds from ``--seed``. The others run on
``--seed`` alone.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - seeded
   * - ``registers``
     - reset values, address decode, PSLVERR, refused mode writes, byte strobes
     - no
   * - ``interrupt``
     - sticky errors, write-one-to-clear, ``irq`` and its enables
     - no
   * - ``log_pop``
     - the ``LOG_HEAD1`` pop rule, the peek registers and a log clear
     - no
   * - ``two_chains``
     - chains 7 and 8 failing together and chain 2 alone
     - no
   * - ``codec_reset``
     - ``rst_n`` alone in mid-traffic, at a shift, a capture, an unload or a
       log read
     - yes
   * - ``apb_reset``
     - ``presetn`` alone in mid-traffic, at the same four points
     - yes
   * - ``capture_abort_lat0``, ``_lat1``, ``_lat20``
     - a stream that stops after its capture codeword, at three
       clock-controller latencies
     - no
   * - ``capture_reset_lat0``, ``_lat1``, ``_lat20``
     - a codec reset while the request is up, and the leftover handshake
     - no
   * - ``dict_write_reset``
     - dictionary writes cut by a codec reset on one channel. A write issued
       in the cycle the pin is first sampled low is kept, one issued in
       either of the next two cycles holds its old or its new word whole, and
       one whose bits are still in the funnel is lost
     - no
   * - ``overflow_apb_reset``
     - a failing unload that overflows the syndrome queue inside a register
       reset. ``OVERFLOW`` reads 0 in the first cycle after it, the records
       read are the first failing words in order, and a second stream obeys
       the sum rule with a non-zero count
     - no
   * - ``resume_pops``
     - a pattern start and 30 mask selects pop under the handshake left from
       a codec reset, so the tester has sent the whole stream before the
       handshake completes, and no shift is made until then
     - no
   * - ``handshake_reset``
     - a request that is never acknowledged stays up through ``rst_n`` alone
       and ``presetn`` alone, and is low from the third cycle after the pins
       overlap, whichever falls first
     - yes
   * - ``log_arm_reset``
     - a ``LOG_HEAD0`` read before a register reset does not arm a
       ``LOG_HEAD1`` pop of a record that arrives after it
     - no
   * - ``mode_apb_reset``
     - the modes captured by a stream that opens in the last cycle before a
       register reset (written values), in its first cycle, later in it or in
       the first cycle after it (reset values), with the capture window
       measured on the pins
     - yes
   * - ``capture_edge_lat0``, ``_lat1``, ``_lat20``
     - a capture that begins in the last cycle before a codec reset raises
       its request in the first cycle of the reset, and one that would begin
       a cycle later raises none, at three clock-controller latencies
     - no
   * - ``dict_write_reset_sweep``
     - a write whose command is issued in every cycle from three before to
       five after the cycle t in which the pin is first sampled low, on 1, 4
       and 16 channels. Up to t the new word is read, at t + 1 and t + 2 the
       old or the new word whole, and from t + 3 the old word
     - no
   * - ``capture_edge_sweep``
     - a run without reset on every shift, request and word cycle of the
       schedule, then a capture that begins in every cycle from t − 1 to
       t + 5, at cadences 1, 2, 4 and 8 and latencies 0 and 20. One that
       begins by t + 2 raises its request and completes, one that begins
       later raises none, and the load shifts up to t + 2 come in their
       scheduled cycles and none from t + 3
     - no
   * - ``mode_apb_reset_sweep``
     - a stream that opens in every cycle from t − 1 to t + 5 and from the
       release to six cycles after it, with the written or the reset modes
       checked through the shifts, the words and the capture window
     - no
   * - ``handshake_reset_sweep``
     - either pin falling first, staggered by 0 to 5 cycles, with the
       request checked on every cycle up to t + 12 and a normal stream after
       it
     - no
   * - ``overflow_apb_reset_sweep``
     - a dropped syndrome pushed in every cycle from t − 4 to t + 4 and from
       u − 3 to u + 6 of a register reset, with the log and the queue full.
       ``OVERFLOW`` is read on six cycles around the two edges, the drop is
       counted from u + 2, the records kept through the reset follow the
       fill stream in order, ``ERR`` is cleared and the stream keeps its
       schedule
     - no
   * - ``pattern_clear_reset_sweep``
     - a ``CTRL`` write of 0x1, 0x2 and 0x4 to 0x7 with its access phase in
       every cycle from t − 1 to t + 4 and in u + 2 and u + 3 of a register
       reset, a codec reset and both, after three captures and with records
       in the log. PSLVERR, ``STATUS``, ``LOG_STATUS`` and ``OVERFLOW`` are
       read in A + 2 and after the reset, with the pattern number of the
       next record and the count after the next capture
     - no
   * - ``overflow_codec_reset_sweep``
     - one syndrome dropped behind a full queue and a full log in every cycle
       from t − 3 to t + 3 of a codec reset, with ``OVERFLOW``, the word
       cycles up to t + 2, the kept log and ``ERR`` checked
     - no

The sweeps take the reset cycle t, and u for a release, from the pins. The
capture and overflow sweeps place their pins from the schedule of the
stream, which the testbench computes from the stream and the mode by the
sampling, decode, credit and sequencer rules of the interface
(``predict_schedule``), never from a run of the design. It gives the cycles
of every shift, capture request and output word for a stream that opens in
cycle 0, and agrees with the model on the streams of both sweeps at both
builds.

The overflow sweep fills the log and the syndrome queue first, with one
failing word per eight clocks so that none is dropped before the log is
full, and the probe stream then has one failing word. A probe pushed after
u + 3 can be dropped or logged, because the interface gives no cycle in
which the decoder takes its first syndrome after the reset, so there the
sweep checks only that the record and the count add up to one.

Cover points
------------

The codec's cover points are ``cover property`` statements in a checker bound
into ``gd_codec`` (``dv/tb/gd_tb_cover.sv``), listed below, and four in the
unit checkers ``gd_shift_seq_chk`` (three) and ``gd_capture_hs_chk`` (one) in
``dv/sva/``. The controller's cover points are in its bound checkers and are
listed in a second table, and the memory BIST's in a third, in its own section
below. They count in the coverage run, which builds every testbench with line
and user coverage, runs the whole suite and merges the data. A point is
counted once per source file and label, so ``gd_capture_hs_chk``, which is
bound into both tops, adds one point. Every point must be hit at least once,
and a point that the suite does not reach is reported as a failure, never
dropped. A group below is written as one statement per member, because a cover
statement in a generate loop is counted as a single point.

.. list-table::
   :header-rows: 1

   * - name
     - meaning
     - recorded at
   * - ``c_codeword_*`` (14)
     - each codeword type is consumed at least once: hit, hit with one and with
       two inversions, repeat, literal, pattern start with and without format,
       capture, mask select of kind 0 or 3, 1 and 2, dictionary write, end of
       stream and a reserved opcode
     - index decoder, item class of a consumed codeword
   * - ``c_error_*`` (7)
     - each ``ERR`` bit rises at least once
     - register block, sticky error bits
   * - ``c_format_change``
     - a pattern start with format changes the channel count or index width
     - index decoder, format output
   * - ``c_funnel_full``
     - the tester drives ``tst_en`` but the funnel has no room for a sample
     - front end, ``tst_ready`` low in an open stream
   * - ``c_open_waits_idle``
     - ``tst_en`` is high for a new stream while the previous one still
       flushes
     - front end, armed and not idle
   * - ``c_credit_stall``
     - a complete item waits because no command credit is left
     - index decoder, credit count
   * - ``c_cadence_1`` to ``c_cadence_8``
     - a shift is made under each cadence from 1 to 8
     - sequencer, ``chain_shift_en`` with the captured cadence
   * - ``c_capture_late``
     - the handshake completes after the capture window, so the capture
       entry pops late
     - sequencer, capture pop with the late flag
   * - ``c_resume_wait``
     - the sequencer waits for a handshake left over from a codec reset
       (state 3)
     - sequencer state
   * - ``c_queue_and_log_full``
     - the syndrome queue and the fail log are full in the same clock
     - syndrome queue and fail log full flags
   * - ``c_syndrome_overflow``
     - a syndrome is dropped at a full queue
     - syndrome queue overflow event
   * - ``c_record_one``, ``c_record_two``, ``c_record_more``
     - a record of each kind enters the fail log
     - fail log push
   * - ``c_log_push_pop``
     - a record enters the log in the clock in which software pops one
     - fail log push and pop
   * - ``c_head1_unarmed``
     - ``LOG_HEAD1`` is read without a preceding valid ``LOG_HEAD0`` read
     - register block, pop arming flag
   * - ``c_codec_reset_in_handshake``
     - the codec domain is in reset while a capture handshake is in progress
     - codec reset and handshake busy
   * - ``c_apb_reset_in_stream``
     - the register domain is in reset while a stream is open
     - register reset and stream open

The controller's 43 cover points are in the checkers below, all in
``dv/sva/``. The ``gd_lb_*`` checkers are bound in the controller's testbench
and in the system test, and ``gd_chain_mux_chk`` in the system test.

.. list-table::
   :header-rows: 1

   * - checker
     - points
     - what they record
   * - ``gd_lb_regs_chk.sv``
     - 12
     - a start, an abort of a busy run, a ``CTRL`` write refused while busy,
       a transfer in reset, a program read, a recorded compare, pass, done
       without pass, the first failing phase, an error event meeting its
       clear, the end of a run the registers do not own, a rising ``irq``
   * - ``gd_lb_seq_chk.sv``
     - 9
     - each way a run ends (complete, stop on fail, program error, clock
       error, an abort with no handshake open, an abort in the cycle the
       handshake completes, a register reset), the capture timeout and the
       stop state
   * - ``gd_lb_prog_chk.sv``
     - 6
     - a header-only and a full record, a zero seed, the end of the memory,
       an APB program read and an abort during a fetch
   * - ``gd_lb_prpg_chk.sv``
     - 5
     - a load shift, a flush shift, shifts on consecutive clocks, a shift with
       every chain active and a reseed
   * - ``gd_lb_misr_chk.sv``
     - 5
     - a compacted word, words on consecutive clocks and after a gap, a golden
       match and a MISR clear with a non-zero signature
   * - ``gd_lb_xmask_chk.sv``
     - 3
     - a masked cell, a chain masked for the phase and a word with an
       unmasked 1 from every active chain
   * - ``gd_chain_mux_chk.sv``
     - 3
     - ownership moving to the controller and back to the codec, and a
       request that outlives the controller's hold on the chains

The coverage run is started with ``python3 dv/run_tests.py --coverage``
(``--details`` lists every line and arm not covered). It builds into
``build/cov/`` and adds the unit testbenches, the controller's testbench, the
system test and the memory BIST's testbench at both builds, which write their
own data when ``COVERAGE_DATA`` names a folder. ``dv/coverage_report.py`` then
counts the lines and the branch arms (if and else, case items, both arms of
``?:``) of every file of ``rtl/gd_codec.f``, ``rtl/gd_lbist.f`` and
``rtl/gd_mbist.f``, of which ``rtl/gd_mb_array.v`` is excluded whole because
the testbench replaces it. A line or arm counts as covered if any instance of
its module reaches it in any of the merged runs. The run fails below 90 % of
lines or of arms in total, on a missed cover point, on data it cannot parse
and on a file without data. An exclusion in ``dv/coverage_exclusions.txt``
names a file, a line, a range or a pattern and gives its reason, and an
exclusion that matches nothing also fails the run.

Formal proofs
-------------

The proofs run on the reduced builds (M = 4, and NMEM = 2 with ADDR_W = 5
for the memory BIST) with SymbiYosys (``make formal``). Each property is also
a concurrent assertion in the unit's bound checker, so the simulations check
it at the full builds as well.

.. list-table::
   :header-rows: 1

   * - proof
     - property
     - mode
   * - ``gd_diag_decoder.sby`` task ``bmc``
     - every failure of one or two chains below N gives exactly the right
       record, with free fail-log stalls
     - bounded, depth 40
   * - ``gd_diag_decoder.sby`` task ``prove``
     - the same, with fail-log stalls of at most three clocks in a row
     - k-induction, depth 32, unbounded
   * - ``gd_shift_seq.sby`` task ``queue``
     - the slice queue never takes a write while full, holds at most six
       credited entries and at most one end of stream
     - k-induction, depth 6, unbounded
   * - ``gd_shift_seq.sby`` task ``progress``
     - a head entry other than capture pops within its bound (L ≤ 2)
     - bounded, depth 22
   * - ``gd_lbist.sby`` task ``bmc``
     - at the ports of ``gd_lbist``: ``lb_req_sel`` is high whenever
       ``lb_capture_req`` is, the request falls only after the acknowledge
       has been high for two clocks (except after both resets), and
       ``lb_shift_en`` is never high while ``lb_chain_sel`` is low, with free
       APB traffic and resets
     - bounded, depth 60
   * - ``gd_lbist.sby`` task ``reach``
     - the same environment reaches a start, a request, its fall and the end
       of a run, so the assumptions are not contradictory
     - cover, depth 60
   * - ``gd_mb_bira.sby`` task ``prove``
     - for fail words of any row and column set, any number of them, with
       starts at any time, fresh or from any legal live set: whenever a repair
       set holding the start entries covers every word, the analyzer reports
       repairable, and then its solution covers every word, keeps the start
       entries and holds legal columns
     - k-induction, depth 2, unbounded
   * - ``gd_mb_ram.sby`` task ``prove``
     - for every skip set of up to two distinct columns and any spare rows, a
       repaired read of an address returns what the last repaired write to it
       wrote, with any accesses in between
     - k-induction, depth 6, unbounded
   * - ``gd_mb_collar.sby`` task ``prove``
     - two collars that differ only in their functional requests drive the
       same accesses while the memory is owned, so no functional write reaches
       a memory under test
     - k-induction, depth 4, unbounded
   * - ``gd_mbist.sby`` task ``prove``
     - on the whole reduced-build top with free APB traffic, functional
       requests and both resets: while ``mb_busy[k]`` is high, memory k's
       storage pins carry exactly the test operation issued two cycles
       earlier, with the address and background word computed from the
       specification's formulas and, in a verify pass, spread through the set
       in use, a functional write puts no write on the pins, and the spare
       rows and a watched storage word change only by a test write. While
       ``mb_busy[k]`` is low, the pins carry exactly that cycle's functional
       request spread through the live set, a functional write changes only
       the spare word of the live row it hits, and a read returns, two cycles
       later, that spare word or the storage word gathered through the live
       set (compared at one freely chosen, held bit)
     - k-induction, depth 12, unbounded
   * - ``gd_mbist.sby`` task ``cover``
     - a functional write to a busy memory, a test write at the pins, both in
       one cycle, a watched word and a spare word written by the test, and on
       a free memory a write to a live spare row with a live column, a spare
       word written by a functional write, a read from a spare row and a read
       through a skipped column, for both memories
     - cover, depth 18
   * - ``gd_mb_bira.sby``, ``gd_mb_ram.sby``, ``gd_mb_collar.sby`` task
       ``cover``
     - a four-entry solution, an unrepairable case and a repair on a live
       set, two skipped columns and a spare row, and a test write that meets a
       functional write
     - cover, depth 8, 8 and 6

``gd_lbist_xmask.sby`` is a miter of two controllers at M = 4 that share
their resets, APB writes and acknowledge, and whose chain tails may differ
only in masked positions (a chain at or above N, a chain in the phase mask, or
a valid cell entry at its unload cycle). Task ``bmc`` proves to depth 58 that
the two MISR signatures, the result registers and every output port stay
equal, which takes one phase through its compare. Unwritten program words
differ between the copies, so the harness writes the program itself. It is
one phase of one pattern with L = 2, cadence 1 and W = 16, and the phase mask,
two cell entries and N are free but shared. Task ``cover`` reaches a
difference under each kind of mask and a compare after one. Because the
property needs two copies, it has no concurrent assertion in a bound checker.

Mutants
-------

``dv/mutants/table.csv`` holds 30 one-line RTL faults of the codec, drawn once
with ``shuf`` by ``dv/mutants/draw.py``, half of them in control logic. A later
draw (``draw.py --add 15 --list rtl/gd_lbist.f``) added 15 rows over the logic
BIST units, which run against the controller's tests at M = 4. A third
(``--add 15 --list rtl/gd_mbist.f``) added 15 over the memory BIST units, which
run against its reduced-build tests, and the analyzer's against its unit
testbench. The testbench replaces the reduced build's storage array, so that
file is not drawn from. Row 52 left the table when the analyzer's choice logic
was rewritten and its line was gone, and row 61 was drawn in its place. A
fourth (``--add 10 --list rtl/gd_occ.f``) added rows 62 to 71 over the clock
controller's units and clock wrappers, five in control logic, which run
against its reduced-build tests. Lines under ``ifdef SYNTHESIS`` are not drawn,
because no simulation sees them. Row 72 was not drawn. It sets the reset
value of the controller's interrupt flop to 1, which shows at ``irq`` only in
a register reset and in the first cycle after it, and the port rule on ``irq``
and the register reset in ``reg_irq`` kill it. ``make mutants`` applies each fault to a copy of the tree and runs the test
named in its row, after checking that the test passes on the unmutated copy. A
mutant is killed when its test fails or the cycle watchdog fires. A survivor
is either proved equivalent with eqy (``dv/mutants/eqy/``) or waived with a
reason in the table, two at most. No row is waived.

A fault in the reset value of a register that is always loaded before it is
read cannot be seen at the ports. For such a register the unit's checker
asserts that it reads as reset until the event that first loads it after a
reset, which kills these rows:

.. list-table::
   :header-rows: 1

   * - rows
     - assertion
     - register reads as reset until
   * - 15
     - ``a_cnt_reset`` in ``gd_shift_seq_chk``
     - the first stream open (shift count)
   * - 18
     - ``a_chunk_count_reset`` in ``gd_index_payload_chk``
     - the first literal or dictionary write (payload chunk count)
   * - 38
     - ``a_run_config_reset`` in ``gd_lb_seq_chk``
     - the first start (controller run configuration)
   * - 47, 59
     - ``a_counters_reset`` in ``gd_mb_seq_chk``
     - the first start (memory BIST operation counters)

``gd_index_payload_chk`` also asserts that no chunk is stepped before the
first load after a reset (``a_step_after_load``).

Row 24 holds the fail log's clear pulse high through a register reset.
``ap_log_clear_pulse`` in ``gd_apb_regs_chk``, which asserts that the clear
lasts one clock, fires on it in ``pattern_clear_reset_sweep_m4``.

Each mutant's copy is cut down to its logs and result once its row is
written, which keeps the copies below about 3 GB at two jobs where they used
to reach 18.5 GB. The run refuses to start without 1.9 GB plus 600 MB a job of
free disk. A row whose copy, mutation or result cannot be written, or whose
logs report a full disk, fails with the free space in its detail, because a
test that fails for want of disk would otherwise count as a kill.

CI run
------

``make test`` runs the suite once, on the testbenches built with line and user
coverage, and records the results with a digest of ``rtl/`` and ``dv/`` in
``build/cov/run.json``. ``make coverage`` reports on that run and repeats the
suite only when a source has changed, so the testbenches built without
coverage are used only by the mutant runs and by hand. Each model process gets
a batch of cases, because galois compiles its decoder once per process.
Verilator turns the testbench's initial block into one very large C++
function, which is compiled without optimization, as are the controller
testbench's largest generated files. Every mutant of the codec and the
controller starts from the objects and vectors of its test on the unmutated
copy, so only the C++ that the fault changes is recompiled, and its test stops
at the first failure. The memory BIST's scripts do the same, and also reuse
the case files and the analyzer's fail streams when the model is unchanged.
The memory BIST's suite ends last, so it is submitted with the codec builds,
except in a run that stops at its first failure. Its two testbenches build
side by side while the model writes the case files, one process a case. The
suite gets half the jobs of ``make test`` (at least two), and every job once
the rest of ``make test`` has ended, and its cases start the longest first by
their cycle count, or in file order with ``GD_FAIL_FAST=1``. In ``make
mutants`` the unmutated runs start first, a row starts once the unmutated run
of its test has ended, and the rows start the longest first by their time in
``dv/mutants/seconds.csv``. Every run writes the times of its
rows to ``build/mutants/seconds.csv``, and that file of a full run is copied
over the committed one. The formal tasks run side by side, and ``.ci/run``
runs them beside the other targets.

.. list-table::
   :header-rows: 1

   * - run
     - wall time
   * - ``.ci/run`` in a fresh clone, eight cores, empty ``HOME``
     - 31 min 20 s with nothing else running, above the half-hour aim: ``make
       mutants`` 10 min 25 s with a peak of 8.4 GB of mutant copies, and
       ``make formal`` beside the other targets, whose last tasks, the clock
       controller's gate, slot and stopped-clock proofs, ended after
       13 min 54 s, 18 min 1 s and 30 min 57 s
   * - ``.ci/run`` in a fresh clone, pinned to two cores
     - not measured (two earlier runs were stopped beside the layout runs,
       after 33 and 36 minutes in ``make test``)

Sign-off runs outside CI
------------------------

These targets run by hand before a release, because each takes longer than a
CI run allows or needs the flow's PDK files.

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
   * - ``make crosscheck``
     - the decoder unit testbench at M = 9 with a record dump, then galois's
       BCH(511, 493) decoder on all 511 single and 130,305 double failures.
       Each decoded word must equal the injected chains and the decoder's
       record. A word that galois cannot decode, a missing or short record
       file and an unparsed line all fail.
   * - ``make synth``
     - synthesis and timing of the full build at 2.78 ns before placement,
       and a second, hierarchical synthesis that only counts cells and flops
       per unit. ``make synth GD_TOP=gd_lbist`` and ``make synth
       GD_TOP=gd_mbist`` do the same for the logic BIST controller at M = 9
       and the memory BIST at NMEM = 4, ADDR_W = 11
   * - ``make pnr``
     - the stock OpenROAD flow on ASAP7 at 2.78 ns, WC and BC corners, for
       ``gd_codec`` at M = 4, ``gd_lbist`` at M = 9, ``gd_mbist`` at
       NMEM = 4 with ADDR_W = 11, and for
       ``gd_diag_decoder``, ``gd_dict_store``,
       ``gd_index_dec``, ``gd_shift_seq`` and ``gd_bch_compactor`` at M = 9,
       two runs at a time, then ``syn/pnr_report.py``, which fails on an
       unrouted net, a router DRC violation, a negative setup or hold slack
       at either corner, or a missing report or line. The README lists which
       runs were made and which were not.
   * - ``make gls``
     - the M = 4 netlist of the synthesis step, simulated two ways. Verilator
       runs the vector case ``m4_chains_7_8`` with the same testbench and
       vectors as RTL, with the ASAP7 logic-cell models and our own models of
       the two flop cells, because Verilator orders the PDK's flop primitives
       so that a new value passes two flops on one edge. Icarus starts the
       netlist with every flop, the macro and the free inputs at X, holds both
       resets for eight clocks, and checks for 248 clocks that ``tst_ready``,
       ``tst_out_valid``, ``chain_shift_en``, ``occ_capture_req``, ``pready``,
       ``pslverr``, ``irq``, ``tst_out``, ``scan_in`` and ``prdata`` are
       known and at their idle levels, with 16 register reads compared with
       the reset values. The bound checkers and cover points read RTL
       internals, so they are not part of either netlist run.

       The controller's part synthesizes ``gd_lbist`` at M = 4 with the same
       flow and configuration into ``build/gls/lbist_flow``, again only when
       a file of ``rtl/gd_lbist.f``, an include or the flow configuration is
       newer than the netlist. Verilator runs the controller testbench on the
       netlist, with the same two flop models and without the bound checkers,
       on ``m4_masks_cadence_3``. That case has N = 13, L = 9, cadence 3,
       W = 20 and four phases, and its first phase brings weights, a phase
       mask and three cell entries in one ten-word record. An X chain and two
       X cells stay masked in every phase, and a stuck-at-1 tail on chain 2 is
       unmasked only in the third phase, so that compare fails. Every shift
       and its chain inputs, every request rise, the end cycle and the result
       registers, both signatures included, must equal the model's. Icarus
       starts the netlist from X with the PDK's flops and holds both resets
       for eight clocks, with ``lb_capture_ack``, ``psel`` and ``penable``
       low. On each of the 266 clocks after the release, ``lb_chain_sel``,
       ``lb_req_sel``, ``lb_shift_en``, ``lb_capture_req``, ``irq``,
       ``pready``, ``pslverr``, ``lb_scan_in`` and ``prdata`` must be known
       and the control outputs idle. Its 25 reads of every register, the
       eight staging words and one unlisted address must return the reset
       values of the specification.
   * - ``make gls`` (memory BIST)
     - ``gd_mbist`` at NMEM = 2, ADDR_W = 5, synthesized into
       ``build/gls/mbist_flow`` with the flow's ``SYNTH_BLACKBOXES`` set to
       ``gd_mb_array``, so the two storage arrays stay outside the netlist and
       the flow stops at its Yosys netlist, which OpenROAD cannot load with
       the boxes. The run fails unless the netlist holds exactly two boxes.
       Verilator runs the memory BIST testbench with its fault-injecting
       storage in their place, without the bound checkers, on
       ``r_repair_all_spares``, a repair run with two dead rows and two stuck
       columns that spends every spare. Every storage access must equal the
       model's in cycle, address and data, and the pins on every cycle and
       the 21 register reads (fail counts, outcome, verdict, solution and
       repair set of both memories) must equal the model's. Icarus starts the
       netlist from X with ``mb_auto`` low, so no power-on run starts, and
       with a storage model whose words start unknown. On each of the 416
       clocks after an eight-clock reset, ``mb_busy``, ``mb_done``,
       ``mb_pass``, ``irq``, ``pready``, ``pslverr``, ``fn_rdata`` and
       ``prdata`` must be known and idle, 97 register reads must return the
       specification's reset values (``STATUS`` bit 5 not compared), and a
       write to each memory in the first cycle after the reset must read back
       on ``fn_rdata`` from a read in the next cycle and again from a read
       after the register reads, so no access reached the storage while the
       block stood idle. ``fn_rdata`` must be 0 in every other cycle
   * - ``make mbist_seeds``
     - the memory BIST's whole suite at both builds on the simulation seeds
       2 to 11, each seed changing the initial state of every flop and the
       testbench's own random choices, and 200 random cases from
       ``dv/model/mb_random.py`` on seeds 1,000 to 1,199, each at one build
       (about a fifth at the full build) and checked against the model. Three
       in five cases cover every mode, both orders, every background mask,
       built-in and random tables with pauses, program errors, every fault
       type, repairs loaded over APB, traffic on unselected memories, aborts
       and each reset in a run. One in five has a power-on run with a reset
       of one domain before, in, at the end of or after it, and one in five
       has a reset pair that overlaps or just misses, while idle or near the
       end of a software or power-on run. The generator prints how many
       drafts of each kind the model refused
   * - ``make lbist_long``
     - the controller's phase of 2^24 patterns at M = 4 (L = 1, W = 16),
       where ``PATTERN`` wraps, built without coverage and run to its end
       against the model, with a three-hour time-out

For this state of the design we ran, on its final RTL, ``make pnr`` of
``gd_codec`` at M = 4 and of ``gd_mbist`` at NMEM = 4, ``make gls`` of the
three netlists, ``make synth`` of the full build and with ``GD_TOP=gd_mbist``
and ``GD_TOP=gd_occ``, and ``make mbist_seeds``. The other runs were not
repeated, and their earlier results stand: of the codec's files only
``rtl/gd_apb_regs.v`` changed since the layouts of its units at M = 9, and
none of those layouts includes it; the diagnosis decoder of ``make crosscheck`` did not
change; and the logic BIST controller's RTL did not change since its layout,
its synthesis and ``make lbist_long``. The clock controller has not been laid
out or run at gate level.

Logic BIST controller
---------------------

The controller is verified the same way, from ``doc/lbist_interface.rst``
alone. The model (``dv/model/lbist.py``) simulates the schedule one clock at a
time, with the testbench's clock-controller model, and predicts every shift
and its chain inputs, every request, the end cycle and every result register.
It computes the golden signatures of a program by a fault-free run. The case
writer ``dv/model/lb_gen.py`` turns a JSON case in ``dv/tests/cases/lbist/``
into ``setup.hex``, ``program.hex``, ``faults.hex``, ``shifts.hex``,
``requests.hex`` and ``result.hex``. A case can name variants with another
abort cycle, clock-controller mode or latency, which the writer puts in
subfolders of its own.

The testbench (``dv/lbist/``) loads the program over APB, starts the run and
compares every ``lb_shift_en`` cycle and ``lb_scan_in`` bit, every request
rise, the end cycle and the registers with the model's files. Its chain model
implements the specification's circuit-under-test model with X chains, X
cells, inverted cells and stuck-at tails, and drives fresh random bits for X
sources and chains at or above N, so a masked X that leaked into the MISR
would fail the test. On every clock it checks the ``lb_req_sel`` rule, that
the request never falls before the synchronized acknowledge rose, that a
capture begins only while the handshake is idle, that the chains never shift
during a handshake, that the chain outputs are low during a controller
reset, and that ``irq`` is low during a register reset and in the first cycle
after it.

``dv/lbist/run.sh`` builds both sizes, writes the cases and runs every case and
directed test. ``LBIST_BUILDS`` and name filters select a subset.

.. list-table::
   :header-rows: 1

   * - group
     - tests
   * - one and many phases
     - one-phase pass, every flag combination, 256 reseed-only phases, a
       failing then a passing phase, stop on fail
   * - sizes
     - N = 32, 33 and 511 (and 1, 2, 3, 13 and 15 at M = 4), L = 1, 2,
       8,192, cadence 1 to 8 with one signature, weight density over at least
       65,536 load shifts with all seven codes
   * - X and faults
     - X on a masked chain and on eight masked cells on several seeds, the
       same X unmasked failing, a stuck-at tail failing in the right first
       phase, two inverted cells on the closest pair of columns in the same,
       adjacent and distant unload cycles
   * - abort and errors
     - abort in the start wait, fetch, shift, capture (at its first cycle, in
       progress and late), flush, drain and compare, each program error alone
       and meeting an abort, late, missing and stuck acknowledges, the limit at
       its edge
   * - registers
     - ``reg_reset``, ``reg_refused``, ``reg_w1c``, ``reg_irq`` (which ends
       with ``irq`` checked in every cycle around a register reset that finds
       it high)
   * - polling, stuck handshakes and resets
     - ``lb1_poll``, ``lb1_reset_cut``, ``lb2_start_stuck``,
       ``lb2_capture_stuck``, ``lb4_reset_hs`` at latency 0, 1 and 20,
       ``lb4_limit_late``, ``lb4_midrun`` (a controller reset and a register
       reset alone in shift, capture and compare, with an APB access in the
       first cycle after each), ``lb4_prog_access``
   * - resets and status
     - ``prog_cmd_reset`` (a ``PROG_CMD`` in the last cycle before a
       controller reset and one inside it), ``abort_after_preset`` (a
       ``CTRL`` abort during and after a register reset that aborted the
       run), ``both_resets_ack`` (both resets while the acknowledge is high),
       ``reset_counts`` (a controller reset at every compare and the cycle
       after it, with the results checked against the model's cut run), and
       ``status_walk`` (``STATUS`` and ``PATTERN`` read on every clock of the
       case's run with its abort, without it, and with the acknowledge stuck
       high to the limit, against the model's trace, at M = 9 and M = 4,
       every state code read)
   * - reset edges
     - ``reset_edges`` (the two reset pins falling together or one to four
       clocks apart, released in either order, touching and apart, each
       during a run whose first request waits for its acknowledge and while
       idle with the request of a run that ended at the limit still open.
       The request, ``lb_req_sel`` and ``lb_chain_sel`` are checked on every
       clock, with ``RESULT``, ``ERR`` and ``STATUS`` between pulses that do
       not overlap and after both, and a clean run against the model after
       each), ``reset_edges_short`` (the same with the pins low together for
       one to three clocks), ``prog_cmd_sweep`` (a ``PROG_CMD`` write and
       read in every cycle from three before the ``rst_n`` pin falls to four
       after the controller reset ends, with ``PSLVERR``, ``PROG_ADDR``, the
       staged word and both program words read back) and ``status_preset``
       (``STATUS`` and ``PATTERN`` read on every clock through a register
       reset in a capture and in a load of the second phase, against the
       model's trace of the same abort, reads in the reset refused), all at
       M = 9 and M = 4

The system test (``dv/lbist/system/``) puts ``gd_codec``, ``gd_lbist`` and
``gd_chain_mux`` on one set of chains and one clock controller, with the
mux checker. Each of its eight tests runs a codec vector case, a controller
run and the codec case again, each against its model, at M = 4 and M = 9, and
four of them reset the controller in mid-run before the second codec case.
The codec's and the controller's capture functions are the same, so one chain
model serves both.

The model's own tests (``dv/model/test_lbist.py``) check the tables with code
of their own (independent phase shifter outputs, their separation, the
compactor columns and the MISR cancellation rule), each weight's density, the
pattern length L · cadence + W + 1 at every cadence and the independence of the
signature from cadence, window and latency. They also check that the register
reset walk's folders place the reset where the test needs it and that the
writer refuses a variant of any other field.

Memory BIST and repair engine
-----------------------------

The memory BIST is verified from ``doc/mbist_interface.rst`` alone, by a model
and tests written from the specification without the RTL. The model
(``dv/model/mbist.py``) runs the element table, the backgrounds and both
address orders on a faulty storage, and predicts the cycle, address and data
of every access at the storage pins of every memory, the fail stream, the
analyzers' solution, the staging and commit of the repair, every result
register and every change of ``mb_busy``, ``mb_done``, ``mb_pass`` and
``irq``. It checks its own analyzer on every case against a brute-force search
over every choice of up to two rows and two columns. The case writer
``dv/model/mb_gen.py`` turns a JSON case in ``dv/tests/cases/mbist/`` into a
timed script of APB transfers, functional accesses and reset pin changes, and
files of the expected traces, pins and register reads.

The testbench (``dv/mbist/``) replaces the macro model and the reduced build's
storage array by storage models that inject the case's faults: stuck-at,
transition, idempotent and state coupling, address decoder faults, stuck
columns, dead rows, retention faults that only a pause finds, and faults in
the spare columns 36 and 37. They share one body with the model's fault
semantics. The case player drives the script and checks every access at the
storage pins in its cycle, the pins on every cycle and every register read.
The functional driver keeps its own scoreboard and checks every read two
cycles later and ``fn_rdata`` at 0 in every other cycle. Directed tests
compute their expectations from the specification's rules with a schedule of
their own.

``dv/mbist/run.sh`` builds both sizes and runs every directed test and case.
Besides the unit checkers, a checker bound to the ``gd_mbist`` top
(``dv/sva/gd_mbist_chk.sv``) asserts in every simulation that while
``mb_busy[k]`` is high, memory k's storage pins carry exactly the test
operation of two cycles earlier and its spare rows change only by a test
write, and that the pins of a memory not under test carry exactly its
functional request.

.. list-table::
   :header-rows: 1

   * - group
     - tests
   * - modes and programs
     - test, repair and verify runs, both orders, every background, pauses,
       user tables of up to 16 entries and six-operation elements, March C−
       on 2,048 words with its 6 + 10N schedule, one to NMEM memories
   * - repair
     - zero, one and two rows and columns and their mixes, unrepairable
       memories, spare-column faults, streams that only one order repairs, a
       live set extended by a later run, a fresh run, a repair loaded over APB
       and verified
   * - registers and errors
     - ``reg_reset``, ``reg_refused``, ``err_w1c``, ``err_drop_clear``,
       ``irq``, ``prog_errors``, ``mb4_empty_fields``
   * - functional traffic
     - ``fn_unselected`` (traffic on unselected memories through a whole run),
       ``fn_dropped``, ``mb4_unselected``
   * - abort and resets
     - ``abort_passes``, ``abort_edges``, ``preset_run``, ``rst_traffic``,
       ``both_resets``, each reset alone in mid-run and in mid-traffic with an
       access in the first cycle after it ends
   * - resets, aborts and drops that meet a run
     - the cases ``mb8_*``: resets of the two domains that meet in a power-on
       and a software repair run in each order, and a functional reset in
       the drain of a run that a register or ``CTRL`` abort ended. The cases
       ``mb9_*``: the result registers read in many cycles of test, repair
       and verify runs, ``STATUS`` bit 7 for aborts around the raw pass's
       end, aborts next to a functional reset in the power-on run, drops
       next to each reset and a reset of both domains in the cycle after a
       run's end. The cases ``mb10_*`` and the directed test
       ``abort_raw_end``: ``MEM_RESULT`` bit 3 of faulty and clean memories
       read in every cycle of repair runs aborted from E0 − 1 to E0 + 2, with
       write-first and read-first programs. The cases ``r_*`` of the release: drops, aborts and resets
       in each cycle around a run's start and end, spent and sparse live sets
       and the column shifter's edges
   * - power-on and reset cases
     - ``mb1_poweron``, ``mb1_restart``, ``mb1_auto_late``,
       ``mb2_reset_raw``, ``mb2_reset_verify``, ``mb2_reset_pause``,
       ``mb3_extend``, ``mb3_fresh``, ``mb3_cut``, ``mb5_preset`` and the
       model cases of the same names (none for ``mb1_auto_late`` and
       ``mb3_cut``), and the cases ``mb6_*`` and ``mb7_*``
       of the power-on flag: a register reset after, in, at the end of and
       before a power-on run, resets that meet or just miss each other, an
       abort in the drain of a run that a register reset aborted, a start cut
       by a register reset, and ``mb_auto`` rising after a software run

The analyzer has a unit testbench (``dv/unit/mb_bira/``) at ADDR_W = 11 and 5.
Its generator writes more than 12,000 fail streams a size on a fixed seed,
among them words with two and three uncovered columns, stuck columns, dead
rows, streams that only one of the six orders repairs, streams one spare short
and live sets with spent spares, with idle cycles and non-raw words mixed in.
The expected outcome and solution come from the model's analyzer and from a
second analyzer written in the generator, and every stream is checked against
the brute-force search (``dv/model/mb_search.py``). The testbench also checks
that the hardware's solution covers every word and has the fewest spares of
the six orders' results.

The model's own tests (``dv/model/test_mbist.py``) check the March C− length,
the background formulas, both address orders, the column shifter for all 742
skip sets, the analyzer against the brute force on 4,000 random streams, each
fault type, the abort rule, and the rules of resets, aborts, drops and
result reads that meet a run.

The memory BIST's 97 cover points are in its bound checkers in ``dv/sva/``
and in the testbench's cover module. With the codec's 48, the controller's 43
and the clock controller's 42 they make the 230 of ``make coverage``.

.. list-table::
   :header-rows: 1

   * - checker
     - points
     - what they record
   * - ``dv/mbist/gd_mb_tb_cover.sv``
     - 46
     - each mode, order and direction, each background and all four together,
       the built-in and a user table, six-operation elements, pauses, fresh
       and power-on runs, an abort in the raw pass, the verify pass, a pause,
       the gap between passes and at the run's end, each reset in a run, a
       pause and traffic, both resets together, a dropped access, a program
       error, each outcome, a bad verdict, passed and failed runs, and every
       fault type seen failing
   * - ``gd_mb_seq_chk.sv``
     - 10
     - a completed run, a commit, a verify pass through the staged set, a
       pause of more than one cycle, an abort in a march element, in a
       pause, in the drain and in the staging cycle, an abort that meets the
       run's end,
       and a second background
   * - ``gd_mb_regs_chk.sv``
     - 8
     - a program error, an error event meeting its clear, a write refused
       during a run, a refused ``MEM_REPAIR_COLS`` write, the power-on start,
       a functional reset in a run, a rising pass and a rising ``irq``
   * - ``gd_mb_bira_chk.sv``
     - 6
     - an order that fails, a four-entry set, an unrepairable stream, a word
       with two uncovered columns, a repair on a live set and fail words on
       consecutive clocks
   * - ``gd_mb_collar_chk.sv``
     - 6
     - a dropped access, functional read data, a raw and a verify fail word,
       a saturated fail count and fail words on consecutive clocks
   * - ``gd_mb_ram_chk.sv``
     - 5
     - a spare row written and read, a repaired write with two skipped
       columns, a read in the cycle after a write to the same address, and a
       repaired read outside the spare rows that returns the word last
       written through the column shifter
   * - ``gd_mb_repair_chk.sv``
     - 4
     - a commit of a repair, a commit withheld for an unrepairable memory, a
       verify pass through a staged set that differs from the live set and an
       APB write that changes the live set
   * - ``gd_mbist_chk.sv``
     - 7
     - a functional write to a busy memory, the same in the cycle of a test
       write at the pins, a spare row written by a verify pass, a run ended
       by a functional reset, and on a free memory a write to a live spare
       row with a live column, a read from a spare row and a read through a
       skipped column
   * - ``gd_mb_pattern_chk.sv``
     - 3
     - a fast-row down element, an inverted checkerboard operation and a
       verify-pass operation

On-chip clock controller
------------------------

The clock controller is verified from ``doc/occ_interface.rst`` alone, by a
model and tests written from the specification without the RTL. The model
(``dv/model/occ.py``) steps one ``clk`` cycle at a time and counts every
domain clock in its own edges. It runs the sequencer, the domain service
states, the captures in both orders, the pulse generators with the crossing
rules, the watchdog, the condition chain, the registers and both resets with
their synchronizers, and predicts every output on every cycle and every rising
edge of every ``dom_clk_out``. Simulation has zero delays, so the crossings
are exact, and every domain edge falls 5 ps off the 10 ps grid of the ``clk``
edges, so no edge of a domain ever meets an edge of ``clk``. The case writer
``dv/model/occ_gen.py`` turns a JSON case in ``dv/tests/cases/occ/`` into the
edge list of each domain clock, the pins of every cycle with the expected
outputs, and the expected rising edges of every domain output.

The testbench (``dv/occ/``) drives the domain clocks from the edge lists,
plays the pins, compares every output under its mask and the full list of
output edges. A clock monitor in simulated time checks, independent of the
model, that no high or low phase of a domain output is shorter than the
shorter half period of its two sources, that every output edge is one edge of
one source, that mission mode passes every input edge, that a scan enable
never changes while its domain's output is high or at its edge, and that the
scan enable is low for the settle counts around every burst. Directed tests
take their expected values from the specification. ``dv/occ/README.rst``
lists the cases, the monitor's rules and exceptions, the directed tests and
the cover points.

The ``withdrawal_*`` cases drop the request in every cycle from r + 1 to A of
slow and at-speed captures, each followed by a full capture, and drop it in
A − 1 twice in a row and before a request that falls in its own A. They read
``ERR``, ``CAPTURES`` and ``LATENCY`` after every capture.

The system test (``dv/occ/system/``) places the codec, the logic BIST
controller, ``gd_chain_mux`` and ``gd_occ`` on one set of chains spread over
four domains, each domain's chains clocked by its ``dom_clk_out`` and steered
by its ``dom_scan_en``, with the condition chain stitched into one codec
chain. The codec and controller models take an optional capture description
(``dv/model/occ_capture.py``) and apply the capture function once per pulse
in order, with cells that depend on unordered pulses marked unknown and
masked by the case. ``dv/occ/system/README.rst`` lists its tests.

Checkers bound to the units and to the top (``dv/sva/gd_occ*_chk.sv``) run in
every simulation: the two gates of a domain never enabled together, the scan
enable unchanged while a gate is enabled, fast pulses only in slots whose
condition bit is 1, the handshake, the service states, the watchdog and the
register rules. Verilator 5.052 gives wrong results for ``|=>``, ``##1`` and
sampled value functions on signals declared inside a generate loop: in a
small test such an assertion both failed without cause and missed a real
violation. The checkers therefore keep such previous values in flops of their
own. A search of every checker found the pattern also in one assertion and
one cover point of ``dv/sva/gd_mbist_chk.sv``, which now use flops as well.

The formal proofs at ``NDOM = 2`` (``dv/formal/gd_occ.sby``) run with both
domain clocks and ``clk`` free, any of them toggling at any step of the formal
time base (times of the last ``.ci/run``, one core a task beside its other
targets; run alone, the three unbounded tasks side by side took 265 s, 1,174 s
and 1,435 s), with ``test_mode`` static, the requester's and the APB inputs
changing only at ``clk`` edges and every ``rst_n`` pulse at least four edges
of ``clk`` and of each running domain clock long.

.. list-table::
   :header-rows: 1

   * - task
     - property
     - result
   * - ``gates``
     - the two gates of a domain never enabled together, and the scan enable
       never changing while a gate is enabled
     - proved unbounded (abc pdr, 2,176 s)
   * - ``stopped``
     - the same, where a stopped domain clock may miss a control reset
     - proved unbounded (abc pdr, 2,311 s)
   * - ``slots``
     - a pulse passes the fast gate only in a slot whose condition bit is 1
     - proved unbounded (abc pdr, 2,455 s)
   * - ``progress``
     - every request acknowledged within the bound, while every clock runs
       and when one domain clock stops for good, with N = 6, P = Q = 1 and
       every running clock holding a level for at most two steps (bound 24
       cycles from q)
     - bounded at 80 steps, which reach the first capture after the reset (abc bmc3, 472 s)
   * - ``cover``, ``return``
     - a domain lost, a together at-speed capture, a staggered capture, and a
       held domain returning
     - every cover reached, a domain lost at step 32, a together capture at 34, a staggered one at 41, a held domain returning at 56 (96 s and 1,504 s)

Mutants 62 to 71 are drawn over the block's
units and run against ``OCC_BUILDS=2 bash dv/occ/run.sh``. Mutants 63 and 67
widen a slice of the ``LIMIT`` write mask whose extra bits are cut off by the
8-bit field, and eqy proves them equivalent.
