GD memory BIST and repair engine interface specification
========================================================

The memory BIST and repair engine, ``gd_mbist``, contains the line buffers of
the image signal processor and tests and repairs them in the field. Each of
the ``NMEM`` memories is one ``fakeram7_2048x39`` macro with two spare columns
inside the macro word and two spare rows in flops, behind a test collar. A
sequencer runs a March program on the selected memories in parallel, one
operation per clock. A redundancy analyzer per memory allocates the spares
from the stream of failing words while the test runs, the solution is staged,
and a second pass tests the memory through it. The repair registers survive
the functional reset and are read and written over APB.

Cycles are numbered as in the other GD blocks: a register written at the end
of cycle t shows its new value in cycle t + 1. A transfer's access phase is the
cycle in which ``psel``, ``penable`` and ``pready`` are high.

Builds
------

.. list-table::
   :header-rows: 1

   * - quantity
     - full build
     - reduced build
   * - parameter ``NMEM``
     - 4
     - 2
   * - parameter ``ADDR_W``
     - 11
     - 5
   * - words per memory ``N`` = 2^ADDR_W
     - 2,048
     - 32
   * - rows per memory, four words a row
     - 512
     - 8
   * - storage
     - one ``fakeram7_2048x39`` per memory
     - a flop array of 32 words of 39 bits per memory, behind the same wrapper

``NMEM`` may be 1 to 8. The register map has room for eight memories in every
build. ``ADDR_W`` = 11 selects the macro, and every other width selects the
flop array. Only the two builds above are tested.

Ports of gd_mbist
-----------------

Every port is synchronous to the rising edge of ``clk``. ``mb_busy``,
``mb_done``, ``mb_pass``, ``irq`` and ``fn_rdata`` leave flops. ``pready``,
``prdata`` and ``pslverr`` are decoded from flops and the APB request in the
same cycle. Vector ports of memory k use bit k, bits [k·ADDR_W + ADDR_W − 1 :
k·ADDR_W] or bits [36k + 35 : 36k].

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - functional, test and APB clock, 360 MHz nominal
   * - ``rst_n``
     - in
     - 1
     - functional reset, active low
   * - ``presetn``
     - in
     - 1
     - register reset, active low, tied to the power-on reset
   * - ``fn_en``
     - in
     - NMEM
     - functional access of memory k in this cycle
   * - ``fn_we``
     - in
     - NMEM
     - the access is a write
   * - ``fn_addr``
     - in
     - NMEM · ADDR_W
     - word address
   * - ``fn_wdata``
     - in
     - NMEM · 36
     - write data
   * - ``fn_rdata``
     - out
     - NMEM · 36
     - read data, in cycle t + 2 of a read in cycle t, 0 in every other cycle
   * - ``mb_auto``
     - in
     - 1
     - allows the power-on run, a strap or a safety-manager output
   * - ``mb_busy``
     - out
     - NMEM
     - memory k belongs to the test
   * - ``mb_done``
     - out
     - 1
     - the last run has ended
   * - ``mb_pass``
     - out
     - 1
     - the last run has ended and passed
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

Memory organization
-------------------

A word holds 36 logical bits. The macro word has 39 bits. Physical columns 0
to 37 hold data and spares, and bit 38 is written 0 and never compared. A row
is four words: the row address is ``addr[ADDR_W-1:2]`` and ``addr[1:0]``
selects the word in the row. The row is the unit of row repair, because a
wordline fault takes out every word on it. The macro's real decoder is not
known, so this is the organization that repair and the backgrounds assume.

Repair set
~~~~~~~~~~

A repair set holds two rows and two columns, each with a valid bit.

- Column repair is by shifting. The valid columns form the skip set, at most
  two distinct physical columns from 0 to 37. Logical bit i is stored in the
  i-th physical column, counting from 0, that is not in the skip set. With
  skip columns a < b, bit i goes to column i for i < a, to i + 1 for
  a ≤ i < b − 1, and to i + 2 above. A physical column that carries no logical
  bit (a skipped column, or a top column left over when fewer than two
  columns are skipped) is written 0.
- Row repair uses two spare rows of four 36-bit words in flops. A valid entry
  whose row equals the access's row takes the access, entry 0 first when both
  match. A write updates the spare word and also writes the macro. A read
  also reads the macro and returns the spare word. The spare rows are not
  column shifted.

Both halves act on every functional access and on every access of a verify
pass. A raw access bypasses both: it writes and reads the 38 physical
columns directly and never touches the spare rows.

Functional port
~~~~~~~~~~~~~~~

An access of memory k in cycle t (``fn_en[k]`` high) is a write when
``fn_we[k]`` is high and a read otherwise. The repair decode acts in cycle t,
the macro is accessed at the end of cycle t, and the read data is registered
and valid on ``fn_rdata`` in cycle t + 2. One access per cycle, back to back,
is served with or without repair, and a read in the cycle after a write to the
same address returns the new data. ``fn_rdata`` of memory k is 0 in every cycle
that is not cycle t + 2 of an accepted read.

An access is dropped when ``mb_busy[k]`` is high in cycle t: nothing is
written, its read returns 0 in cycle t + 2, and ``ERR`` bit 8 + k reads 1 from
cycle t + 2. An access is ignored without an error when the functional domain
is in reset in cycle t. A read whose data would leave in a cycle t + 2 in
which the functional domain is in reset returns 0, because the output register
is reset.

The macros and the spare rows hold data and are never reset. Their contents
are undefined at power-up. A run overwrites the selected memories, and a run
that ends aborted leaves their contents undefined. Operations in flight when a
register reset begins may be made through the reset solution.

Test program
------------

Element table
~~~~~~~~~~~~~

A program is a table of 16 entries of 18 bits, ``ELEM0`` to ``ELEM15``, or
the built-in table when ``MODE`` bit 4 is set. Entries run from 0 up to the
first end entry, or to entry 15.

.. list-table::
   :header-rows: 1

   * - bits
     - march element (kind 1)
     - pause (kind 2)
   * - [1:0]
     - kind: 0 end, 1 march element, 2 pause, 3 invalid
     - kind
   * - [2]
     - direction: 0 up, 1 down
     - unused
   * - [5:3]
     - operation count m, 1 to 6
     - [7:3] exponent k, 0 to 24
   * - [17:6]
     - operation j in bits [7 + 2j : 6 + 2j]: low bit 1 for a write and 0 for
       a read, high bit 1 for the inverse background
     - unused

A read compares the word read with the background, or its inverse, of the
address. A write writes it.

The built-in table holds March C− in six elements: up w0, up r0 w1, up r1 w0,
down r0 w1, down r1 w0, up r0, followed by an end entry. As entries these are
0x00049, 0x00311, 0x00191, 0x00315, 0x00195 and 0x00009.

Backgrounds
~~~~~~~~~~~

``MODE`` bits [11:8] select the backgrounds. The whole table runs once per
selected background, in the order of the table below. Bit b of the background
word at row r is given here, with b the physical column in a raw pass and the
logical bit in a verify pass. A row holds its four words side by side, and the
word width is even, so the word in the row drops out of the formulas.

.. list-table::
   :header-rows: 1

   * - number
     - background
     - bit b at row r
   * - 0
     - solid
     - 0
   * - 1
     - checkerboard
     - r[0] XOR b[0]
   * - 2
     - row stripe
     - r[0]
   * - 3
     - column stripe
     - b[0]

The inverse background is the bitwise complement. Bit 38 is always written 0.

Address orders
~~~~~~~~~~~~~~

A march element steps an index i from 0 to N − 1, and j is i when the element
runs up and N − 1 − i when it runs down, so down is the exact reverse of up.
With ``MODE`` bit 2 clear (fast column) the address is j. With it set (fast
row) the row bits count fastest: ``addr[ADDR_W-1:2]`` = ``j[ADDR_W-3:0]`` and
``addr[1:0]`` = ``j[ADDR_W-1:ADDR_W-2]``. At each address the element's m
operations run in order before the next address.

Modes and passes
----------------

``MODE`` bits [1:0] select the mode.

.. list-table::
   :header-rows: 1

   * - code
     - mode
     - passes
   * - 0
     - test
     - one raw pass
   * - 1
     - repair
     - a raw pass with the analyzers running, then a verify pass through the
       staged set
   * - 2
     - verify
     - one verify pass through the live set
   * - 3
     - invalid
     - a start is a program error

Every pass runs the whole program: the selected backgrounds, each with every
entry. A raw pass accesses the memory raw and compares 38 bits. A verify pass
accesses it through a repair set and compares the 36 logical bits, so the
spare rows are tested there.

Only selected memories (``SELECT``) take part. From the cycle after the start
to the end of the run they belong to the test and ``mb_busy`` is high. Every
other memory stays in functional mode and is never written by the run.

Schedule
--------

Start
~~~~~

A start is a ``CTRL`` write with bit 0 set, accepted in its access phase,
cycle S, or the power-on start in cycle S. The run uses ``MODE``, ``SELECT``
and the element table as they are in cycle S. Registers that configure a run
cannot change during it.

- ``STATUS`` busy reads 1 from cycle S + 1. ``STARTED`` rises, and ``DONE``,
  ``mb_done`` and ``mb_pass`` fall, in cycle S + 1.
- ``mb_busy[k]`` of each selected memory is high from cycle S + 2.
- The results of every memory read 0 from cycle S + 2.
- The first pass begins in cycle S + 2.

Pass
~~~~

A pass is a run of schedule cycles that begins in its first cycle P and has
no gap:

- every entry, march element or pause, takes one cycle in which no operation
  is issued;
- a march element of m operations then takes m · N cycles, one operation in
  each, with no idle cycle;
- a pause of exponent k then takes 2^k cycles with no operation;
- the end entry takes no cycle, and the next background, if any, begins in the
  next cycle with entry 0.

A pass therefore takes B · Σ(1 + m · N or 1 + 2^k) cycles, B being the number
of selected backgrounds. An operation issued in schedule cycle c reaches the
macro pins (or the spare rows) in cycle c + 2, its read data is compared in
cycle c + 4, and its fail word reaches the analyzer and the fail counter,
which take it at the end of cycle c + 5. If the pass's last schedule cycle is
c_last, the pass ends in cycle E = c_last + 6.

In repair mode the verify pass begins in cycle P = E + 2 of the raw pass. The
run ends in cycle E of its last pass.

March C− on one background, one pass: 6 + 10 · N schedule cycles, and the run
ends in cycle S + 2 + 6 + 10 · N + 5, which is S + 20,493 at N = 2,048.

End of run
~~~~~~~~~~

A run ends in cycle E.

- A completed repair run writes the staged set of every selected memory whose
  outcome is no fail or repaired to its live set at the end of cycle E.
- ``mb_busy`` is low from cycle E + 1, and the memories take functional
  accesses from then.
- ``STATUS`` busy reads 0, and ``DONE``, ``mb_done`` and, for a run that
  passed, ``PASS`` and ``mb_pass``, read 1 from cycle E + 1.
- The done interrupt condition is set from cycle E + 1.

A run passes when it completed, every selected memory's verdict is good, and
no functional access of a selected memory was dropped in cycles S + 2 to
E − 1. A drop in cycle E sets its ``ERR`` bit but does not fail the run,
because the result is recorded at the end of that cycle.

Abort
~~~~~

An abort is a ``CTRL`` write with bit 1 set, accepted in cycle A while a run
is active. If the run has not ended by cycle A + 1, no operation is issued
from cycle A + 2, the run ends in cycle E = A + 7 as aborted, and nothing is
written to the live sets. A repair run whose raw pass has not ended by cycle
A + 1 stages nothing, and its outcomes read 0. One whose raw pass ends in
cycle A + 1 stages its solution but does not go on to its verify pass, so
``STATUS`` bit 7 stays 0. One whose raw pass has ended by cycle A goes on to
its verify pass, and bit 7 reads 1 from the cycle after the raw pass ends to
the end of the run. The run reads done, aborted and not passed. A run whose
end cycle is A + 1 or earlier ends as it would have, and the abort has no
effect. The power-on flag is still cleared in that case when the run is the
power-on run. An abort while no run is active has no effect.

Errors
------

A start is refused as a program error when, in cycle S:

- the mode is 3, the memory select is 0 or the background mask is 0, or
- the program in use (the element table, or the built-in table) has no march
  element before its first end entry, or an entry before it is of kind 3, a
  march element with m of 0 or 7, or a pause with k above 24.

A refused start sets ``ERR`` bit 0, which reads 1 from cycle S + 1, and
changes nothing else: no run begins and the results keep their values. Its
transfer completes without PSLVERR.

Errors of the functional ports are described above. ``ERR`` bits are sticky
and cleared by writing 1. An error event and a clear of the same bit in one
cycle leave it set. A dropped access in cycle t is carried from the functional
domain to the register domain in cycle t + 1, and it is lost from ``ERR`` when
that cycle falls in a reset of either domain.

Redundancy analysis
-------------------

The analyzer of a memory takes the fail words of the raw pass of a repair
run: for each failing read, its row and the set F of failing physical columns
(0 to 37). A repair is a set of at most two rows and at most two columns such
that every failing bit lies in a repaired row or a repaired column. Faults in
columns 36 and 37 count like any other column.

Six analyzers run side by side. Analyzer n follows order n of the four
spares: 0 RRCC, 1 RCRC, 2 RCCR, 3 CRRC, 4 CRCR, 5 CCRR.

- At the start of a repair run, each analyzer begins with the live set of its
  memory, and drops from its order the first r entries R and the first c
  entries C, where r and c are the valid rows and columns of the live set.
  With ``MODE`` bit 3 (fresh) set, each begins with an empty set (all fields
  0) and its whole order. The live set is taken as it is, so the row and column
  fields of its invalid entries are carried along until an allocation writes
  them.
- For each fail word an analyzer computes U, the failing columns not in its
  column set. If its row set holds the word's row, or U is empty, nothing
  changes. Otherwise the next entry of its order decides. R puts the row in
  the lowest free row entry. C puts every column of U, in increasing order, in
  the lowest free column entries, which needs the next k entries of its order
  to be C, with k the number of columns in U. An analyzer whose order has no
  entry left, or whose next entries cannot take U, has failed and ignores
  every later word.
- At the end of the raw pass the solution is the set of the successful
  analyzer with the fewest valid entries, the lowest-numbered on a tie. The
  outcome is no fail when the pass had no fail word, repaired when an analyzer
  succeeded, and unrepairable when all six failed. The analyzers take one
  fail word per cycle with no stall.

The staged set of a memory is the solution when the outcome is no fail or
repaired, and its live set when it is unrepairable. The verify pass runs
through the staged set. The outcome, ``SOL_ROWS`` and ``SOL_COLS`` read from
cycle E + 1 of the raw pass, and the solution reads 0 when the memory is
unrepairable.

Results
-------

Per memory, from cycle S + 2 on:

- the fail counts of the raw pass and of the verify pass, each the number of
  failing reads, saturating at 65,535. A fail word taken at the end of cycle t
  is counted from cycle t + 1.
- the first fail of the run: the first failing read in operation order, with
  its pass (0 raw, 1 verify), background number, entry number, operation
  number in the element, address and its 38 failing bits (36 logical bits in
  a verify pass, bits 37 and 36 then 0). It reads from the cycle in which its
  fail word is counted.
- the outcome (0 none, for test and verify runs, 1 no fail, 2 repaired, 3
  unrepairable), and the solution.
- whether the last pass compared at least one read, and the verdict. The
  verdict is good when the run completed and its last pass compared at least
  one read and had no fail. While the run goes on, the compared flag follows
  the pass in progress, reading 0 from its first cycle P (from P + 1 for the
  verify pass of a repair run, so the raw pass's flag still reads in P) and 1
  from the cycle in which the fail word of its first read is counted.

Results are written only by a run started since the last register reset.
The results of every memory, selected or not, read 0 from cycle S + 2. The
live set is not a result and keeps its value.

Registers
---------

Addresses are byte addresses. ``paddr[1:0]`` are ignored. Bits not listed
read 0. An access to an address not listed completes with PSLVERR, a read
returning 0. Writes to read-only registers are ignored without error.
``pstrb`` selects the byte lanes written. ``pready`` is always high, so every
transfer takes two cycles.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - [7:0] version (0x10), [11:8] NMEM, [19:16] ADDR_W
   * - 0x004
     - ``CTRL``
     - WO, reads 0
     - [0] start, [1] abort
   * - 0x008
     - ``MODE``
     - RW
     - [1:0] mode (0), [2] fast row (0), [3] fresh (0), [4] built-in table
       (1), [11:8] background mask (0x1)
   * - 0x00C
     - ``SELECT``
     - RW
     - [NMEM-1:0] memory select (0)
   * - 0x010
     - ``STATUS``
     - RO
     - [0] busy, [1] started, [2] done, [3] pass, [4] aborted, [5] power-on
       flag, [6] the current or last run was the power-on run, [7] the run is
       in its verify pass (from cycle S + 2 of a verify run, and from cycle
       E + 1 of the raw pass of a repair run that goes on to its verify pass,
       to the run's end E). 0x20 after a reset of both domains, and a register
       reset alone keeps bit 5
   * - 0x014
     - ``ERR``
     - W1C
     - [0] program, [15:8] dropped functional access of memory 0 to 7 (all 0)
   * - 0x018
     - ``IRQ_EN``
     - RW
     - [0] done, [1] program, [2] dropped access (all 0)
   * - 0x01C
     - ``IRQ_STATUS``
     - RO
     - [0] done with its enable, [1] program error with its enable, [2] any
       dropped access bit with its enable
   * - 0x040 to 0x07C
     - ``ELEM0`` to ``ELEM15``
     - RW
     - [17:0] entry (0)
   * - 0x100 + 0x40 k
     - ``MEM_RESULT``
     - RO
     - [1:0] outcome, [2] verdict good, [3] the last pass compared a read
   * - 0x104 + 0x40 k
     - ``MEM_FAILS``
     - RO
     - [15:0] raw pass fails, [31:16] verify pass fails
   * - 0x108 + 0x40 k
     - ``MEM_FIRST``
     - RO
     - [ADDR_W-1:0] address, [18:16] operation, [23:20] entry, [25:24]
       background, [28] pass, [31] valid
   * - 0x10C + 0x40 k
     - ``MEM_FIRST_BITS0``
     - RO
     - failing bits [31:0]
   * - 0x110 + 0x40 k
     - ``MEM_FIRST_BITS1``
     - RO
     - [5:0] failing bits [37:32]
   * - 0x114 + 0x40 k
     - ``MEM_SOL_ROWS``
     - RO
     - the solution's rows, laid out as ``MEM_REPAIR_ROWS``
   * - 0x118 + 0x40 k
     - ``MEM_SOL_COLS``
     - RO
     - the solution's columns, laid out as ``MEM_REPAIR_COLS``
   * - 0x120 + 0x40 k
     - ``MEM_REPAIR_ROWS``
     - RW
     - live set: [ADDR_W-3:0] row 0, [15] row 0 valid, [ADDR_W+13:16] row 1,
       [31] row 1 valid (0 after a reset of both domains, kept by a register
       reset alone)
   * - 0x124 + 0x40 k
     - ``MEM_REPAIR_COLS``
     - RW
     - live set: [5:0] column 0, [7] column 0 valid, [13:8] column 1, [15]
       column 1 valid (0 after a reset of both domains, kept by a register
       reset alone)

The registers of memory k are listed for k from 0 to 7. For k at or above
``NMEM`` they read 0 and writes are ignored without error.

Run control
~~~~~~~~~~~

- A run is active from cycle S + 1 to its end cycle E, also when a register
  reset has aborted it. A write to ``MODE``, ``SELECT``, ``ELEM0`` to ``ELEM15``,
  ``MEM_REPAIR_ROWS`` or ``MEM_REPAIR_COLS`` whose access phase falls in that
  time is refused with PSLVERR and changes nothing. Reads are always served.
- A ``CTRL`` write with bit 0 set while a run is active, while either domain is
  in reset, or together with bit 1, is refused with PSLVERR.
- ``STATUS`` busy is 1 from S + 1 to E. Started is 1 from S + 1 on. Done,
  pass and aborted are written in cycle E + 1 and cleared in cycle S + 1 of the
  next run.
- ``mb_done`` equals ``STATUS`` done, and ``mb_pass`` equals done and pass.

Repair registers
~~~~~~~~~~~~~~~~

``MEM_REPAIR_ROWS`` and ``MEM_REPAIR_COLS`` read and write the live set of
memory k, which every functional access uses. A write to ``MEM_REPAIR_COLS``
is refused with PSLVERR and changes nothing when, after its byte lanes are
applied, a valid column is above 37 or both columns are valid and equal. Two
valid rows may be equal, and entry 0 then takes the access. Software loads a
repair only while the memory has no functional traffic, because a changed set
moves stored bits under the accesses.

Interrupt
~~~~~~~~~

``irq`` leaves a flop and follows ``IRQ_STATUS`` one cycle later. It is high
while any bit of ``IRQ_STATUS`` is set, and low while the register domain is in
reset. Software clears it by clearing the enable, the ``ERR`` bit or, for done,
by the next start.

Power-on run
------------

A power-on flag is set by a reset of both domains together, the reset that
clears the live repair sets, and reads 1 when the register domain leaves that
reset. A reset of either domain alone keeps its value. It is cleared at the
end of cycle E of a power-on run that completes, and at the end of cycle A of
a ``CTRL`` abort accepted while the power-on run is active. While the flag is
set, ``mb_auto`` is high, neither domain is in reset and no run is active, the
block starts the power-on run in that cycle S. It is a fresh repair run of the
built-in table with all four backgrounds, fast column order, on all ``NMEM``
memories, and it ignores ``MODE`` and ``SELECT``. A ``CTRL`` start in the same
cycle is refused with PSLVERR.

A reset of either domain alone therefore never starts a new power-on run once
one has completed. One that cuts the power-on run short leaves the flag set,
unless a ``CTRL`` abort accepted in that run has cleared it, so the run starts
again in the first cycle in which both domains are out of reset
and no run is active, and then completes. Until then the pins show the cut run
as the resets leave it: after a functional reset ``mb_done`` is high and
``mb_pass`` low from cycle R + 1 to cycle S + 1 of the new run, and after a
register reset both are low.

``mb_auto`` is taken only in cycle S, so a fall during the power-on run does
not end it. The flag stays set until a power-on run completes or is aborted,
so with ``mb_auto`` low it waits, and a later rise of ``mb_auto`` starts the
power-on run then. ``mb_auto`` is therefore a strap or an output that the
safety manager sets only at boot.

Resets
------

Both reset inputs are active low. Each passes a three-flop synchronizer, so
assertion and release both take effect three cycles after the pin changes,
and the logic behind it is in reset from then until three cycles after the
release. ``clk`` must run while a pin is low. A reset pulse must last at least
three cycles, and at power-up both pins must be held low together for at
least three cycles.

``rst_n`` alone resets the sequencer, the test bus, the collars' access and
compare pipelines, the analyzers and the memories' pipeline registers. A run
ends at once: in the first cycle R of the reset every memory returns to
functional mode (``mb_busy`` low) and no operation is issued. If a run was
active in the register domain in cycle R, it reads done, aborted and not
passed from cycle R + 1, and ``mb_done`` rises with ``mb_pass`` low. In cycle
R ``STATUS`` still reads busy, with bit 7 at 0. Nothing is recorded when the
register domain is in reset in cycle R. Fail words in the pipeline in cycle R
are not counted. The live and staged sets, the results, the registers,
``ERR`` and the power-on flag keep their values.
Functional accesses in the reset are ignored, and an access in the first cycle
after it is served. A start in the first cycle after it is accepted. A start
whose cycle S + 1 falls in the reset begins no run. Its results read 0 from
cycle S + 2, as for any start, and the run reads done, aborted and not passed
from then on.

``presetn`` alone returns the registers, ``ERR``, the results, the outcomes
and the solution to their reset values, so the staged sets are empty from the
reset's first cycle R. The power-on flag keeps its value. A running test is
aborted as by ``CTRL``, with cycle A the cycle before the first cycle R of
the reset, with one difference: a run whose end cycle E is R is cut as well,
because its outcomes are reset before its staged sets would be written, so
nothing is written to the live sets and the power-on flag stays set unless
a ``CTRL`` abort accepted in the run has cleared it. A ``CTRL``
abort accepted while a run that a register reset aborted still drains has no
further effect, and the power-on flag stays set. In that drain ``STATUS``
reads busy, bit 7 follows the pass as in any run, and bits 1 to 4 and 6
read 0. The register domain keeps no record of such a run, so it records
nothing at its end, and done, pass and aborted stay 0 and ``mb_done`` and
``mb_pass`` stay low until the next start. A functional reset in the drain
ends the run at once, and ``STATUS`` reads not busy from the reset's first
cycle R, because only the drain held the busy bit. The same holds for a run
that a register reset meets in the drain of a ``CTRL`` abort. A start whose
cycle S + 1 falls in the register reset begins no run. The reset writes no
result, so the results read as never run until the next start. A transfer
whose access phase finds the register domain in reset completes with PSLVERR,
reads 0 and has no effect. Functional accesses of memories that are not under
test continue through it, and every live set keeps its value.

The live repair sets are cleared, and the power-on flag is set, only when
``rst_n`` and ``presetn`` are asserted together, that is, when both pins are
low at one rising edge of ``clk``. An overlap of a single cycle is enough, so
two resets of one domain each that meet count as a reset of both. Either reset
alone leaves them, so the mapping under functional traffic never changes at a
reset, and a completed power-on run is not repeated.

Requests that meet
------------------

- A functional access and the test on one memory: the access is dropped while
  ``mb_busy[k]`` is high, with the error above. An access in cycle S + 1 is
  served.
- An APB write of a live set and a run: refused while the run is active. The
  live set changes only by such a write, by the end of a completed repair run
  and by the reset of both domains.
- A start and a reset: a start while either domain is in reset is refused. A
  functional reset in cycle S + 1 ends the new run as above.
- An abort and the end of a run: a run whose end cycle is A + 1 or earlier
  ends as it would have, and the abort has no effect except on the power-on
  flag.
- The power-on start and a software start in one cycle: the power-on start is
  taken.
- An ``ERR`` event and its clear in one cycle: the bit stays set.
