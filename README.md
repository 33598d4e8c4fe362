# GD scan codec

The GD scan codec is a run-time configurable scan decompressor and compactor
for up to 511 internal scan chains. A prefix-coded stream on up to 16 tester
channels is decoded against a 256-entry slice dictionary and shifted into the
chains. The responses are masked and compacted by the BCH(511, 493) parity
matrix into 18 bits per shift cycle. In diagnosis mode every output word is
compared on chip, and a parallel step-by-step BCH decoder names up to two
failing chains per cycle and logs them for APB readout.

The RTL is Verilog-2005 with one parameter, `M`: the full build is `M = 9`
(511 chains, 18 output bits), the reduced build `M = 4` (15 chains, 8 output
bits). Both are built from the same files.

```
 tst_in[15:0] ─► gd_stream_fe ─► gd_index_dec ─► gd_dict_store ─► gd_shift_seq ─► scan_in
 tst_ready        64-bit funnel   one codeword     SRAM, one         slice queue    chain_shift_en
                                  per clock        access/clock      capture ◄─► gd_capture_hs ◄─► occ_capture_req/ack
                                                                        │ unload tags
 scan_out ────────────────────────────────────────────────────────► gd_xmask ─► gd_bch_compactor ─► tst_out[2M-1:0]
                                                                                    │ syndromes
 APB4 ◄─► gd_apb_regs ◄── gd_fail_log (64) ◄── gd_diag_decoder ◄── gd_diag_queue (32)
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
  command sequence, so the codec never hangs
- two reset domains (codec and registers) with synchronized assertion and
  release

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | the RTL, `gd_codec.f` (file list), `include/gd_params.vh`, the register header `gd_codec_regs.h`, lint waivers |
| `dv/model/` | Python transaction-level model, vector generator and a second, independent reader of the stream |
| `dv/tb/` | module-based SystemVerilog testbench |
| `dv/sva/` | bound checkers, one per unit |
| `dv/unit/` | unit testbenches of the front end with the index decoder, and of the diagnosis decoder, with the galois cross-check |
| `dv/formal/` | SymbiYosys proofs at `M = 4` |
| `dv/mutants/` | the mutant table and its scripts |
| `dv/gls/` | gate-level runs of the `M = 4` netlist |
| `dv/tests/cases/` | test cases (model inputs) |
| `dv/models/` | simulation model of the ASAP7 `fakeram7_256x256` macro |
| `doc/` | interface specification, architecture, verification plan, design review |
| `syn/` | OpenROAD flow configuration, constraints and report scripts for ASAP7 |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
eqy, Python 3 with `galois`, `numpy` and `pytest`, and for synthesis, layout
and the gate-level runs the OpenROAD flow scripts in `$FLOW_HOME` and Icarus
Verilog. The test command, which `.ci/run` calls after installing the Python
packages, is the following. `.ci/run` starts `make formal` in the background,
runs the other targets beside it and fails if either part fails.

```
make formal
make lint test elab coverage mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, checkers included |
| `make test` | the header compile check and `dv/run_tests.py`: model-generated vector tests, directed tests, unit testbenches, model self-checks, on the testbenches built with coverage |
| `make elab` | Yosys reads both builds and fails on any latch, loop, undriven or multiply driven net |
| `make formal` | exact diagnosis and sequencer proofs at `M = 4` |
| `make coverage` | line, branch and cover-point coverage of the `make test` run, 90% required |
| `make mutants` | the 30 one-line faults of `dv/mutants/table.csv`, each against its test |
| `make crosscheck` | galois decodes every single and double failure at `M = 9` and checks the decoder's records (not in CI) |
| `make synth` | synthesis and timing of the full build on ASAP7 at 2.78 ns, and a per-unit count (not in CI) |
| `make pnr` | layout of the runs listed below (not in CI) |
| `make gls` | the `M = 4` netlist runs a vector case and leaves reset from X (not in CI) |

A single test or group runs with `python3 dv/run_tests.py NAME...`, and
`--m 4` selects the reduced build.

The full build synthesizes to about 84,000 cells with two macros and does
not route within 24 GiB, so `make pnr` lays out the whole block at the reduced
size and, at full size, the units whose logic widens with the chain count. It
runs the stock OpenROAD flow on ASAP7 at 2.78 ns, WC and BC corners, from one
config (`syn/config.mk`) and one SDC (`syn/constraint.sdc`):

- `gd_codec` at `M = 4` (15 chains, one macro), every unit and the macro
  placed and routed together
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

| result | figure | measured by |
| --- | --- | --- |
| plain hits at 16 channels, index width 2 to 8 | one slice per clock, every shift clock equal to the model's | `make test` (`hits_w2` to `hits_w8`) |
| slice entry and output clocks in every mode | equal to the model's on every clock of every case | `make test` |
| single and double chain failures at N = 511 | all 511 and 130,305 named exactly | `make test` (`diag_decoder_m9`) |
| the same, against galois's BCH(511, 493) decoder | all 511 and 130,305 decoded by galois to the injected chains and equal to the decoder's records | `make crosscheck` (7 min 41 s on two cores) |
| three and four failing chains | 10,000 of each, none reported clean | `make test` (`diag_decoder_m9`) |
| chains 7 and 8 failing, `M = 4` | difference α^11, α^5, record of chains 7 and 8 | `make test` (`m4_chains_7_8`, `two_chains_m4`) |
| one failing cycle in eight, drained at the specified rate | no record lost | `make test` (`rate_one_in_eight`, `m4_rate_one_in_eight`) |
| above that rate | records read plus overflow count equal the failing cycles | `make test` (`rate_above`, `queue_and_log_full`) |
| tests | 126 passed, 0 failed | `make test` |
| RTL lines and branch arms hit | 100% of 444 lines and 328 arms, after 5 exclusions with reasons in `dv/coverage_exclusions.txt`; 48 of 48 cover points | `make coverage` |
| mutants | 24 killed, 4 proved equivalent, 2 waived with reasons | `make mutants` |
| exact diagnosis of one or two chains at `M = 4` | proved, bounded at depth 40 and by induction with fail-log stalls of up to three clocks | `make formal` |
| CI run time in a fresh clone | 30 min 38 s pinned to two cores, 16 min 32 s on eight cores with a layout run on four of them | `.ci/run` |
| cells, full build | 84,048 including two `fakeram7_256x256` macros, of which 15,947 flops (84,707 and 15,948 before the read-hold flops were removed and the active-chain decode was shared) | `make synth` |
| worst setup slack at 2.78 ns, slow corner, before placement | +1,127 ps (port to port), +1,767 ps register to register and into the funnel, +1,834 ps into the decoder | `make synth` |
| gate-level, `M = 4` netlist | `m4_chains_7_8` equal to RTL on every clock; from X, all ten checked outputs known and idle on the 248 clocks after an 8-clock reset, 16 register reads equal to the reset values | `make gls` |
| layout, `gd_codec` at `M = 4` | 34,525 cells and one macro at 41.2% of 18,109 µm², every net routed, no DRC violation, setup slack +777 ps (WC) and +1,309 ps (BC), hold slack +58 ps (WC) and +23 ps (BC) | `make pnr` run |
| layout, `gd_diag_decoder` at `M = 9` | 7,256 cells, every net routed, no DRC violation, setup slack +1,291 ps (WC) and +1,507 ps (BC), hold slack +20 ps (WC) and +24 ps (BC) | `make pnr` run |
| layout, `gd_index_dec` at `M = 9` | 6,120 cells, every net routed, no DRC violation, setup slack +662 ps (WC) and +1,197 ps (BC), hold slack +21 ps (WC) and +39 ps (BC) | `make pnr` run |
| layout, `gd_bch_compactor` at `M = 9` | 4,694 cells, every net routed, no DRC violation, setup slack +1,758 ps (WC) and +1,995 ps (BC), hold slack +16 ps (WC) and +32 ps (BC) | `make pnr` run |
| layout, `gd_dict_store` at `M = 9` | 9,965 cells and two macros at 41.2% of 16,400 µm², every net routed, no DRC violation, setup slack +1,499 ps (WC) and +1,834 ps (BC), hold slack +62 ps (WC) and +26 ps (BC) | `make pnr` run |

The cells and flops of the full build per unit, from the hierarchical
synthesis of `make synth` (whose total, 85,186 cells, is a little above the
flat run's):

| unit | cells | flops |
| --- | ---: | ---: |
| `u_shift_seq` | 24,658 | 4,980 |
| `u_fail_log` | 18,371 | 3,412 |
| `u_diag_queue` | 10,420 | 1,939 |
| `u_dict_store` | 6,911 | 1,092 |
| `u_diag_decoder` | 6,817 | 1,122 |
| `u_xmask` | 4,993 | 1,587 |
| `u_index_dec` | 4,814 | 646 |
| `u_stream_fe` | 4,166 | 637 |
| `u_bch_compactor` | 3,172 | 414 |
| `u_apb_regs` | 836 | 105 |
| `u_capture_hs`, reset synchronizers, top | 28 | 13 |

## Known issues

- `make pnr` has not been run as one target. Each run was made by hand with
  its config and SDC, and `syn/pnr_report.py` read the results. The target
  ran end to end for `gd_bch_compactor` only. The `gd_dict_store` run passed
  on its second attempt, after unit runs took their port delays from an
  internal clock pin. The first stopped in clock tree synthesis with 1,605
  hold endpoints failing against the ideal port clock. The `gd_diag_decoder`,
  `gd_index_dec` and `gd_bch_compactor` runs were made before unit runs took
  their port delays from an internal clock pin, so their hold slack is against
  the ideal clock at the ports, which is the stricter check.
- `gd_shift_seq` at `M = 9` has no finished layout. Detailed routing takes
  about 40 minutes a pass on four threads, and the run was stopped twice in
  it to free the host for the other runs. Its best figures, after clock tree
  synthesis, are +1,176 ps setup and +0.004 ps hold slack at WC, and global
  routing had no overflow.
- The wires between units at `M = 9` are not laid out, and the gate-level
  runs use the synthesized netlist, not the routed one.
- Because the layout is not complete, this state is not released as 1.0.
- The sequencer progress proof is bounded at depth 22 with L of at most 2, and
  covers the full bound only for entries that reach the head early. The
  inductive diagnosis proof assumes fail-log stalls of at most three clocks in
  a row. The mutant equivalence proofs run at `M = 4` only.
- `make test` checks 1,000 sampled double failures against galois. All
  130,305 are checked by `make crosscheck`, which is not in CI because galois
  takes about 10 ms a word.
- The second stream reader was written after the model had been read, so
  where the specification is unclear both can share one reading.
- Coverage counts a line or arm as hit if any instance reaches it in either
  build.
- Mutants 15 and 18 are waived, because their reset values are never read for
  reasons that span several units, which a module-level proof cannot show.
- No test checks that a dictionary write in flight may be lost at a codec
  reset, that overflow events are not recorded while the registers are in
  reset, that entries needing no shift still pop while a handshake left over
  from a codec reset runs, or that the handshake is reset only by both resets
  together.
- The specification does not say whether a `LOG_HEAD0` read before a register
  reset arms a `LOG_HEAD1` pop after it, what a stream that opens while the
  registers are in reset captures, or whether a capture that begins in the
  last cycle before a codec reset raises `occ_capture_req`.
- The gate-level vector run uses zero delays, two-state simulation and our own
  models of the two ASAP7 flop cells, because Verilator orders the PDK's flop
  primitives so that a new value passes two flops on one edge. The start from
  X holds `tst_en`, `psel`, `penable` and `occ_capture_ack` low from the first
  clock.
- CI runs the suite on the testbenches built with coverage only. The builds
  without coverage are used by the mutant runs.
