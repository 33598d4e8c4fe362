# GD scan codec

The GD scan codec is a run-time configurable scan decompressor and compactor
for up to 511 internal scan chains. A prefix-coded stream on up to 16 tester
channels is decoded against a 256-entry slice dictionary and shifted into the
chains. The responses are masked and compacted by the BCH(511, 493) parity
matrix into 18 bits per shift cycle. In diagnosis mode every output word is
compared on chip, and a parallel step-by-step BCH decoder names up to two
failing chains per cycle and logs them for APB readout.

The repository also holds its companion, the logic BIST controller
`gd_lbist`, which tests the same chains in the field: a weighted PRPG loads
them, the clock controller captures, and the masked tails are compacted into
a 64-bit MISR and compared with a golden signature per phase, from a program
of phase records in one SRAM macro. `gd_chain_mux` gives the chains to one
block or the other.

This state is release 1.0 of the codec, the logic BIST controller and the
memory BIST and repair engine. Each has passed the layout, gate-level and
other sign-off runs listed under the measured results. It also holds the
first build of the fourth block, the on-chip clock controller, which is
specified, built, tested at the top level and in the system, proved at its
reduced build and synthesized, but not yet laid out or run at gate level, so
it is not released. The known issues at the end list what each leaves open.

The third block is the memory BIST and repair engine `gd_mbist` of the
processor's line-buffer SRAMs. It contains the line buffers themselves, each a
`fakeram7_2048x39` macro with two spare columns in the macro word and two spare
rows in flops, and tests them with a programmable March engine, one operation
per clock on every selected memory. A redundancy analyzer per memory allocates
the spares while the test runs, a second pass verifies the repair, and the
repair registers survive the functional reset.

The fourth block is the on-chip clock controller `gd_occ`, which the codec
and the controller handshake capture with. In mission mode it passes the
processor's functional clocks through. In test mode it gates `clk` into every
clock domain for shift and gives each capturing domain a programmed burst of
up to four pulses, at speed from the domain's own clock or slow from `clk`,
with the domain's scan enable around it.

The codec and the controller are Verilog-2005 with one parameter, `M`. Their
full build has `M = 9` (511 chains, 18 output bits) and the reduced build
`M = 4` (15 chains, 8 output bits), both from the same files. The memory BIST
has two, `NMEM` and `ADDR_W`: the full build has four memories of 2,048 words
and the reduced build two of 32. The clock controller has one, `NDOM`, the
number of clock domains: four in the full build and two in the reduced one.

```
 tst_in[15:0] ─► gd_stream_fe ─► gd_index_dec ─► gd_dict_store ─► gd_shift_seq ─► scan_in
 tst_ready        64-bit funnel   one codeword     SRAM, one         slice queue    chain_shift_en
                                  per clock        access/clock      capture ◄─► gd_capture_hs ◄─► occ_capture_req/ack
                                                                        │ unload tags
 scan_out ────────────────────────────────────────────────────────► gd_xmask ─► gd_bch_compactor ─► tst_out[2M-1:0]
                                                                                    │ syndromes
 APB4 ◄─► gd_apb_regs ◄── gd_fail_log (64) ◄── gd_diag_decoder ◄── gd_diag_queue (32)
```

The logic BIST controller (`rtl/gd_lbist.f`):

```
 APB4 ◄─► gd_lb_regs ◄── results, status, irq
             │ program words (idle only)
             ▼
          gd_lb_prog (256 × 256-bit SRAM) ──► seed, golden, weights, mask, cells
             │
             ▼
          gd_lb_seq ──► gd_lb_prpg (PRPG, phase shifter, weights) ──► lb_scan_in, lb_shift_en
 lb_capture_req/ack ◄─► gd_capture_hs
 lb_chain_sel, lb_req_sel ──► gd_chain_mux ◄── codec scan_in, chain_shift_en, occ_capture_req
 lb_scan_out ──► gd_lb_xmask ──► gd_lb_misr (511 to 64, MISR, golden compare)
```

The memory BIST (`rtl/gd_mbist.f`):

```
 APB4 ◄─► gd_mb_regs ◄── results, first fails, errors, irq, mb_done, mb_pass
             │ element table, mode, select          ▲ solution, live set
             ▼                                      │
          gd_mb_seq ─► gd_mb_pattern ══ test bus ══╗ │        one per memory
 fn port k ─────────► gd_mb_collar ◄══════════════╝─┼──► gd_mb_ram (repair decode, macro, spare rows)
                         │ fail word (row, 38 bits)  │           ▲ repair set
                         ▼                           │           │
                      gd_mb_bira (six analyzers) ──► gd_mb_repair (live, staged)
```

The clock controller (`rtl/gd_occ.f`):

```
 APB4 ◄─► gd_occ_regs ◄── errors, status, counts, irq
              │ order, domains, condition bits, settle, limit
              ▼
 occ_capture_req/ack ◄─► gd_occ_seq ◄── gd_occ_cond ◄── occ_cond_si, shift ──► occ_cond_so
 chain_shift_en ───────►     │ fire[d], slow_en[d], dom_scan_en[d]     ▲ done[d], closed[d]
                             ▼                                         │
                  gd_occ_pulse[d] (on dom_clk_in[d]) ── fast_en ──► gd_occ_clkout[d] ──► dom_clk_out[d]
                                  gd_occ_clkout: fast gate + slow gate ─► OR ─► mux on test_mode
```

## Features

- 32 to 511 active chains, chain length 1 to 8,192, 1 to 16 tester channels,
  index width 2 to 8 bits, dictionary depth 1 to 256, shift cadence 1 to 8,
  all chosen at run time
- hits, hits with one or two inverted chain positions, repeats, literals,
  pattern start with a format change, capture, mask select (dictionary entry
  or single-chain observe) and dictionary write
- a deterministic schedule: the capture window is programmed, so the clock on
  which every stream bit is sampled, every slice enters the chains and every
  word leaves does not depend on the clock controller's latency
- one slice per clock for plain hits at 16 channels
- BCH(511, 493) compactor in two registered XOR stages, on-chip compare in
  diagnosis mode
- on-chip diagnosis: 32-entry syndrome queue, 64 decoder branches per clock
  (eight clocks per syndrome), 64-entry fail log read over APB, exact
  overflow count
- sticky errors for every malformed stream, each turned into a well-formed
  command sequence, so a malformed stream never stalls the sequencer
- two reset domains (codec and registers) with synchronized assertion and
  release

The logic BIST controller:

- 64-bit PRPG and a generated phase shifter with four outputs per chain, any
  two at least 8,192 shifts apart, and seven weights from 1/16 to 15/16 per
  chain
- a program of phase records (seed, pattern count, golden signature, and
  optional weights, chain mask and eight masked cells) in one
  `fakeram7_256x256`, fetched at one word per clock, so a whole test runs from
  one start
- N from 32 to 511 chains, L from 1 to 8,192, shift cadence 1 to 8, capture
  window 16 to 1,023 clocks, a 4,096-clock limit on the clock controller
- masks of inactive chains, of chains per phase and of eight cells per unload
  cycle, decoded a clock ahead
- a 511-to-64 space compactor whose generated columns never cancel in the MISR
  within 8,192 unload cycles, and a 64-bit MISR that steps only on unload words
- abort, stop on fail, program errors, capture timeout, level interrupt, and
  results that survive a controller reset

The memory BIST and repair engine:

- one to eight repairable line buffers of 36-bit words, each a
  `fakeram7_2048x39` with columns 36 and 37 as spares, column repair by
  shifting around up to two skipped columns, and two spare rows of four words
  in flops
- functional read data two clocks after the request, one access per clock,
  with or without repair, and memories not under test in use during a run
- a 16-entry element table (march elements of one to six operations, up or
  down, and pauses of 2^k clocks up to k = 24) or the built-in March C−, four
  data backgrounds, fast-column and fast-row orders
- test, repair and verify modes at one operation per clock on every selected
  memory, with one idle clock per table entry and no other within a pass
- six redundancy analyzers per memory, one per order of the four spares, one
  fail word per clock with no stall, which start from the live repair set or
  empty
- a staged repair set that the verify pass uses and that goes live only when
  the run completes, live sets that survive either reset alone, and APB access
  to them for repairs kept in non-volatile memory
- per-memory fail counts, first fail, outcome, solution and verdict, a
  power-on run for the safety manager with `mb_auto`, `mb_done` and
  `mb_pass`, abort, program errors, dropped-access errors and a level
  interrupt

The on-chip clock controller:

- one to four clock domains between 100 MHz and 1 GHz, asynchronous to `clk`
  and to each other, each with a fast clock gate on its own clock, a slow
  gate on `clk`, an OR and a mission-mode mux, all fixed ASAP7 cells behind
  wrappers
- mission mode passes every functional clock edge for edge with the scan
  enables low, whatever the resets, registers and requests do
- shift pulses on the edge that ends every `chain_shift_en` cycle
- captures of up to four pulses per domain from four condition bits, at
  speed or slow per domain, in together or staggered order, with programmed
  pre- and post-capture settle counts around the bursts
- condition bits from a register or from a scan-loaded condition chain that
  shifts only in shift and holds through every capture
- a watchdog per domain: a domain whose clock stops is held and the captures
  go on without it, and it returns once its clock runs again
- gates that are never enabled together, enable flops whose reset is
  asserted and released on their own gate's clock, and scan enables that
  never change at a shift edge
- sticky errors with an interrupt enable (clock lost per domain, request in
  mission mode, request lost, shift outside shift, mode mismatch), capture
  count, last acknowledge latency and condition bits

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, the file lists `gd_codec.f`, `gd_lbist.f`, `gd_mbist.f` and `gd_occ.f`, the include files (`include/gd_params.vh`, `include/gd_lb_params.vh`, `include/gd_mb_params.vh`, `include/gd_occ_params.vh`, and `include/gd_lb_tables.vh` generated by `include/gd_lb_tables.py`), the register headers `gd_codec_regs.h`, `gd_lbist_regs.h`, `gd_mbist_regs.h` and `gd_occ_regs.h`, lint waivers |
| `dv/model/` | Python transaction-level models of the codec (`codec.py`), the controller (`lbist.py`), the memory BIST (`mbist.py`) and the clock controller (`occ.py`), the captures through the clock controller for the system test (`occ_capture.py`), the case writers, a second reader of the stream that shares no code with the model, and a brute-force repair search (`mb_search.py`) |
| `dv/lbist/` | the controller's testbench and directed tests, and in `system/` the test of the codec and the controller on one set of chains |
| `dv/mbist/` | the memory BIST's testbench: bus-functional models, fault-injecting storage models, the case player and directed tests |
| `dv/occ/` | the clock controller's testbench: real clocks, clock monitor, APB BFM, vector player and directed tests, and in `system/` the test of the codec, the controller, the chain mux and the clock controller on one set of domain-clocked chains |
| `dv/tb/` | module-based SystemVerilog testbench of the codec |
| `dv/sva/` | bound checkers of the units |
| `dv/unit/` | unit testbenches of the front end with the index decoder, of the diagnosis decoder with the galois cross-check, and of the redundancy analyzer |
| `dv/formal/` | SymbiYosys proofs at the reduced sizes |
| `dv/mutants/` | the mutant table and its scripts |
| `dv/gls/` | gate-level runs of the codec's and the controller's `M = 4` netlists and of the memory BIST's reduced-build netlist |
| `dv/tests/cases/` | test cases (model inputs), the controller's in `lbist/`, the memory BIST's in `mbist/`, the clock controller's in `occ/` and those of its system test in `occ_system/` |
| `dv/models/` | simulation models of the ASAP7 `fakeram7_256x256` and `fakeram7_2048x39` macros, and port declarations of the four ASAP7 clock cells for elaboration |
| `doc/` | interface specifications of the codec (`interface.rst`), the controller (`lbist_interface.rst`), the memory BIST (`mbist_interface.rst`) and the clock controller (`occ_interface.rst`), architecture, verification plan, design review |
| `syn/` | OpenROAD flow configuration, constraints and report scripts for ASAP7 |

## Running

The tools are gcc, Verilator 5.052, Verible, slang, Yosys with `read_slang`,
SymbiYosys with yices and boolector, eqy, Python 3 with `galois`, `numpy` and
`pytest`, and for synthesis, layout and the gate-level runs the OpenROAD flow
scripts in `$FLOW_HOME` and Icarus Verilog. `.ci/run` installs make, gcc,
Python and the Python packages, and fails if one of the HDL tools is missing
from `PATH`, because Debian has no slang and its Yosys lacks `read_slang`.

The test command, which `.ci/run` calls after installing the Python packages,
is the following. `.ci/run` starts `make formal` in the background, runs the
other targets beside it and fails if either part fails.

```
make formal
make lint test elab coverage mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds of `gd_codec`, `gd_lbist`, `gd_mbist` and `gd_occ`, checkers included, and of `gd_chain_mux`, and the Verible format check of every RTL and include file |
| `make test` | the four header compile checks and `dv/run_tests.py`: the codec's model-generated vector tests, directed tests and unit testbenches, the controller's tests (`dv/lbist/run.sh`) and system test (`dv/lbist/system/run.sh`), the memory BIST's tests (`dv/mbist/run.sh`) and analyzer unit test (`dv/unit/mb_bira/run.sh`), the clock controller's tests (`dv/occ/run.sh`) and system test (`dv/occ/system/run.sh`), and the models' self-checks, on the testbenches built with coverage |
| `make elab` | Yosys reads both builds of the four tops and fails on any latch, loop, undriven or multiply driven net. The clock controller is read with its clock wrappers as ASAP7 cell instances |
| `make formal` | exact diagnosis and sequencer proofs of the codec, the ownership proof and X-mask miter of the controller at `M = 4`, the memory BIST's analyzer, column shifter and collar ownership proofs and the ownership proof of its whole top at its reduced build, and the clock controller's gate, slot, progress and cover tasks at `NDOM = 2` |
| `make coverage` | line, branch and cover-point coverage of the `make test` run over the four file lists, 90% required in total and for each list |
| `make mutants` | the 71 one-line faults of `dv/mutants/table.csv`, each against its test |
| `make crosscheck` | galois decodes every single and double failure at `M = 9` and checks the decoder's records (not in CI) |
| `make synth` | synthesis and timing of the full build on ASAP7 at 2.78 ns, and a per-unit count (not in CI). `make synth GD_TOP=gd_lbist`, `make synth GD_TOP=gd_mbist` and `make synth GD_TOP=gd_occ` do the same for the controller, the memory BIST and the clock controller |
| `make pnr` | layout of the runs listed below (not in CI) |
| `make gls` | the `M = 4` netlists of the codec and the controller and the reduced-build netlist of the memory BIST each run a top-level test and leave reset from X (not in CI) |
| `make lbist_long` | the controller's phase of 2^24 patterns, where `PATTERN` wraps (not in CI) |
| `make mbist_seeds` | the memory BIST's suite on ten more seeds at both builds and 200 random cases against the model (not in CI) |

A single test or group runs with `python3 dv/run_tests.py NAME...`, and
`--m 4` selects the reduced build. The controller's tests run alone with
`bash dv/lbist/run.sh [NAME...]`, and `LBIST_BUILDS=4` selects the reduced
build. The memory BIST's run with `bash dv/mbist/run.sh [NAME...]`, and
`MBIST_BUILDS=reduced` selects its reduced build. The clock controller's run
with `bash dv/occ/run.sh [NAME...]`, and `OCC_BUILDS=2` selects its reduced
build.

The codec's full build synthesizes to about 84,000 cells with two macros,
above the 40,000 cells up to which a block is laid out whole, so `make pnr`
lays out the whole block at the reduced size and, at full size, the units
whose logic widens with the chain count. It runs the stock OpenROAD flow on
ASAP7 at 2.78 ns, WC and BC corners, from one config (`syn/config.mk`) and one
SDC (`syn/constraint.sdc`):

- `gd_codec` at `M = 4` (15 chains, one macro), every unit and the macro
  placed and routed together
- `gd_lbist` at `M = 9`, the whole controller with its macro, because it is
  below 40,000 cells
- `gd_mbist` at `NMEM = 4`, `ADDR_W = 11`, the whole block with its four
  macros, because it is below 40,000 cells
- `gd_diag_decoder` at `M = 9`, with its 64 branches and the cube logic
- `gd_dict_store` at `M = 9`, with two macros and the 511-bit read-to-queue
  path
- `gd_index_dec` at `M = 9`, with the decode and take path of the funnel loop
- `gd_shift_seq` at `M = 9`, with the slice queue and the 511-bit scan and mask
  registers
- `gd_bch_compactor` at `M = 9`, with both XOR stages over 511 chains

The other units have the same logic depth at both sizes or only register wider
vectors, so the `M = 4` run represents them. A unit laid out alone takes its
port delays from the clock pin of one of its own flops, because in the codec
its ports are driven and loaded by flops of the same clock tree.
`syn/pnr_report.py` reads every run's reports and fails unless every net is
routed, the router reports no DRC violation and the setup and hold slack is
not negative at either corner.

## Measured results

Every figure below was measured on the RTL of this state, except those of the
runs that were not repeated because the files they cover did not change: the
layouts of the codec's units at `M = 9` (recorded in commit f6496f0),
`make crosscheck` (7682c3b), and the logic BIST controller's synthesis,
gate-level run and `make lbist_long` (a42f7da) and its layout (845cad6).
`make synth` and `make mbist_seeds` ran on commit 7380f90, and the clock
controller's proofs run alone on its parent. `make test`, `make coverage`,
`make formal`, `make mutants` and `.ci/run` ran on commit be939d6, whose RTL
is the same.

| result | figure | measured by |
| --- | --- | --- |
| plain hits at 16 channels, index width 2 to 8 | one slice per clock, every shift clock equal to the model's | `make test` (`hits_w2` to `hits_w8`) |
| slice entry and output clocks in every mode | equal to the model's on every clock of every case | `make test` |
| single and double chain failures at N = 511 | all 511 and 130,305 named exactly | `make test` (`diag_decoder_m9`) |
| the same, against galois's BCH(511, 493) decoder | all 511 and 130,305 decoded by galois to the injected chains and equal to the decoder's records | `make crosscheck` (49 min 52 s on two workers beside the layout runs) |
| three and four failing chains | 10,000 of each, none reported clean | `make test` (`diag_decoder_m9`) |
| chains 7 and 8 failing, `M = 4` | difference α^11, α^5, record of chains 7 and 8 | `make test` (`m4_chains_7_8`, `two_chains_m4`) |
| one failing cycle in eight, drained at the specified rate | no record lost | `make test` (`rate_one_in_eight`, `m4_rate_one_in_eight`) |
| above that rate | records read plus overflow count equal the failing cycles | `make test` (`rate_above`, `queue_and_log_full`) |
| tests | 675 passed, 0 failed: 170 of the codec, 156 of the controller (`dv/lbist/run.sh`), 8 system tests (`dv/lbist/system/run.sh`), 234 of the memory BIST (`dv/mbist/run.sh`) and 2 of its analyzer (`dv/unit/mb_bira/run.sh`), 94 of the clock controller (`dv/occ/run.sh`) and 11 system tests with it (`dv/occ/system/run.sh`) | `make test` |
| RTL lines and branch arms hit, the four tops | 100% of 1,105 lines and 100% of 839 arms, after 12 exclusions with reasons in `dv/coverage_exclusions.txt`, each file list at 100% on its own, and 230 of 230 cover points | `make coverage` |
| mutants | 71 rows: 65 killed (27 of the codec, all 16 of the controller, 14 of the memory BIST and 8 of the clock controller), 6 proved equivalent, none waived | `make mutants` |
| exact diagnosis of one or two chains at `M = 4` | proved, bounded at depth 40 and by induction with fail-log stalls of up to three clocks | `make formal` |
| lint and elaboration | no Verilator or slang warning, every RTL and include file as Verible formats it, no latch, loop, undriven or multiply driven net | `make lint`, `make elab` |
| CI run time in a fresh clone | 31 min 20 s on eight cores with an empty `HOME` and nothing else running, above the half-hour aim: the mutant rows 10 min 25 s, whose copies peaked at 8.4 GB of disk, and the formal tasks beside the other targets from the start, of which the clock controller's gate, slot and stopped-clock proofs ended last, after 13 min 54 s, 18 min 1 s and 30 min 57 s | `.ci/run` |
| cells, full build | 83,730 including two `fakeram7_256x256` macros, of which 15,947 flops | `make synth` (5 min 15 s beside `make synth GD_TOP=gd_mbist` and `make mbist_seeds`) |
| worst setup slack at 2.78 ns, slow corner, before placement | +1,206 ps (port to port), +1,812 ps register to register, +1,761 ps into the funnel, +1,917 ps into the decoder, reset nets not counted because they are buffered only at placement | `make synth` |
| gate-level, `M = 4` netlist | `m4_chains_7_8` passes against the model's vectors on every clock. From X, all ten checked outputs known and idle on the 248 clocks after an 8-clock reset, 16 register reads equal to the reset values | `make gls` |
| layout, `gd_codec` at `M = 4` | 34,594 cells and one macro at 41.2% of 18,109 µm², every net routed, no DRC violation, setup slack +697 ps (WC) and +1,239 ps (BC), hold slack +39 ps (WC) and +10 ps (BC), 26.8 min of flow steps on eight threads with no other layout beside it, peak 12.5 GiB | `make pnr` (`PNR_RUNS=gd_codec:4`) |
| layout, `gd_shift_seq` at `M = 9` | 26,890 cells at 43.5% of 8,642 µm², every net routed, no DRC violation, setup slack +1,265 ps (WC) and +1,530 ps (BC), hold slack +83 ps (WC) and +38 ps (BC), 111.0 min on four threads beside other runs | `make pnr` (`PNR_RUNS=gd_shift_seq:9`) |
| layout, `gd_diag_decoder` at `M = 9` | 7,256 cells at 41.6% of 2,643 µm², every net routed, no DRC violation, setup slack +1,291 ps (WC) and +1,507 ps (BC), hold slack +54 ps (WC) and +24 ps (BC), 96.8 min on two threads beside other runs | `make pnr` (`PNR_RUNS=gd_diag_decoder:9`) |
| layout, `gd_index_dec` at `M = 9` | 6,119 cells at 44.8% of 1,539 µm², every net routed, no DRC violation, setup slack +665 ps (WC) and +1,200 ps (BC), hold slack +88 ps (WC) and +39 ps (BC), 63.3 min on two threads beside other runs | `make pnr` (`PNR_RUNS=gd_index_dec:9`) |
| layout, `gd_bch_compactor` at `M = 9` | 4,641 cells at 46.2% of 1,456 µm², every net routed, no DRC violation, setup slack +1,641 ps (WC) and +1,937 ps (BC), hold slack +73 ps (WC) and +32 ps (BC), 43.9 min on two threads beside other runs | `make pnr` (`PNR_RUNS=gd_bch_compactor:9`) |
| layout, `gd_dict_store` at `M = 9` | 9,965 cells and two macros at 41.2% of 16,400 µm², every net routed, no DRC violation, setup slack +1,499 ps (WC) and +1,834 ps (BC), hold slack +62 ps (WC) and +26 ps (BC), 189.8 min on four threads beside other runs, resumed by `make pnr` after routing | `make pnr` (`PNR_RUNS=gd_dict_store:9`) |

The cells and flops of the full build per unit, from the hierarchical
synthesis of `make synth` (whose total, 85,125 cells, is a little above the
flat run's):

| unit | cells | flops |
| --- | ---: | ---: |
| `u_shift_seq` | 24,658 | 4,980 |
| `u_fail_log` | 18,385 | 3,412 |
| `u_diag_queue` | 10,420 | 1,939 |
| `u_dict_store` | 6,911 | 1,092 |
| `u_diag_decoder` | 6,817 | 1,122 |
| `u_xmask` | 4,993 | 1,587 |
| `u_index_dec` | 4,814 | 646 |
| `u_stream_fe` | 4,079 | 637 |
| `u_bch_compactor` | 3,172 | 414 |
| `u_apb_regs` | 848 | 105 |
| `u_capture_hs`, reset synchronizers, top | 28 | 13 |

The logic BIST controller at `M = 9`:

| result | figure | measured by |
| --- | --- | --- |
| chain inputs of every shift | equal to the model's, bit for bit, in every case | `make test` (`dv/lbist/run.sh`) |
| shift, request and end clocks | equal to the model's on every clock of every case, a pattern taking L · cadence + W + 1 clocks | `make test` (`dv/lbist/run.sh`, `cadence_1` to `cadence_8`) |
| signature at cadence 1 to 8 | one signature | `make test` (`cadence_1` to `cadence_8`) |
| weight densities over 65,536 load shifts | every code within five standard deviations of its probability in the model, and the hardware's chain inputs equal to the model's over a run of as many shifts with all seven codes | `make test` (`model_pytest`, `weight_density`) |
| masked X on a chain and on eight cells | passes on every seed, and the same X unmasked fails | `make test` (`x_*` cases) |
| two failing cells on the closest column pair, same, adjacent and distant unload cycles | the phase fails with the model's signature | `make test` (`lb3_*`) |
| codec case, controller run, codec case on one set of chains | each passes, at `M = 4` and `M = 9` | `make test` (`dv/lbist/system/run.sh`) |
| ownership at the ports, `M = 4` | proved, bounded at depth 60, and every cover point reached | `make formal` (`gd_lbist.sby`) |
| masked tails, `M = 4` | two controllers whose tails differ only where the X-mask hides them give equal ports, results and signatures, proved bounded at depth 58 for one phase, and a compare after a masked difference reached | `make formal` (`gd_lbist_xmask.sby`) |
| cells | 37,067 including one `fakeram7_256x256` macro, of which 5,379 flops | `make synth GD_TOP=gd_lbist` |
| worst setup slack at 2.78 ns, slow corner, before placement | +1,106 ps (port to port), +2,026 ps register to register, +2,124 ps into the chain inputs, +2,096 ps into the compactor and MISR | `make synth GD_TOP=gd_lbist` |
| STATUS state field | equal to the model's on every cycle an APB read can reach, in a run with an abort, without it, with a stuck acknowledge and through a register reset in a capture and in a load, at both sizes | `make test` (`status_walk`, `status_preset`) |
| phase of 2^24 patterns, `PATTERN` wrapping, `M = 4` | passes, 44 min 26 s wall time of which 40 min 27 s simulation, beside layout runs | `make lbist_long` |
| gate-level, `M = 4` netlist | 7,306 cells with one macro. `m4_masks_cadence_3` (weights, a phase mask, masked cells and a failing compare) equal to the model's on every shift, request and end clock and in both signatures. From X, the control outputs known and idle on the 266 clocks after an 8-clock reset, 25 register reads equal to the reset values (2 min 27 s from an empty folder) | `make gls` |
| layout at `M = 9`, whole | 46,009 cells and one macro at 43.4% of 19,818 µm², every net routed, no DRC violation, setup slack +743 ps (WC) and +1,248 ps (BC), hold slack +33 ps (WC) and +14 ps (BC), 145.4 min of flow steps on eight threads with no other layout beside it, peak memory 17.7 GiB | `make pnr` (`PNR_RUNS=gd_lbist:9`) |

Its cells and flops per unit, from the hierarchical synthesis (38,966 cells
in all):

| unit | cells | flops |
| --- | ---: | ---: |
| `u_prpg` | 11,075 | 576 |
| `u_prog` | 10,493 | 2,344 |
| `u_xmask` | 8,398 | 1,037 |
| `u_seq` | 3,423 | 643 |
| `u_regs` | 3,375 | 480 |
| `u_misr` | 2,177 | 286 |
| `u_capture_hs`, reset synchronizers, top | 25 | 13 |

The memory BIST at `NMEM = 4`, `ADDR_W = 11` unless a row names the reduced
build:

| result | figure | measured by |
| --- | --- | --- |
| access at the storage pins | every test operation of every selected memory in the model's cycle with the model's address and data, in each of the 182 cases at its own build (136 reduced, 46 full), and in the testbench's own schedule in the 26 directed tests at both builds | `make test` (`dv/mbist/run.sh`) |
| March C−, one background, one pass, 2,048 words | 10 × 2,048 operations on consecutive clocks inside each element, one idle clock per entry, the run ending at S + 20,493 as the model gives | `make test` (`f_march_c_target`) |
| functional port | read data two clocks after the request, one access per clock, with and without repair, and traffic on unselected memories undisturbed through whole runs | `make test` (`fn_unselected`, `r_traffic_unselected`, `mb5_preset`) |
| redundancy analyzer | 12,012 fail streams per size at one word per clock, outcome and solution equal to the model's and to a second analyzer, repairable exactly when the brute-force search finds a repair | `make test` (`mb_bira_addr5`, `mb_bira_addr11`) |
| analyzer, column shifter and ownership, reduced build | proved unbounded by k-induction, and every cover point reached | `make formal` (`gd_mb_bira.sby`, `gd_mb_ram.sby`, `gd_mb_collar.sby`) |
| ownership at the whole top, reduced build | while `mb_busy[k]` is high, memory k's storage pins carry exactly the test operation of two cycles earlier and no functional write reaches its storage or spare rows, and while it is low they carry exactly the functional request through the live set, with spare rows and read data to match: proved unbounded by k-induction (depth 12) with free APB traffic, requests and resets, and every cover point reached | `make formal` (`gd_mbist.sby`) |
| the same at both builds in simulation | never violated in any test | `make test` (`dv/sva/gd_mbist_chk.sv`) |
| the suite of 234 tests on seeds 2 to 11 at both builds, and 200 random cases on seeds 1,000 to 1,199, 32 at the full build, 126 plain, 36 with a power-on run and 38 with resets that meet | 2,540 passed (2,340 of the suite and the 200 random cases), 0 failed, 19 min 57 s with four simulations at a time (`MBIST_JOBS=4`) beside `make synth` for about 5 min, the testbenches built in the run | `make mbist_seeds` |
| gate-level, reduced build | 19,203 cells of which 1,983 flops, with the two storage arrays left as black boxes. `r_repair_all_spares` (two dead rows and two stuck columns, every spare used) equal to the model's on all 704 storage accesses in cycle, address and data, on the pins every cycle and in 21 register reads. From X, `mb_busy`, `mb_done`, `mb_pass`, `irq`, `pready`, `pslverr`, `fn_rdata` and `prdata` known and idle on the 416 clocks after an 8-clock reset, 97 register reads equal to the reset values, and a write in the first cycle after the reset read back on both memories | `make gls` |
| cells | 37,962 including four `fakeram7_2048x39` macros, of which 4,053 flops | `make synth GD_TOP=gd_mbist` (4 min 41 s beside `make synth` and `make mbist_seeds`) |
| worst setup slack at 2.78 ns, slow corner, before placement | +977 ps (port to port), +1,707 ps register to register (into the analyzers), +2,282 ps from the macros | `make synth GD_TOP=gd_mbist` |
| layout, whole | 46,710 cells and four macros at 41.1% of 45,866 µm², every net routed, no DRC violation, setup slack +641 ps (WC) and +1,175 ps (BC), hold slack +52 ps (WC) and +20 ps (BC), 45.6 min of flow steps on eight threads with no other layout beside it, peak 17.4 GiB | `make pnr` (`PNR_RUNS=gd_mbist:4`) |

Its cells and flops per unit, from the hierarchical synthesis (41,884 cells
and 4,491 flops in all, where the flat run has 4,053 flops), for one memory (the other three are within 3%):

| unit | cells | flops |
| --- | ---: | ---: |
| `g_mem[0].u_bira` | 4,567 | 249 |
| `g_mem[0].u_ram` | 2,840 | 346 |
| `g_mem[0].u_collar` | 1,457 | 343 |
| `g_mem[0].u_repair` | 464 | 70 |
| `u_regs` | 3,000 | 325 |
| `u_seq` | 1,412 | 99 |
| `u_pattern` | 146 | 26 |
| reset synchronizers, top | 12 | 9 |

The clock controller at `NDOM = 4` unless a row names the reduced build:

| result | figure | measured by |
| --- | --- | --- |
| outputs on every cycle and every rising edge of every domain output | equal to the model's in each of the 82 cases at their own build, with domain clocks from 1.0 to 10 ns, faster, slower and near `clk` with drifting phase, stopping and restarting high and low, and in the 6 directed tests typed from the specification at both builds | `make test` (`dv/occ/run.sh`) |
| output clock phases | no high or low phase shorter than the shorter source half period, every edge from one source edge, mission mode equal to the input edge for edge, no scan enable change while a domain output is high or at its edge, outside the specification's allowances, in every case | `make test` (clock monitor of `dv/occ/`) |
| acknowledge latency L, reset settings (every domain at speed, bits 0011, P = Q = 4), every domain at 100 MHz | together 37 to 40 clocks in simulation and at most 45 in silicon, staggered 121 to 133 and at most 153; the return to low of the last burst ends at most 8 clocks after the acknowledge in simulation and 13 in silicon | `make test` (`model_pytest`, `back_to_back_at_100_mhz`) |
| the codec's capture window in those terms | W ≥ L + 7, where L includes the wait for the return to low of the previous capture. The codec's next request comes at least 9 clocks after the acknowledge, so that wait is at most 4 clocks in silicon, and W ≥ 56 together and W ≥ 164 staggered: the reset value W = 64 covers every together capture at 100 MHz. The controller's 4,096-clock limit covers both | `make test` (`occ_system_m4_window_bound`) |
| codec case and controller run through the real clock controller | pass against their models with one, two and four pulses in different domains, slow and at speed, together (cross-domain cells masked) and staggered (checked), with the condition chain stitched into a codec chain, at `M = 4` and `M = 9`, and through a domain clock stopped across the codec's and the clock controller's resets, a domain lost for good in a codec case and a controller reset in a capture | `make test` (`dv/occ/system/run.sh`) |
| RTL lines and branch arms of `rtl/gd_occ.f` | 100% of 134 lines and 99 arms with no exclusion, and the block's 42 cover points all hit | `make coverage` |
| formal, `NDOM = 2`, both clocks free | the two gates of a domain never enabled together and the scan enable unchanged while a gate is enabled, also when a stopped domain clock misses a control reset, and fast pulses only in slots whose condition bit is 1: proved unbounded. Every request acknowledged within its bound while the clocks run and when one domain clock stops for good: bounded at 80 steps of the formal time base. Every cover point reached | `make formal` (`gd_occ.sby`) |
| mutants 62 to 71 | 8 killed by `OCC_BUILDS=2 bash dv/occ/run.sh` (checkers, monitor, player or directed tests), 2 proved equivalent by eqy | `make mutants` |
| cells | 1,760, of which 400 flops and 8 `ICGx1_ASAP7_75t_R` clock gates | `make synth GD_TOP=gd_occ` (1 min 17 s) |
| worst setup slack before placement, slow corner, `clk` at 2.78 ns and each domain clock at 1.0 ns | +1,269 ps on `clk` (port to port), +2,087 ps register to register, +740 ps in each domain's pulse generator, +847 ps into each fast gate enable and +1,979 ps into each slow gate enable | `make synth GD_TOP=gd_occ` |

Its cells and flops per unit, from the hierarchical synthesis:

| unit | cells | flops |
| --- | ---: | ---: |
| `u_seq` | 865 | 195 |
| `u_regs` | 730 | 123 |
| `u_cond` | 103 | 16 |
| `g_dom[d].u_pulse`, each | 42 | 15 |
| `g_dom[d].u_clkout`, each | 7 | 0 |
| reset synchronizers | 6 | 6 |

## Known issues

The codec:

- The codec has no limit on the capture handshake. A failed clock controller
  that never acknowledges holds the sequencer, as the specification gives.
  The capture timeout error is set after the window, the stream backs up,
  and both resets together withdraw the request and recover the codec. The
  controller ends its run after a 4,096-clock limit instead, because in the
  field no tester can reset it.
- The wires between units at `M = 9` are not laid out, and the gate-level
  runs use the synthesized netlist, not the routed one.
- The sequencer progress proof is bounded at depth 22 with L of at most 2, and
  covers the full bound only for entries that reach the head early. The
  inductive diagnosis proof assumes fail-log stalls of at most three clocks in
  a row. The mutant equivalence proofs run at `M = 4` only.
- `make test` checks 1,000 sampled double failures against galois. All
  130,305 are checked by `make crosscheck`, which is not in CI because it
  takes longer than a CI run.
- The second stream reader was written after the model had been read, so
  where the specification is unclear both can share one reading.
- Coverage counts a line or arm as hit if any instance reaches it in either
  build.
- Mutants 15 and 18 change the reset values of the sequencer's `cnt_full_q`
  and the payload unit's `slot_q`. The first stream open and the first
  literal or dictionary write load them before they are read, so no test at
  the ports can see them. They are killed by the checkers' assertions that
  the shift count reads as reset until the first stream opens and the chunk
  count until the first payload load.
- A dictionary write whose command is issued in one of the last two cycles
  before a codec reset may be kept or lost, as the specification allows. The
  current RTL loses both, and `dict_write_reset` and `dict_write_reset_sweep`
  accept either whole word there.
- The capture and overflow sweeps place their resets from the schedule that
  the testbench computes from the stream and the mode by the specification's
  rules, and compare every shift, request and word cycle with it. That
  schedule was checked against the model's on the streams of both sweeps
  once, not in CI. The overflow sweep moves a dropped syndrome over both
  edges of a register reset. For a push more than three cycles after the
  cycle that first samples `presetn` high it checks only that the record and
  the count add up to one, because the specification gives no cycle in which
  the decoder takes its first syndrome after the reset.
- The gate-level vector run uses zero delays, two-state simulation and our own
  models of the two ASAP7 flop cells, because Verilator orders the PDK's flop
  primitives so that a new value passes two flops on one edge. The start from
  X holds `tst_en`, `psel`, `penable` and `occ_capture_ack` low from the first
  clock.
- CI runs the suite on the testbenches built with coverage only. The builds
  without coverage are used by the mutant runs.
- The final `.ci/run` of this state took 31 min 20 s on eight cores with
  nothing else running, above the half-hour aim. The clock controller's
  stopped-clock proof (`occ:stopped`) ended last, after 30 min 57 s. Run side
  by side with nothing else, its three unbounded proofs took 265 s, 1,174 s
  and 1,435 s. Their times vary from run to run: two earlier `.ci/run`s with
  the same RTL, on commits 7380f90 and fed8d2b, took 40 min 57 s and
  46 min 48 s, with `occ:slots` and `occ:gates` ending last. Its time pinned
  to two cores has not been measured.
- When a unit script reaches its time limit in `dv/run_tests.py`, only the
  script is killed. Its running simulations go on to their own limits, and
  the script's results are reported as a time-out without their lines.
- The reset sweeps do not place an error event in t + 1 to t + 3 of either
  reset, a record offered to the fail log around a register reset (the
  specification gives no cycle for the decoder's offer), or a mode write in
  t + 1 with a stream that opens in t + 2.
- No codec test checks `irq` during a register reset or in the first cycle
  after it, and the `irq` assertion of `gd_apb_regs_chk` is off in those
  cycles. On a copy whose interrupt flop in `gd_apb_regs` resets to 1, every
  codec test at `M = 4` passed. The tests at `M = 9` were not run on it.

The logic BIST controller:

- Its ownership proof is bounded at depth 60 at `M = 4`. The X-mask miter is
  bounded at depth 58 and covers one phase of one pattern with L = 2, with
  the chain count, the phase mask and two cell entries free. It has no
  resets, aborts or APB accesses after the start, and no second phase.
- Mutant 38 changes the reset value of the captured capture window, which is
  read only after a start writes it, so no test at the ports can see it. It is
  killed by the sequencer checker's assertion that the run configuration reads
  as reset until the first start. eqy could not prove it equivalent, because
  its partition proofs start from free state.
- `prog_cmd_sweep` places a `PROG_CMD` in every cycle from three before the
  `rst_n` pin falls to four after the controller reset ends. `reset_edges`
  drives the two reset pins at different edges, overlapping in either order
  and apart, during a run and while idle, and `reset_edges_short` keeps them
  low together for only one to three clocks. The request checks run in the
  testbench and in the ownership checker, which is disabled by the
  synchronized handshake reset.
- The phase of 2^24 patterns, where `PATTERN` wraps, is in
  `dv/tests/cases/lbist/long/` and runs only in `make lbist_long`, outside CI,
  because at `M = 4` with L = 1 and W = 16 it is 302 million clocks. It passed
  there once, on the RTL that ships.
- The model's prediction of a run cut short by a controller reset is checked
  against its own full runs in pytest, not against a second model.
- The system test uses the codec testbench's clock-controller model, whose
  acknowledge falls `Lat` clocks after the request, so it runs only answering
  clock controllers and aborts at latency 0.
- `status_walk` reads `STATUS` on every cycle that an APB read can reach.
  The cycle after the start's access phase and the first cycle of a pending
  abort cannot be read, and the sequencer checker's state assertions cover
  them. `status_preset` walks `STATUS` and `PATTERN` through a register reset
  in a capture and in a load, where the four cycles of the reset are read
  as refused.

The memory BIST and repair engine:

- The whole-top proofs, of a memory under test and of a free memory's
  functional path, are made at the reduced build, and the free memory's read
  data is compared at one freely chosen bit. The analyzer proof holds for
  the reduced build's eight rows.
- The testbench replaces the reduced build's storage array (`gd_mb_array`)
  by its own fault-injecting model, so that file is checked only by lint,
  elaboration and the column-shifter and whole-top proofs, and is excluded
  from coverage and from the mutant draw. The gate-level run leaves it a
  black box.
- The model and the testbench share one written set of fault semantics, so
  a reading of a fault type that both took from it is not checked twice.
  The model and the tests were written from the specification without the
  RTL.
- The macros and spare rows are not reset, so the model refuses a case that
  reads a spare word no access has written in the run.
- A functional access dropped in a run's end cycle sets its error bit but does
  not fail the run, as the specification gives, because the result is
  recorded at the end of that cycle.
- `mb_auto` is sampled as a synchronous input. A strap or an output of the
  safety manager on `clk` needs no synchronizer, and any other source must
  be synchronized to `clk`. The power-on flag waits while `mb_auto` is low,
  so a later rise starts the power-on run then, as the specification gives.
- A reset of both domains is any rising edge of `clk` at which both reset
  pins are low, so a functional and a register reset that overlap by one
  cycle clear the live repair sets and, with `mb_auto` high, start a power-on
  run. This is specified and tested (`mb7_meet_*`). Where that is not
  wanted, the two reset sources must be kept apart.
- Some outcomes at the edges of a run are set by the specification to what
  the design does, with the reason in the design review (MB-12 to MB-15):
  a `CTRL` abort of the power-on run clears the power-on flag even when the
  run ends by A + 1, so a reset that then cuts the run does not start it
  again. A functional access dropped in the cycle before a reset of either
  domain is lost from `ERR`. A functional reset in the drain of a run that a
  register reset aborted records nothing and reads not busy from its first
  cycle. An abort in the cycle before the raw pass ends stages the solution
  but never raises `STATUS` bit 7. During a repair run, `MEM_RESULT` bit 3
  of the raw pass still reads in the verify pass's first cycle.
- The model refuses two pulses of one reset pin that overlap or touch,
  because the testbench drives pin levels.
- The analyzer's unit test keeps at least six cycles between the start of an
  analysis and its first fail word, which is the closest the block can bring
  them. A stream with no gap is not tested.
- Mutants 47 and 59 change the reset values of the sequencer's operation
  counters, which every entry cycle loads before an operation reads them, so
  no test at the ports or registers can see them. They are killed by the
  sequencer checker's assertion that the counters read as reset until the
  first start.
- CI runs the suite on one seed. `make mbist_seeds` runs it on ten more and
  200 random cases, outside CI.

The on-chip clock controller:

- It is not released. `make pnr` has not laid it out, so its clock gates,
  the clock tree through them and the hold slack at the fast corner are not
  checked, and no gate-level run has started its netlist from X. Only setup
  before placement was timed, by `make synth GD_TOP=gd_occ`. The resizer may
  give the OR, inverter and AO22 of a clock path another drive strength,
  because they carry no dont-touch.
- Simulation has zero delays and no metastability, so every crossing takes
  its nominal edges. The silicon allowance of one more edge per synchronizer
  is in the latency bounds but is not simulated. The cases keep every domain
  edge 5 ps off the `clk` edges, so an edge of a domain that meets an edge of
  `clk` is not simulated at the block level.
- The clock-cell wrappers are behavioural models in simulation and ASAP7 cell
  instances in synthesis. The instances are checked by `make elab` and
  `make synth` only.
- Verilator 5.052 gives wrong results for `|=>` and for `$past` and `$stable`
  on signals declared inside a generate loop: an assertion on such a signal
  can both fail wrongly and miss a fault. The block's checkers keep such
  previous values in flops of their own. We searched every checker for the
  pattern: the memory BIST's top checker had one assertion and one cover
  point with such a signal in an antecedent, and both now use flops too. The
  others use only module signals there.
- The formal progress proof is bounded at 80 steps of the formal time base,
  which reaches the first capture after the reset, with N = 6, P = Q = 1 and
  every running clock holding a level for at most two steps. The gate, slot
  and stopped-clock proofs are unbounded.
- A change of `test_mode` outside a control reset is reported in `ERR`, but
  the clocks are not protected then, as the specification gives.
- The system test's chain model takes the X-source, stuck-chain and flip
  items of the codec's chain model, not the controller's cell X and cell flip
  items, and its clock-loss option works in the codec model only.
