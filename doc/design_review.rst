Design review
=============

Before design work we worked concrete cases through the specification and
recorded each fault that a case could show (DR-1 to DR-10). A second pass over
the specification and the requirements added cases R-1 to R-6. Cases R-7 and
R-8 were worked through when the read-hold flops were removed and the
active-chain decode was shared. Every fix below is in the specification
(``doc/interface.rst``), and each row names the test or run that covers it.
Test names refer to case files in ``dv/tests/cases/`` and directed tests in
``dv/tb/``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Diagnosis on, a repeat of 256 or the end-of-stream flush. Repeats
       expanded without stream bits shifted 256 times while the 256 expected
       words needed at least 288 clocks, so late compares used missing words.
     - high
     - With diagnosis on and an unload pending, every expected word of a repeat
       or flush becomes its own one-shift queue entry, so each compared shift
       waits for its word through the ordinary shift rule.
     - ``diag_repeats_c{1,4,16}_cad{1,8}``
   * - DR-2
     - Diagnosis on, end of stream after the last capture. Closing at the
       end-of-stream codeword threw away the flush's expected words, and the
       decoder waited for payload that never came.
     - high
     - The decoder closes the stream one cycle after the end-of-stream payload.
       Only the rest of the last sample is padding.
     - every diagnosis case ends with a compared flush
   * - DR-3
     - Cadence 8, ``tst_en`` dropped right after the last bit with about twelve
       codewords still in the funnel. The stream was closed as aborted.
     - high
     - A falling ``tst_en`` only stops sampling. The stream closes at the end of
       stream, or abnormally only when the head item lacks bits.
     - ``tst_en_drop_cadence8``
   * - DR-4
     - Diagnosis on, a short pattern padded to L or a repeat cut at L. Pad
       shifts had no expected word and the excess words of the cut repeat
       shifted every later compare.
     - high
     - Pad shifts are never compared. The decoder consumes and drops the
       expected words of cut and excess codewords.
     - ``diag_short_long``
   * - DR-5
     - Abort or codec reset while ``occ_capture_req`` is high and not yet
       acknowledged. The request dropped early, or a stale acknowledge closed
       the next pattern.
     - high
     - A raised request is always completed. The handshake has its own reset,
       asserted only with both resets, and the sequencer waits for it after a
       codec reset.
     - directed ``capture_abort_lat{0,1,20}`` and
       ``capture_reset_lat{0,1,20}``, handshake assertions in
       ``gd_capture_hs_chk``
   * - DR-6
     - Stream 1 (N = 511) ends with the log full and 32 syndromes queued, and
       stream 2 (N = 32) follows. Stream 2 waited for software, or the queued
       syndromes were judged against N = 32 and pattern numbers restarted.
     - high
     - The codec is idle once the sequencer and the compactor are empty. Each
       queue entry keeps its stream's N. Pattern numbers run from the codec
       reset across streams.
     - ``back_to_back_n``
   * - DR-7
     - Chain 0 fails alone. Eight steps of 64 branches include branch 511,
       which repeats chain 0, so chain 0 and every pair (0, j) were reported as
       more than two.
     - high
     - Branches run from 0 to 2^M − 2 only.
     - ``diag_decoder_m9`` (every single and double failure),
       ``make formal`` at M = 4
   * - DR-8
     - L = 8,192, one failing cycle in eight. Three APB transfers per record
       left no margin, and one idle clock per transfer lost records.
     - high
     - Two words per record, the second pops. The drain rate is stated as the
       condition of the no-loss guarantee.
     - ``rate_one_in_eight``, ``m4_rate_one_in_eight`` (drained during the
       run), ``rate_above``, ``queue_and_log_full``
   * - DR-9
     - The funnel loop as first designed (length decode, compare, subtract,
       shift, insert) was estimated at about 24 logic levels, 2.55 ns of the
       2.78 ns period before wires.
     - medium
     - Class lengths, compares and remainders are precomputed from registered
       state, and the decode only selects.
     - ``make synth``, worst path through the funnel reported in the README
   * - DR-10
     - The slice queue was sized for the one-way latency. The credit loop is
       longer, so four entries gave at most 0.67 slices per clock.
     - medium
     - Six credited entries for a five-cycle loop, plus one slot for the end of
       stream.
     - ``hits_w2`` to ``hits_w8``: exactly one slice per clock
   * - R-1
     - The converter fixes every sample clock in advance, but shifting resumed
       when the acknowledge arrived. One clock of extra acknowledge latency on
       silicon moved every later sample.
     - high
     - The acknowledge is synchronized, and shifting resumes exactly W clocks
       after the capture starts (W programmed). A handshake that is not done
       by then sets the capture timeout error.
     - ``occ_latency_0``, ``occ_latency_1``, ``occ_latency_20`` (one
       trace at three latencies), ``capture_timeout``
   * - R-2
     - A reset asserted asynchronously in one domain clears flops that the other
       domain samples in the same clock, so the log could store half a record.
     - high
     - Reset assertion and release both pass the three-flop synchronizer, and
       signals into the other domain are gated one clock earlier.
     - directed ``codec_reset`` (log, errors and overflow kept)
   * - R-3
     - Diagnosis on, ``tst_en`` falls inside the end-of-stream words. No close
       rule applied, and the next stream was taken as the missing words.
     - high
     - The abnormal close applies until the end-of-stream payload is consumed,
       and the fall of ``tst_en`` is latched for the stream.
     - ``truncated_in_flush``
   * - R-4
     - After a codec reset, a withdrawn request was still answered by the clock
       controller during the next load.
     - high
     - As DR-5: the handshake survives a reset of one domain and is completed
       before the first shift.
     - directed ``capture_reset_lat{0,1,20}``
   * - R-5
     - End of stream while a pattern is open had no defined outcome.
     - medium
     - Order error, the expected words are consumed and dropped, the pattern is
       padded to L uncompared and closed without capture, and there is no
       flush.
     - ``eos_pattern_open``, ``eos_pattern_open_diag``
   * - R-6
     - The log is empty when ``LOG_HEAD0`` is read, a record arrives, and the
       following ``LOG_HEAD1`` popped the record unseen.
     - medium
     - ``LOG_HEAD1`` pops only after a ``LOG_HEAD0`` read that returned valid
       since the last pop.
     - directed ``log_pop``
   * - R-7
     - The read-hold flops of the SRAM wrapper are removed. A later change
       that uses the SRAM word on a clock after a write or an idle clock would
       read undefined data and still pass the tests, because the simulation
       model returned a stable value.
     - medium
     - The dictionary store checker asserts that the word is used only on the
       clock after a read, and the SRAM model returns random bits after a
       write or an idle clock.
     - ``a_ram_word_after_read`` in every test
   * - R-8
     - The active-chain vector is registered once at stream open. If the next
       stream opened while the last unload of the previous one was still in
       the X-mask, that unload would be masked with the new chain count.
     - none
     - No change needed. A stream opens only when the codec is idle, which is
       at least five clocks after the last unload shift is decided, and the
       X-mask last uses the vector one clock after that decision.
     - ``stream_boundary_n``, ``stream_boundary_x`` and their ``m4_`` cases,
       ``a_active_at_open`` in the front end checker

Logic BIST controller
---------------------

Cases LB-1 to LB-4 were worked through the controller's requirements and the
codec rules it reuses before design work, and cases LB-5 to LB-11 through its
specification, ``doc/lbist_interface.rst``, once it was written. Every fix is
in the specification. Case names refer to ``dv/tests/cases/lbist/`` and
directed tests to ``dv/lbist/``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - LB-1
     - Run 1 passes. Software starts run 2 and polls done, or takes the
       interrupt, and reads done and pass from run 1 while run 2 runs. A
       system reset then cuts run 2, and the results read started, done and
       pass.
     - high
     - Accepting a start clears done, pass, the counts, the signatures and the
       run's error flags on the same clock. Only the end of a run sets done.
     - ``dir_lb1_pass`` then ``dir_lb1_fault`` polled from the first clock
       (``lb1_poll``), and ``dir_lb1_cut`` read after a controller reset
       (``lb1_reset_cut``)
   * - LB-2
     - The acknowledge is stuck high at a capture. The request never rises,
       a limit counted from the request never starts, an abort waits for a
       shift boundary that never comes, and only ``rst_n`` recovers the block.
     - high
     - The 4,096-clock limit counts from the capture point and from the start's
       wait. An abort during a capture whose request has not risen ends the run
       at once.
     - ``lb2_start_stuck``, ``dir_lb2_capture`` (``lb2_capture_stuck``),
       ``ack_stuck_high``, ``abort_start_wait``, ``abort_missing_ack`` and the
       register reset during the wait in ``lb2_capture_stuck``
   * - LB-3
     - Columns {3, 17, 40} and {4, 18, 41}: chain a fails in unload cycle k and
       chain b in k + 1. The MISR shifts the first error onto the second and
       they cancel, so the phase passes.
     - high
     - The column generator rejects every pair where one column is the other
       stepped d times by the MISR, for d from 1 to 8,192.
     - the generator's own check, the independent check in
       ``dv/model/test_lbist.py``, and the cases ``lb3_adjacent``,
       ``lb3_distant``, ``lb3_same_cycle``, ``m4_lb3_adjacent`` and
       ``m4_lb3_distant``
   * - LB-4
     - A controller reset two clocks after ``lb_capture_req`` rises, or a run
       ending at the limit, withdrew the request. A clock controller that had
       latched it captured in the next run's first load.
     - high
     - The handshake is reset only by both resets. ``gd_chain_mux`` has a
       request select that stays with the controller while its handshake is
       open. After any reset and at every start, no shift and no request until
       the handshake is idle.
     - ``lb4_reset_hs`` at latency 0, 1 and 20 with a start in the first cycle
       after the reset, ``lb4_limit_late``, the testbench's every-clock request
       rules, the system test's reset cases, the proof in
       ``dv/formal/gd_lbist.sby``
   * - LB-5
     - Both resets while the acknowledge is high, the acknowledge held past the
       release, and a start in the first cycle after. The synchronizer is
       cleared by the reset, so the handshake reads idle and the first load
       shifts while the clock controller still captures.
     - medium
     - The specification requires the clock controller to be reset with both
       resets, as the codec's does.
     - none, it is a rule for the system around the controller
   * - LB-6
     - A run ends at the limit with its request still raised. Software hands
       the chains to the codec, whose request the mux does not pass while
       ``lb_req_sel`` is high, and nothing shows software why.
     - medium
     - ``STATUS`` bit 16 shows ``lb_req_sel``, and software must see it low
       before the codec uses the clock controller again.
     - ``reg_refused``, ``lb2_capture_stuck``
   * - LB-7
     - The first design asserted the resets asynchronously, the
       specification after three clocks. With ``clk`` stopped at the reset,
       the outputs would hold.
     - medium
     - No change. Assertion stays synchronous, as in the codec, so that neither
       domain sees the other half cleared. The specification requires ``clk``
       to run while a reset pin is low.
     - the reset tests check the outputs from the first cycle of each reset
   * - LB-8
     - A phase of 2^24 patterns: ``PATTERN`` wraps to 0 at its last capture.
     - low
     - ``PATTERN`` is specified modulo 2^24.
     - ``long/dir_m4_pattern_wrap`` through ``make lbist_long``, outside CI
       because it takes about 3·10^8 clocks
   * - LB-9
     - ``lb_req_sel`` was given as "request high or acknowledge not yet fallen"
       and as an OR of flops, which differ by one clock.
     - low
     - It falls in the cycle after the handshake completes.
     - the every-clock rule in the testbench and the system test
   * - LB-10
     - A ``PROG_CMD`` in the last cycle before a controller reset, with the
       macro access registered in the controller domain, is lost.
     - low
     - The macro is accessed in the access cycle, and the staging registers are
       loaded by the register domain.
     - ``prog_cmd_reset`` (a ``PROG_CMD`` write and read in the last cycle
       before a controller reset and inside it)
   * - LB-11
     - A register reset aborts a run, and a later ``CTRL`` abort while the run
       still completes would set the aborted flag that the register reset
       forbids.
     - low
     - A run that a register reset aborted records nothing more.
     - ``lb2_capture_stuck`` (register reset during the wait)

Memory BIST and repair engine
-----------------------------

Cases MB-1 to MB-5 were worked through the engine's specification before
design work, in ordinary operation, limits, errors, mode changes and the
budgets. The six-order redundancy analyzer is checked against a brute-force
repair search on 12,012 fail streams per size (``mb_bira_addr5``,
``mb_bira_addr11``), among them stuck columns, dead rows, mixed row and
column faults, words with many failing bits and faults in the spare columns,
and is proved complete at the reduced build (``gd_mb_bira.sby``). MB-6 came
later and replaced the power-on rule of MB-1. Every fix below is in
``doc/mbist_interface.rst``. Case names refer to ``dv/tests/cases/mbist/``,
played by ``dv/mbist/``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - MB-1
     - ``mb_auto`` strapped high. A repair run with pause elements finds a
       stuck column and a retention cell and repairs both. A watchdog then
       asserts ``rst_n`` alone, and at its release the power-on run starts
       again with the built-in table, which has no pause. It replaces the
       repair by the column alone and drops the image pipeline's accesses for
       half a millisecond.
     - high
     - A register-domain flag, set when ``presetn`` ends and cleared when the
       power-on run completes or is aborted, starts the power-on run. A
       functional reset alone never starts a new one, and one that cuts the
       power-on run short makes it start again.
     - ``mb1_poweron`` (power-on run, then a functional reset alone and no
       second run), ``mb1_restart`` (a functional reset in the power-on run,
       which starts again and completes)
   * - MB-2
     - ``rst_n`` alone at clock 10,000 of a run. The results read started and
       not done, the done interrupt never rises and ``mb_done`` stays low, so
       software and the safety manager wait for ever.
     - medium
     - A run ended by a functional reset is recorded as done, aborted and not
       passed, and ``mb_done`` rises with ``mb_pass`` low. Busy comes from the
       sequencer's state.
     - ``mb2_reset_raw``, ``mb2_reset_verify``, ``mb2_reset_pause`` (results,
       pins and a new start in the first cycle after the reset)
   * - MB-3
     - Memory 0 holds a row repair loaded from non-volatile memory for a
       retention cell. A repair run of the built-in table finds a stuck
       column, loads it in place of the row repair, and is aborted in its
       verify pass. The live set now holds an unverified repair and the row
       repair is lost. A completed run loses it too.
     - medium
     - The verify pass runs through a staged copy, and the staged sets are
       written to the live sets only when the run completes. An abort or
       either reset leaves them. The analyzers start from the live set with
       its spares spent, unless the fresh bit asks for a new analysis.
     - ``mb3_abort_verify``, ``mb3_rst_verify``, ``mb3_preset_verify`` (live
       set unchanged), ``mb3_extend`` (a loaded row repair extended by a
       column), ``mb3_fresh``
   * - MB-4
     - Repair mode with memories 0 and 1 selected and the background mask at
       0. No operation runs, both analyzers see no fail, both loaded repairs
       are erased and both memories read good. A memory select of 0 does the
       same, and unselected memories could be written with empty sets while in
       use.
     - medium
     - An empty memory select, background mask or table is a program error.
       Only selected memories are written. A verdict of good needs at least
       one compared read in the pass.
     - ``r_program_errors`` (each empty field refused), ``mb4_unselected``
       (unselected memories' repair sets and traffic unchanged by a run)
   * - MB-5
     - Memory 1 in functional use with column 5 repaired. ``presetn`` alone
       in mid-line cleared the repair registers, so every stored word read bit
       5 from the faulty column and bits 6 to 35 from their neighbours, with
       no error.
     - medium
     - The live repair sets are cleared only when both resets are asserted
       together. Either reset alone leaves them.
     - ``mb5_preset`` (functional traffic on a column- and row-repaired memory
       through a register reset alone, every word read back intact),
       ``r_both_resets_clear_live``
   * - MB-6
     - ``mb_auto`` strapped high. The power-on run repairs column 5. A later
       software repair run with a pause element adds a spare row for a
       retention cell. ``presetn`` alone then resets the register domain in
       mission mode, as in MB-5. At its release the power-on flag of MB-1 is
       set again, and a fresh power-on run of the built-in table, which has
       no pause, replaces the live set by column 5 alone. The retention cell
       corrupts stored pixels from then on, and every line buffer is taken
       from the image pipeline for about 164,000 clocks with its accesses
       dropped.
     - high
     - The flag moves to the reset of both domains that clears the live
       sets, which replaces the rule of MB-1. Either reset alone keeps it. It
       is cleared when the power-on run completes or a software abort of it
       is accepted, so a power-on run cut short by either reset alone starts
       again and completes.
     - ``mb6_preset_keep`` (the whole case above, no run, live set and
       traffic intact), ``mb6_preset_cut``, ``mb6_preset_cut_long``,
       ``mb6_abort_preset``, ``mb6_both_restart``,
       ``mb6_preset_before_auto``, the full-build cases
       ``mb6_preset_keep_full``, ``mb6_preset_cut_full``,
       ``mb6_preset_cut_raw_full``, ``mb6_both_restart_full`` and
       ``mb6_rst_cut_full``, and the MB-1 tests, of which ``mb1_auto_late``
       now expects no run after a register reset alone
   * - MB-7
     - The first text of the MB-6 fix said both pins must be low together for
       three cycles to clear the live sets and set the flag. A watchdog's
       ``rst_n`` and a ``presetn`` alone that overlap by one cycle clear them
       in the design, and with ``mb_auto`` high a fresh power-on run follows
       in mission mode.
     - medium
     - The specification now states the rule the synchronizers give: both
       pins low at one rising edge of ``clk`` is a reset of both domains,
       however short the overlap.
     - ``mb7_meet_rst_1``, ``mb7_meet_rst_2``, ``mb7_meet_preset_1``,
       ``mb7_meet_preset_2`` (overlaps of one and two cycles in each order),
       ``mb7_miss_rst_first``, ``mb7_miss_preset_first`` (pulses that just
       miss each other), each at both builds
   * - MB-8
     - ``presetn`` alone whose first cycle R is the end cycle E of the
       power-on run. The abort rule made a run ending at A + 1 complete, so
       the specification wanted the staged sets written and the flag cleared.
       The outcomes are reset in cycle R, so the design writes nothing, keeps
       the flag and runs the power-on run again.
     - medium
     - A register reset whose first cycle is at or before E cuts the run:
       nothing is written to the live sets and the flag stays set. The model
       followed the old text and was changed.
     - ``mb7_preset_poweron_before_end``, ``mb7_preset_poweron_end``,
       ``mb7_preset_poweron_after_end`` and the same three for a software
       repair run, at both builds
   * - MB-9
     - ``mb_auto`` low at boot. Software loads a repair and runs a repair
       run. ``mb_auto`` rises later, the flag is still set and the power-on
       run starts, a fresh analysis that replaces the loaded repair.
     - medium
     - None in the design. The flag waits until a power-on run completes or
       is aborted, because a power-on run that a reset cut short must start
       again. The specification now says that ``mb_auto`` is taken only at a
       start and is a strap or an output that the safety manager sets only
       at boot.
     - ``mb7_auto_after_run`` (the power-on run starts when ``mb_auto``
       rises)
   * - MB-10
     - A ``CTRL`` abort accepted in the drain of a power-on run that a
       register reset aborted does not clear the flag, and the run starts
       again.
     - low
     - None in the design. The register reset has already ended the run, so
       the specification now states that such an abort has no further
       effect.
     - ``mb7_abort_drain``
   * - MB-11
     - ``rst_n`` alone in the power-on run. ``mb_done`` is high with
       ``mb_pass`` low from R + 1 until the run starts again, so a safety
       manager that samples the pins during the reset sees a failed run.
     - low
     - None in the design. MB-2 needs the cut run recorded as done, so that
       nobody waits on it. The specification now states the pins in that
       window, and the power-on run starts again three cycles after the
       reset ends.
     - ``mb7_rst_cut_window``, ``mb6_rst_cut_full``
   * - MB-12
     - ``mb_auto`` high. Software aborts the power-on run in cycle E − 1, so
       the abort has no effect on the run, and a reset of either domain
       begins in E and cuts it. The abort has cleared the power-on flag in
       its own cycle, so the power-on run does not start again and the live
       sets stay as the boot reset left them.
     - low
     - None in the design. Software that aborts the power-on run takes over
       its repair, whether or not the abort shortens the run. The
       specification now says that the abort clears the flag also when it has
       no other effect, and the sentences on cut power-on runs name the
       exception.
     - ``r_poweron_abort_end_rst``, ``r_poweron_abort_end_preset`` (both also
       at the full build), ``mb9_poweron_abort_before_rst``,
       ``mb9_poweron_abort_in_rst``
   * - MB-13
     - A functional access is dropped in cycle t of a run, and a reset of
       either domain begins in t + 1. The drop is carried to ``ERR`` in
       t + 1, so the functional reset clears it on the way or the register
       reset holds ``ERR``, and the bit never reads 1.
     - low
     - None in the design. Both resets stop the traffic or the software that
       would act on the bit. The specification now states that such a drop
       is lost.
     - ``r_drop_before_rst``, ``r_drop_in_preset`` (both also at the full
       build), ``mb9_drop_rst_edges``, ``mb9_drop_preset_edges``
   * - MB-14
     - ``presetn`` aborts a run, and ``rst_n`` begins in its drain. The
       register domain no longer holds the run, so ``STATUS`` reads not busy
       from the functional reset's first cycle and nothing is recorded, where
       a functional reset in any other run reads busy in that cycle and
       records done and aborted.
     - low
     - None in the design. The register reset has already returned every
       result, so there is nothing to record. The specification now states
       the outcome, and also that a register reset in the drain of a
       ``CTRL`` abort records nothing.
     - ``mb8_preset_drain_rst`` (also at the full build),
       ``mb8_preset_drain_rst_raw``, ``mb8_preset_drain_rst_verify``,
       ``mb9_abort_preset_drain_rst``, ``r_abort_drain_preset``,
       ``r_abort_drain_rst``, ``mb8_abort_preset_drain``
   * - MB-15
     - A ``CTRL`` abort in cycle E − 1 of a repair run's raw pass. The raw
       pass ends in A + 1 and stages its solution, but the sequencer has
       taken the abort before the verify pass begins, so ``STATUS`` bit 7
       never rises. The specification did not say whether such a run goes on
       to its verify pass.
     - low
     - None in the design. The specification now states that the run stages
       its solution and does not go on to its verify pass, and that bit 7
       reads 1 only after an abort taken from the raw pass's end cycle on.
     - ``mb9_verify_bit_abort_2_before_raw_end``,
       ``mb9_verify_bit_abort_1_before_raw_end``,
       ``mb9_verify_bit_abort_at_raw_end``,
       ``mb9_verify_bit_abort_after_raw_end``

MB-7 to MB-11 were found by working cases through the MB-6 change: resets
that meet, a register reset in each cycle around a run's end and a start,
aborts in the drain and changes of ``mb_auto``. The same cases showed that a
register reset whose first cycle is S + 1 loses the start, which the
specification now states (``mb7_start_lost``, ``mb7_poweron_lost``).

MB-12 to MB-15 were found at release, by working resets, aborts and drops in
each cycle around a run's start, the raw pass's end, the run's end and an
abort's drain through the RTL, and by the cases of resets that meet a run
(``mb8_*``). Each was shown by a case that the model predicts. None needed a
change of the RTL. The same work found that the model recorded a run that a
register reset meets in the drain of a ``CTRL`` abort, which the
specification forbids, and the model was fixed.

On-chip clock controller
------------------------

Cases OC-1 to OC-5 were worked through the clock controller's plan before
design work and fixed in it. When the specification had been written from the
plan, a second pass worked cases through it, cycle by cycle and edge by edge,
at the clock extremes and with resets, losses and requests that meet
(OC-6 to OC-13). Every fix is in ``doc/occ_interface.rst``. Case names refer
to ``dv/tests/cases/occ/``, played by ``dv/occ/``, and ``occ_system_*`` tests
to ``dv/occ/system/``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - OC-1
     - Domain 2's clock stops in its burst in capture n. The watchdog holds it
       and capture n is acknowledged, but its handshake never returns to low.
       Capture n + 1 waits for every handshake before it copies its fields,
       so it is never acknowledged and the codec stalls. Skipping the held
       domain instead would change the condition bits under its frozen
       burst.
     - high
     - Capture fields are per domain and copied only for a domain whose
       handshake is low. A held domain keeps its fields and its ``fire``
       until its ``done`` rises, takes part in no later capture, and only
       domains that are not held are waited for.
     - ``clock_stops_for_good``, ``clock_lost_each_domain``,
       ``clock_lost_reduced``, ``gd_occ.sby`` (``progress``)
   * - OC-2
     - Domain 1's clock stops high with its fast gate open. ``rst_n`` clears
       the enable flops, but the gate's latch cannot change and the domain's
       reset synchronizer cannot release. After the reset the slow gate
       follows ``chain_shift_en`` into an OR stuck at 1, so the domain takes
       no shift, and a short low phase appears when the clock restarts.
     - medium
     - The slow gate opens only while the pulse generator reports its gate
       closed, from its own flops. A domain joins after a reset only on that
       report, under a watchdog. The enable flops take a reset asserted and
       released on their gate's clock.
     - ``stuck_high_then_control_reset``,
       ``stuck_high_then_control_reset_reduced``,
       ``clock_stops_high_mid_burst_reduced``,
       ``reset_at_every_phase_of_a_slot``
   * - OC-3
     - Together order, two at-speed domains at 500 MHz with drifting phase,
       one pulse each. Either pulse may come first, so a flop of one domain
       fed from the other captures the old or the new value by seed.
     - medium
     - In together order the pulses of an at-speed domain have no specified
       order against any other domain. The model predicts the set of pulses
       per domain, and cells that capture across such domains are unknown
       and masked.
     - ``occ_system_m4_speed_together``, ``occ_system_m4_speed_staggered``,
       ``occ_system_m4_mixed_staggered``, ``occ_system_m9_staggered``
   * - OC-4
     - The condition chain is stitched at the head of codec chain j. A slow
       capture with bits 1011 shifted the chain on every slow pulse, so three
       unknown bits entered it and the next unload of chain j failed on a
       good device.
     - medium
     - The condition chain shifts only in shift cycles and holds through
       every capture, slow bursts included.
     - ``occ_system_m4_cond_slow``, ``occ_system_m4_cond_source``,
       ``cond_from_chain``
   * - OC-5
     - An integrator sets the codec's window W from a bound on the latency
       alone. The codec completes its handshake six cycles after the
       acknowledge rises, so a worst-case capture times out.
     - medium
     - The specification and the README state W ≥ L + 7, with the wait for
       the return to low of a capture right after another, for the
       acknowledge latency L.
     - ``occ_system_m4_window_bound``, ``back_to_back_at_100_mhz``,
       ``back_to_back_staggered_reduced``
   * - OC-6
     - After ``rst_n`` a 100 MHz domain joins about 14 cycles after the
       others. A stream that shifts in the meantime shifts the domains in
       service and the condition chain but not the joining domain, so the
       chains lose their alignment with no error.
     - high
     - No cycle is a shift cycle while a domain joins. ``chain_shift_en``
       then passes no pulse anywhere and sets ``ERR`` bit 6.
     - ``shift_while_joining``, ``shift_while_joining_reduced``
   * - OC-7
     - A logic BIST capture is in its burst when ``rst_n`` is asserted with
       the codec's resets. The controller keeps its request high, so after
       the reset a second full capture runs and is acknowledged, and the
       domains have captured twice with no error.
     - high
     - A request high in the last cycle of the control reset and still high
       in t0 is acknowledged without a capture and sets ``ERR`` bit 5.
     - ``request_held_through_reset``,
       ``request_held_through_reset_reduced``
   * - OC-8
     - At a control reset the last allowed slow pulse came at the same edge
       as the fall of every scan enable, a hold race in silicon.
     - medium
     - The slow gates close one cycle earlier, on the early output of the
       control reset synchronizer, so they are closed in the cycle before the
       scan enables fall.
     - ``shift_around_control_reset``,
       ``shift_around_control_reset_reduced``
   * - OC-9
     - A domain clock stops after its reset synchronizer has sampled
       ``rst_n`` low. The domain joins on its stale report, and when the
       clock restarts the generator is reset while in service.
     - medium
     - The specification gives the outcome: the generator is reset by its
       first edges after the restart and then starts a burst whenever it
       sees ``fire`` high with ``done`` low.
     - ``clock_stops_after_reset_sample``,
       ``clock_stops_after_reset_sample_reduced``
   * - OC-10
     - A request that falls while its capture waits for a return to low, and
       rises again, left q at the first rise, so the latency counted cycles
       with no request, and the fall was not reported.
     - medium
     - q is the first cycle of the current unbroken run of the request. A
       request that falls before r sets ``ERR`` bit 5. ``LATENCY``
       saturates.
     - ``request_lost_while_waiting``,
       ``request_lost_while_waiting_reduced``
   * - OC-11
     - An error event and its clear in one cycle. The event reaches ``ERR``
       a cycle after it happens, so "in one cycle" had two readings, which
       differ on the read and on ``irq``.
     - medium
     - The specification names the cycles: the event of cycle t is kept
       against a clear with access phase t + 1.
     - ``occ_err_w1c_n4``, ``occ_err_w1c_n2``
   * - OC-12
     - ``test_mode`` and ``rst_n`` change in the same cycle. The sample point
       of the mode had two readings.
     - medium
     - The mode is the pin just before T_(t0 − 2), and ``test_mode`` must
       be stable three cycles before ``rst_n`` is released.
     - ``mode_sample_point``, ``mode_sample_point_reduced``
   * - OC-13
     - A watchdog limit below the length of a healthy at-speed burst loses
       every running domain at every capture.
     - low
     - The specification gives the minimum limit, ⌊9R⌋ + 3 for the slowest
       domain clock (35 at 100 MHz).
     - ``model_pytest`` (``test_occ.py``)
   * - OC-14
     - An at-speed capture raises ``fire``, and the domain clock stops one
       edge later, with ``fire`` in the first flop of the generator's
       synchronizer. ``rst_n`` passes while the clock is stopped, so the
       generator is not reset and still reports closed, and the domain
       joins. When its clock runs again the kept ``fire`` starts a burst
       while the slow gate follows ``chain_shift_en``, and both gates are
       enabled together.
     - high
     - ``rst_n`` clears the generator's closed report at once. A generator
       that did not see the reset reports closed again only after two of
       its edges in a row with no burst starting and ``fire`` seen low.
     - ``gd_occ.sby`` (``stopped``), ``fire_kept_by_stopped_clock``,
       ``fire_kept_by_stopped_clock_reduced``

OC-14 was found by the formal proof of the gates after the RTL was written,
with a domain clock that stops and misses a control reset.

The same pass found three points of wording, fixed without a change of
behaviour: the minimum width of ``rst_n`` against a slow domain clock, the
staggered order's exception for a domain lost in its burst, and the name L,
which in this block is the acknowledge latency.
