GD logic BIST controller interface specification
================================================

The logic BIST controller, ``gd_lbist``, tests the same up to 2^M − 1 scan
chains that the codec drives, without a tester. A 64-bit PRPG feeds a phase
shifter, each chain input is weighted by a per-chain code, and the chains are
loaded, captured through the on-chip clock controller and unloaded. The chain
tails are masked, compacted from 2^M − 1 to 64 bits and folded into a 64-bit
MISR, which is compared with a golden signature at the end of each phase. A
program of phase records in one SRAM macro runs a whole test from one start
command. The results live in the register reset domain, so they survive the
functional reset that follows a test.

``gd_chain_mux`` gives the chains to the codec or to the controller. The codec
is unchanged and keeps its own specification.

This document is the reference for the testbench and the Python model. The
clock of every shift, capture request and compare, and every chain input bit
and signature, follows from the rules below, the program and the registers.
Cycles are numbered as in the codec specification: a register written at the
end of cycle t shows its new value in cycle t + 1.

Builds
------

.. list-table::
   :header-rows: 1

   * - quantity
     - full build
     - reduced build
   * - parameter ``M``
     - 9
     - 4
   * - chains ``NCH`` = 2^M − 1
     - 511
     - 15
   * - legal active chain count ``N``
     - 32 to 511
     - 1 to 15
   * - PRPG, MISR, golden signature
     - 64 bits
     - 64 bits
   * - program memory
     - 256 words of 256 bits (one ``fakeram7_256x256``)
     - the same

The record format, the polynomial, the phase shifter taps and the compactor
columns are the same in both builds. The reduced build uses the entries of
chains 0 to 14.

Ports of gd_lbist
-----------------

Every port is synchronous to the rising edge of ``clk``. Outputs leave flops,
except ``lb_req_sel``, which is an OR of flops, and ``pready``, ``prdata`` and
``pslverr``, which are decoded from flops and the APB request in the same
cycle.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - controller, shift and APB clock, 360 MHz nominal
   * - ``rst_n``
     - in
     - 1
     - controller reset, active low
   * - ``presetn``
     - in
     - 1
     - register reset, active low
   * - ``lb_scan_in``
     - out
     - 2^M − 1
     - chain heads, bit j to chain j, meaningful while ``lb_shift_en`` is high
   * - ``lb_shift_en``
     - out
     - 1
     - the chains shift at the end of this clock
   * - ``lb_scan_out``
     - in
     - 2^M − 1
     - chain tails, bit j from chain j
   * - ``lb_capture_req``
     - out
     - 1
     - capture request to the clock controller
   * - ``lb_capture_ack``
     - in
     - 1
     - capture acknowledge, may come from another clock, synchronized inside
   * - ``lb_chain_sel``
     - out
     - 1
     - the controller owns the chain inputs and the shift enable
   * - ``lb_req_sel``
     - out
     - 1
     - the controller owns the capture request
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 12, 1, 1, 1, 32, 4, 3
     - APB4 request, ``pprot`` is ignored
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - 1, 32, 1
     - APB4 response, ``pready`` is always high
   * - ``irq``
     - out
     - 1
     - level interrupt

Ports of gd_chain_mux
---------------------

The mux is combinational. Its only parameter is ``M``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``lb_chain_sel``, ``lb_req_sel``
     - in
     - 1, 1
     - selects from ``gd_lbist``
   * - ``codec_scan_in``, ``codec_shift_en``, ``codec_capture_req``
     - in
     - 2^M − 1, 1, 1
     - chain inputs, shift enable and capture request of the codec
   * - ``lb_scan_in``, ``lb_shift_en``, ``lb_capture_req``
     - in
     - 2^M − 1, 1, 1
     - the same of the controller
   * - ``chain_scan_in``, ``chain_shift_en``
     - out
     - 2^M − 1, 1
     - to the chains: the controller's while ``lb_chain_sel`` is high, else
       the codec's
   * - ``occ_capture_req``
     - out
     - 1
     - to the clock controller: the controller's while ``lb_req_sel`` is high,
       else the codec's
   * - ``chain_scan_out``
     - in
     - 2^M − 1
     - chain tails
   * - ``codec_scan_out``, ``lb_scan_out``
     - out
     - 2^M − 1, 2^M − 1
     - both equal ``chain_scan_out``
   * - ``occ_capture_ack``
     - in
     - 1
     - acknowledge of the clock controller
   * - ``codec_capture_ack``, ``lb_capture_ack``
     - out
     - 1, 1
     - both equal ``occ_capture_ack``

``lb_chain_sel`` is high from the cycle after a start is accepted until the
run has ended, which includes its last shift and its last handshake.
``lb_req_sel`` is high while ``lb_chain_sel`` is high, the controller's
request is high or its release is pending, so it falls in the cycle after the
handshake completes. A raised request is therefore never withdrawn from the
clock controller by a change of owner. ``STATUS`` shows ``lb_req_sel``, and
software must see it low before the codec uses the clock controller again, for
example after a run that ended at the limit.

Software must not start a test while the tester runs a codec stream or the
codec's capture handshake is open. While ``lb_chain_sel`` is high the codec's
shift enable must be low, and while ``lb_req_sel`` is high the codec's capture
request must be low.

Program
-------

The program memory holds 256 words of 256 bits and is never reset. A run
reads phase records in order from the start address. Each record is a header
word followed by the optional words that its flags ask for, in this order:
weights, mask, cells. A phase without a flag keeps the previous phase's
weights, mask or cells. The first phase of a run starts from weight code 0 on
every chain, no chain masked and no cell entry valid.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - header
     - [63:0]
     - seed, must not be zero
   * - header
     - [127:64]
     - golden signature
   * - header
     - [151:128]
     - pattern count − 1
   * - header
     - [152], [153], [154], [155]
     - new weights, new mask, new cells, last phase
   * - header
     - [255:156]
     - ignored
   * - weights (6 words)
     - word i bit b is bit 256i + b of a 1,536-bit vector
     - the 3-bit weight code of chain j at bits 3j + 2 to 3j, bits 1,533 and up
       ignored
   * - mask (2 words)
     - word i bit b is bit 256i + b of a 512-bit vector
     - bit j set masks chain j for the whole phase, bit 511 ignored
   * - cells (1 word)
     - entry e at bits [23e + 22 : 23e], e from 0 to 7, bits 184 and up ignored
     - [23e + 22] valid, [23e + 21 : 23e + 13] chain, [23e + 12 : 23e] unload
       cycle

A record therefore takes 1 to 10 words.

PRPG and chain inputs
---------------------

PRPG
~~~~

The PRPG is a 64-bit register ``s``. Bit i is the coefficient of x^i, and a
step multiplies by x modulo the primitive polynomial x^64 + x^4 + x^3 + x + 1:

``s' = {s[62:0], 1'b0} ^ (s[63] ? 64'h1b : 64'h0)``

It is loaded with the phase's seed before the phase's first shift and steps
once after every load shift. It holds during a flush.

Phase shifter
~~~~~~~~~~~~~

Chain j has four outputs p0 to p3. Output i is the XOR of the three PRPG bits
``s[T(j, i, 0)]``, ``s[T(j, i, 1)]`` and ``s[T(j, i, 2)]``, where T(j, i, t) is
the 6-bit field at bits [72j + 18i + 6t +: 6] of ``LB_PS_TAPS`` in
``rtl/include/gd_lb_tables.vh``. The table is generated by
``rtl/include/gd_lb_tables.py``, which checks that the four outputs of each
chain are linearly independent and that no two of the 2,044 outputs are fewer
than 8,192 shifts apart in the PRPG sequence.

Weights
~~~~~~~

.. list-table::
   :header-rows: 1

   * - code
     - chain input
     - probability of 1
   * - 0, 7
     - p0
     - 1/2
   * - 1
     - p0 & p1
     - 1/4
   * - 2
     - p0 | p1
     - 3/4
   * - 3
     - p0 & p1 & p2
     - 1/8
   * - 4
     - p0 | p1 | p2
     - 7/8
   * - 5
     - p0 & p1 & p2 & p3
     - 1/16
   * - 6
     - p0 | p1 | p2 | p3
     - 15/16

A load shift decided in cycle s drives, in cycle s + 1, ``lb_scan_in[j]`` =
the weighted bit of chain j computed from the PRPG value of cycle s, for
j < N, and 0 for j ≥ N. A flush shift drives 0 on every chain. Shift k of a
phase's loads (k counts every load shift of the phase from 0) therefore uses
the PRPG value seed · x^k.

Masks, compactor and MISR
-------------------------

The unload shift decided in cycle s samples ``lb_scan_out`` in cycle s + 1,
while ``lb_shift_en`` is high and before the chains shift. The k-th unload
shift of an unload (k from 0 to L − 1) has unload cycle k. Chain j's bit is
masked if j ≥ N, if the phase mask has bit j set, or if a valid cell entry of
the phase has chain j and unload cycle k. A masked bit counts as 0.

The compactor word of the shift is the XOR, over the unmasked chains j whose
bit is 1, of column j. Column j has the three bits whose numbers are the
fields at bits [18j + 6t +: 6] of ``LB_COL_TAPS``, t from 0 to 2. The columns
are distinct, and the generator rejects every pair of columns a and b for which
b = a · x^d modulo the polynomial for some d from 1 to 8,192, so two failing
cells of one unload never cancel in the MISR.

The MISR is a 64-bit register with the PRPG's polynomial. It is 0 when a phase
begins and steps once for every unload shift, in order:

``sig' = {sig[62:0], 1'b0} ^ (sig[63] ? 64'h1b : 64'h0) ^ word``

The word of the unload shift decided in cycle s enters the MISR at the end of
cycle s + 3. Loads that unload nothing (the first load of each phase) produce
no word, so the signature depends only on the program, the configuration and
the chain tails, never on the cadence, the capture window or the clock
controller's latency.

Schedule
--------

Configuration
~~~~~~~~~~~~~

A run uses the values of ``CFG0`` and ``CFG1`` at the moment its start is
accepted: N active chains, chain length L, cadence (one shift at most every
``cadence`` clocks, 1 to 8), capture window W (16 to 1,023 clocks) and the
start address. Configuration writes are refused while a run is active.

Shift rule
~~~~~~~~~~

``since`` counts the cycles since the last shift decision. It is 1 in the
cycle after a shift decision, saturates at 8, and is 8 after a reset and from
the cycle after a start is accepted. A shift
or the beginning of a capture may be decided in a cycle only if ``since`` ≥
cadence. A shift decided in cycle s drives ``lb_scan_in`` and ``lb_shift_en``
in cycle s + 1, so the shifts of one load follow each other at exactly
``cadence`` clocks.

Capture handshake
~~~~~~~~~~~~~~~~~

The handshake is the codec's. ``ack_sync`` in cycle t is ``lb_capture_ack``
of cycle t − 2 (two flops). A capture that begins in cycle a raises
``lb_capture_req`` in cycle a + 1. In a cycle in which the request is high and
``ack_sync`` is high, the request drops at the end of the cycle and a release
is pending from the next cycle. The handshake completes in the first cycle in
which a release is pending and ``ack_sync`` is low, and the release ends with
that cycle. The handshake is busy while the request is high, a release is
pending or ``ack_sync`` is high, and idle otherwise. A capture begins only in
a cycle in which the handshake is idle. The clock controller must hold the
acknowledge until the request falls.

Start
~~~~~

A start is accepted in the access phase of its ``CTRL`` write, cycle t0. The
run is active, and ``lb_chain_sel`` high, from cycle t0 + 1. The first header
read is made in the first cycle h ≥ t0 + 1 in which the handshake is idle.

Phase
~~~~~

A phase of P patterns, where P is the value of header bits [151:128] plus 1,
runs these steps:

1. the fetch of its record
2. load 0: L load shifts, not compacted
3. capture 0
4. for p from 1 to P − 1: L shifts that unload pattern p − 1 and load pattern
   p, then capture p
5. the flush: L shifts that unload pattern P − 1 with 0 on every chain input
6. the drain and the compare

Fetch. The header is read in cycle f, which is h for the first phase and the
compare cycle of the previous phase otherwise. The header's address is the
start address for the first phase, and the address after the previous
record's last word otherwise. Its data is seen in cycle f + 1. The k optional
words that its flags ask for (k from 0 to 9) are read in cycles f + 1 to f + k
and seen in cycles f + 2 to f + k + 1. The first load shift may be decided
from cycle f + k + 2, under the shift rule. The fetch therefore takes k + 1
clocks, at most 10.

Shifts. A load takes L shifts, each decided in the first cycle allowed by the
shift rule. After the L-th shift of a load, decided in cycle s, the capture
point is cycle q = s + cadence. The capture begins in the first cycle a ≥ q
in which the handshake is idle, normally q itself. The first shift after the
capture is decided in cycle a + W + 1 if the handshake has completed by cycle
a + W. Otherwise the capture timeout error is set in cycle a + W + 1, and the
first shift is decided in the cycle after the handshake completes.

With the clock controller answering within the window, a pattern takes
exactly L · cadence + W + 1 clocks from its first shift decision to the next
pattern's first shift decision. At cadence 1 the chains shift on every clock
of a load.

Flush and compare. The flush takes L shifts, decided like the shifts of a load
after the last capture (from cycle a + W + 1, or from the cycle after a late
handshake completes). The last flush shift is decided in cycle s_f. Its word
enters the MISR at the end of cycle s_f + 3, and the compare is made in cycle
c = s_f + 4. The compare counts the phase as run. If the signature differs
from the golden signature it counts a failing phase and, for the first
failing phase of the run, keeps its number and signature. The last signature
is kept for every phase. If the phase has the last-phase flag, or stop on fail
is set in ``CTRL`` in cycle c and the signature differs, the run ends in cycle
c. Otherwise the next
header is read in cycle c. A header that is not read, because the run ends,
raises no program error.

Clock-controller limit
~~~~~~~~~~~~~~~~~~~~~~

A limit counter starts at every capture point q, and at t0 + 1 for the wait
of the start. If the capture's handshake has not completed (or, for the start,
the handshake has not been idle) in any cycle from q to q + 4,095, the run ends
in cycle q + 4,096 with the clock-controller error. A request already raised
stays high until the clock controller completes the handshake, and
``lb_req_sel`` keeps it with the controller until then.

Abort
~~~~~

An abort is pending from the cycle after the access phase of a ``CTRL`` write
with the abort bit, and from the first cycle in which the register domain is
in reset (see Resets), until the run ends. In a cycle in which an abort is
pending:

- while a capture is in progress, from the cycle after it begins until its
  handshake completes, nothing ends, and the run ends in the cycle in which
  the handshake completes, or at the limit
- otherwise the run ends in that cycle, and nothing is shifted, begun or
  read in it

A compare made in the cycle in which the run ends is still counted. The chains
are not flushed.

End of run
~~~~~~~~~~

The run ends in one cycle e. ``lb_chain_sel`` is low from cycle e + 1, and
the result registers take their final values at the end of cycle e. The run
passes if it ended at the compare of its last phase, every compare of the run
was equal, and no run error flag is set at the end of cycle e.

Errors
------

Each error sets its bit in ``ERR`` and the same run error flag in ``RESULT``
at the end of the cycle named here, so a read reads it as set from the next
cycle. A run that ends for several reasons in one cycle sets every flag that
applies. An abort pending in a cycle means that nothing is read in it, so a
zero seed or a read of word 256 in that cycle is not seen.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
     - bit
   * - a header with a zero seed
     - the run ends in the cycle the header is seen (f + 1), before the phase
       runs
     - program
   * - a read of word 256 (a record, or the next header, past word 255)
     - the read is not made, the run ends in its cycle
     - program
   * - a handshake not complete within W clocks of the capture's beginning
     - the run waits for it, the bit is set in cycle a + W + 1
     - capture timeout
   * - the limit reached
     - the run ends in cycle q + 4,096
     - clock controller
   * - an abort by ``CTRL``
     - the run ends as described under Abort
     - aborted

A cell entry whose chain is at or above N or whose unload cycle is at or above
L never matches, and is not an error.

Registers
---------

Addresses are byte addresses. ``paddr[1:0]`` are ignored. Bits not listed
read 0. An access to an address not listed completes with PSLVERR, a read
returning 0. Writes to read-only registers are ignored without error.
``pstrb`` selects the byte lanes written. ``pready`` is always high, so every
transfer takes two clocks.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - [7:0] version (0x10), [11:8] M, [24:16] NCH
   * - 0x004
     - ``CTRL``
     - RW
     - [0] start (reads 0), [1] abort (reads 0), [2] stop on fail (0), [8]
       done interrupt enable (0), [12:9] error interrupt enables in ``ERR``
       bit order (0)
   * - 0x008
     - ``CFG0``
     - RW
     - [8:0] N (NCH), [29:16] L − 1 (0)
   * - 0x00C
     - ``CFG1``
     - RW
     - [2:0] cadence − 1 (0), [15:8] start address (0), [25:16] capture window
       W (64)
   * - 0x010
     - ``STATUS``
     - RO
     - [0] busy, [3:1] state (0 idle, 1 start wait, 2 fetch, 3 shift, 4
       capture, 5 flush, 6 drain and compare, 7 ending after an abort), [15:8]
       phase number, [16] ``lb_req_sel``
   * - 0x014
     - ``PATTERN``
     - RO
     - [23:0] captures begun in the current phase, modulo 2^24
   * - 0x018
     - ``ERR``
     - W1C
     - [0] program, [1] capture timeout, [2] clock controller, [3] aborted
       (all 0)
   * - 0x01C
     - ``RESULT``
     - RO
     - [0] started, [1] done, [2] pass, [7:4] run error flags in ``ERR`` bit
       order, [24:16] phases run (all 0)
   * - 0x020
     - ``FAILS``
     - RO
     - [8:0] failing phases, [23:16] first failing phase (all 0)
   * - 0x024, 0x028
     - ``FIRST_SIG0``, ``FIRST_SIG1``
     - RO
     - signature of the first failing phase, bits [31:0] and [63:32] (0)
   * - 0x02C, 0x030
     - ``LAST_SIG0``, ``LAST_SIG1``
     - RO
     - signature of the latest compare, bits [31:0] and [63:32] (0)
   * - 0x034
     - ``IRQ_STATUS``
     - RO
     - [0] done with its enable set, [4:1] ``ERR`` bits whose enable is set
   * - 0x040
     - ``PROG_ADDR``
     - RW
     - [7:0] program address (0)
   * - 0x044
     - ``PROG_CMD``
     - WO, reads 0
     - [0] write, [1] read, [2] increment the address
   * - 0x060 to 0x07C
     - ``PROG_DATA0`` to ``PROG_DATA7``
     - RW
     - bits [32i + 31 : 32i] of the staged word (0)

A read of ``STATUS`` or ``PATTERN`` returns the values of its access phase.
A read whose access phase is cycle t sees every change made up to the end of
cycle t − 1, and bit 16 is ``lb_req_sel`` in cycle t. Busy is high while a run
is active, from cycle t0 + 1 to its end cycle e. The state field reads 0
exactly when busy is low. During a run it takes each value below from the
cycle given and keeps it until the next row applies.

.. list-table::
   :header-rows: 1

   * - state
     - from cycle
   * - 1 start wait
     - t0 + 1
   * - 2 fetch
     - f + 1, after every header read
   * - 3 shift
     - f + k + 2, and after every capture but the phase's last, the first
       cycle in which the next shift may be decided (a + W + 1, or the cycle
       after a late handshake completes)
   * - 4 capture
     - s + 1, where s is the cycle in which the last shift of a load is
       decided
   * - 5 flush
     - the first cycle in which a shift may be decided after the phase's last
       capture
   * - 6 drain and compare
     - s_f + 1, up to and including the compare cycle c
   * - 7 ending after an abort
     - from a + 1 until the capture state ends, every cycle in which an abort
       is pending
   * - 0 idle
     - e + 1

The capture state therefore holds while the last shifts of the load are still
driven, while the handshake is awaited, and through the whole window, and
after a timeout it holds up to the cycle in which the handshake completes. The
beginning of a capture, the request and an error that does not end the run
change nothing. In its end cycle a run still reads the state of that cycle,
for example 6 in a compare that ends the run or 3 when an abort ends a load.

The phase number is the number of the phase in the run, from 0, and advances
at the end of each compare that does not end the run. ``PATTERN`` returns to 0
at the end of the cycle in which a phase's header is read, and advances at the
end of the cycle in which a capture begins. Both return to 0 at the end of
cycle t0 and keep their values after a run ends. Phases run, failing phases,
the first failing phase and both signatures are updated at the end of each
compare cycle, so software can watch them and a run cut by a controller reset
keeps what its compares recorded.

A field acts only if its byte lane is strobed. The start and abort bits are in
byte lane 0, and a ``CTRL`` write without ``pstrb[0]`` neither starts nor
aborts.

Control
~~~~~~~

- A start is accepted when a ``CTRL`` write with bit 0 set and bit 1 clear
  finds no run active and the controller out of reset. Accepting a start sets
  started and, at the end of the same cycle, clears done, pass, the run error
  flags, phases run, failing phases, the first failing phase, and both
  signatures. Only the end of a run sets done. Started is cleared only by
  ``presetn``. ``ERR`` is cleared only by software and ``presetn``.
- A start accepted in the last cycle before a controller reset leaves the
  results started and not done, and ``lb_chain_sel`` stays low.
- A run that a register reset aborted records nothing more. A ``CTRL`` abort
  written while it still completes is accepted and changes nothing.
- A ``CTRL`` write with bits 0 and 1 both set, with bit 0 set while a run is
  active, or with bit 0 or 1 set while the controller is in reset, is refused
  with PSLVERR and changes nothing. An abort while no run is active is
  ignored, and the other fields of that write are written.
- ``CFG0`` and ``CFG1`` writes while a run is active, and writes that would
  leave N outside the build's legal range, L above 8,192 or W below 16, are
  refused with PSLVERR and change nothing.
- ``STATUS`` and ``PATTERN`` reads while the controller is in reset complete
  with PSLVERR and read 0.

Program access
~~~~~~~~~~~~~~

Software writes a word by writing the eight ``PROG_DATA`` registers and then
``PROG_CMD`` with bit 0, which writes the staged word at ``PROG_ADDR``. A
``PROG_CMD`` write with bit 1 reads the word at ``PROG_ADDR`` into the eight
``PROG_DATA`` registers, and a read of them in any later transfer returns it.
The macro is accessed in the access cycle t of the ``PROG_CMD`` write, and a
read loads the staging registers at the end of cycle t + 1, before any later
transfer, so a ``PROG_DATA`` write in the next transfer replaces the word read.
A ``PROG_CMD`` accepted in the last cycle before a controller reset completes
normally.
With bit 2 set, ``PROG_ADDR`` increments by one (255 wraps to 0) after the
access. A ``PROG_CMD`` write with neither bit 0 nor bit 1 has no effect.

Any access to ``PROG_ADDR``, ``PROG_CMD`` or ``PROG_DATA`` while a run is
active, a ``PROG_CMD`` write while the controller is in reset, and a
``PROG_CMD`` write with bits 0 and 1 both set are refused with PSLVERR, read 0
and change nothing.

Interrupt
~~~~~~~~~

``irq`` leaves a flop and follows ``IRQ_STATUS`` one clock later. It is high
while any bit of ``IRQ_STATUS`` is set. Software clears it by clearing the
enable, the ``ERR`` bit, or, for done, by the next start. The flop is reset
with the registers, so ``irq`` is low in every cycle of a register reset and,
because ``IRQ_STATUS`` holds its reset value 0 then, in the first cycle after
it.

Requests that meet
~~~~~~~~~~~~~~~~~~

- An error event and a write-one-to-clear of the same ``ERR`` bit in one
  cycle: the bit stays set.
- A start cannot meet the end of a run, because the end cycle still counts as
  active.
- An abort pending in a compare cycle: the compare is counted and the run ends
  aborted, so it does not pass.
- An event of the controller in a cycle in which the register domain is in
  reset, or in the last cycle before it enters reset, is not recorded.
- The program memory is used by APB only while no run is active, and by the
  fetch only during a run, so they never meet.

Resets
------

Both reset inputs are active low. Each passes a three-flop synchronizer, so
assertion and release both take effect three clocks after the pin changes,
and the logic behind it is in reset from then until three clocks after the
release. Assertion is synchronous on purpose, so that neither domain can see
the other half cleared, and ``clk`` must run while a pin is low. A reset pulse
must last at least three clocks, and at power-up both pins must be held low
for at least three clocks with ``clk`` running. From the first cycle after the
release every output is known.

``rst_n`` alone resets the controller: fetch, phase registers, sequencer,
PRPG, mask, compactor and MISR. A run ends at once. ``lb_chain_sel``,
``lb_shift_en`` and ``lb_scan_in`` are low from the first cycle of the reset.
No result is written, so the results read started and not done, and software
that reads them after a system reset sees an interrupted test, never a pass.
The registers, ``ERR``, the results and the program memory keep their
contents. A start in the first cycle after the reset ends is accepted, and the
run waits for the handshake to be idle like any start.

``presetn`` alone returns the registers, ``ERR``, the results, the staging
registers and ``PROG_ADDR`` to their reset values. A running test is aborted
as by ``CTRL``. The controller stays busy until the abort completes and then
writes no result and sets no error bit, so the results read as never run
until the next start. The phase number and ``PATTERN`` are not reset by
``presetn``, so they read as after an abort by ``CTRL``. A transfer whose
access phase finds the register domain in reset completes with PSLVERR, reads
0 and has no effect. A transfer in the first cycle after the reset sees the
reset values, and a start there is refused if the aborted run is still
active.

The capture handshake, with its acknowledge synchronizer, is reset only when
``rst_n`` and ``presetn`` are asserted together. It is in reset in the cycles
in which both domains are in reset, so two pulses whose pins are low together
for at least one clock reset it, in whichever order they fall and rise, and
two pulses that do not overlap leave it running. The clock controller must be
reset with them, so that its acknowledge is low when they end. After any
reset, and at every start, the controller makes no shift and raises no request
until the handshake is idle. The program memory is never reset, and its
contents are undefined at power-up.

Circuit-under-test model
------------------------

The model and the testbench share this behaviour of the chains, so that a
signature can be predicted. It is not part of the controller.

- A shift moves every chain by one position. After L shifts of a load, the bit
  of load shift k (k from 0) is the bit that leaves the chain at unload cycle
  k.
- A capture replaces, for every chain j < N and every unload cycle k < L, the
  bit ``r[j][k]`` with
  ``r[j][k] ^ r[(j + 1) mod N][k] ^ r[(j + 3) mod N][k] ^ c(j, k)``, where
  ``c(j, k)`` is 1 when (5j + 3k) mod 7 is 0. All chains use the values from
  before the capture.
- An X source on a chain, or on one cell (chain and unload cycle), drives a
  fresh random bit at the tail. A chain at or above N drives random bits. The
  unload cycle of a cell counts the shifts since the last capture.
- A stuck-at fault holds a chain's tail at 0 or 1.
- An inverted cell (chain and unload cycle) inverts the chain's tail bit in
  that unload cycle of every unload.
- X sources and stuck-at faults act on the tail output only. The chain
  contents and the capture are not affected.
- A phase whose signature takes in an unmasked X is counted as failing.
