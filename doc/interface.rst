GD scan codec interface specification
=====================================

The codec takes a prefix-coded stream on up to 16 tester channels, expands it
against a 256-entry slice dictionary and shifts one slice per shift cycle into
up to 2^M − 1 scan chains. In the same shift cycles the responses of the
previous pattern leave the chains, are masked and compacted into one 2M-bit
word, and leave on ``tst_out``. In diagnosis mode every word is also compared
with an expected word carried in the stream, and every non-zero difference is
decoded on chip into a fail record that software reads over APB.

This document is the reference for the testbench and the Python model. Every
clock on which a stream bit is sampled, a slice enters the chains or a word
leaves follows from the rules below, the stream and the mode.

Builds
------

The RTL has one parameter, ``M``. Everything else follows from it.

.. list-table::
   :header-rows: 1

   * - quantity
     - full build
     - reduced build
   * - field degree ``M``, primitive polynomial
     - 9, x^9 + x^4 + 1
     - 4, x^4 + x + 1
   * - chains ``NCH`` = 2^M − 1
     - 511
     - 15
   * - output word width 2M
     - 18
     - 8
   * - legal active chain count ``N``
     - 32 to 511
     - 1 to 15
   * - tester input channels
     - 16
     - 16
   * - dictionary
     - 256 × 511 bits
     - 256 × 15 bits
   * - decoder branches per clock
     - 64
     - 2
   * - syndrome queue, fail log
     - 32, 64 entries
     - 32, 64 entries

Chain j drives compactor column (α^j, α^3j). Field elements are in the
polynomial basis, bit i holding the coefficient of x^i. Bits [M−1:0] of a word
are S1 = Σ α^j and bits [2M−1:M] are S3 = Σ α^3j over the chains j whose
masked response bit is 1.

Ports
-----

Every port is synchronous to the rising edge of ``clk``. Outputs leave flops,
except ``tst_ready``, ``pready``, ``prdata`` and ``pslverr``, which are decoded
from flops in the same cycle.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - codec, tester, shift and APB clock, 360 MHz nominal
   * - ``rst_n``
     - in
     - 1
     - codec reset, active low
   * - ``presetn``
     - in
     - 1
     - register reset, active low
   * - ``tst_en``
     - in
     - 1
     - high while the tester drives a stream
   * - ``tst_in``
     - in
     - 16
     - tester channels, channel 0 first in stream order
   * - ``tst_ready``
     - out
     - 1
     - the funnel samples ``tst_in`` on this clock if ``tst_en`` is high
   * - ``tst_out``
     - out
     - 2M
     - compactor word of one unload cycle
   * - ``tst_out_valid``
     - out
     - 1
     - ``tst_out`` holds a new word on this clock
   * - ``scan_in``
     - out
     - 2^M − 1
     - chain heads, bit j to chain j, meaningful while ``chain_shift_en`` is high
   * - ``scan_out``
     - in
     - 2^M − 1
     - chain tails, bit j from chain j
   * - ``chain_shift_en``
     - out
     - 1
     - the chains shift at the end of this clock
   * - ``occ_capture_req``
     - out
     - 1
     - capture request to the clock controller
   * - ``occ_capture_ack``
     - in
     - 1
     - capture acknowledge, may come from another clock, synchronized inside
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

Clock numbering
~~~~~~~~~~~~~~~

We speak of cycles. A register written "at the end of cycle t" shows its new
value during cycle t + 1. A signal "in cycle t" is its value between the edge
that starts cycle t and the edge that ends it.

Stream format
-------------

The stream is a sequence of bits in first-in, first-out order. A sample of C
active channels appends ``tst_in[0]``, ``tst_in[1]``, … ``tst_in[C−1]`` in that
order. Channels at and above C are ignored.

A codeword begins with its prefix. Every field follows, most significant bit
first. ``w`` is the index width, ``N`` the active chain count and ``L`` the
chain length of the stream. ``E`` is 2M when diagnosis is enabled for the
stream and an unload is pending at the moment the codeword is decoded, and 0
otherwise.

.. list-table::
   :header-rows: 1

   * - prefix
     - codeword
     - fields after the prefix
     - bits decoded in one clock
   * - ``0``
     - hit
     - index[w], expected[E]
     - 1 + w + E
   * - ``10``
     - hit with inversions
     - count[1], index[w], position[M], position[M] if count is 1, expected[E]
     - 3 + w + M + M·count + E
   * - ``110``
     - repeat
     - run[8]; with E > 0, run + 1 expected words follow as payload
     - 11
   * - ``1110``
     - literal
     - data[N] as payload, chain 0 first, then expected[E] as payload
     - 4
   * - ``1111``
     - control
     - opcode[3] and the fields below
     - see below

.. list-table::
   :header-rows: 1

   * - opcode
     - control
     - fields after the opcode
     - bits decoded in one clock
   * - 0
     - pattern start
     - format[1]; if 1: channels − 1 [4], index width − 2 [3]
     - 8 or 15
   * - 1
     - capture
     - none
     - 7
   * - 2
     - mask select
     - kind[2]; kind 1: index[8]; kind 2: chain[M]; kinds 0 and 3: none
     - 9, 17, 9 + M, 9
   * - 3
     - dictionary write
     - index[8], then data[N] as payload, chain 0 first
     - 15
   * - 4
     - end of stream
     - none; with E > 0, L expected words follow as payload
     - 7
   * - 5, 6, 7
     - reserved
     - none
     - 7

Payloads are consumed in chunks. A data payload (literal or write data, N
bits) is consumed in chunks of min(16, bits remaining). An expected word is one
chunk of 2M bits. An expected word is written most significant bit first, so
its first bit is bit 2M − 1 of the word, the top bit of S3.

A repeat shifts the previous slice run + 1 times. The previous slice is the
slice of the latest hit, hit with inversions or literal of the current pattern
that reached the chains, or all zeros if there is none. Two inversions of the
same position cancel.

The mask kinds are: 0 no mask, 1 the dictionary entry at index (bit j set
masks chain j), 2 observe the one chain given (every other chain masked),
3 reserved.

Expected words
~~~~~~~~~~~~~~

An unload is pending from the moment a capture issues its command until the
decoder issues the end-of-stream command, or a pattern start closes an open
pattern. While diagnosis is enabled and an unload is pending, the stream
carries one expected word for every shift that it supplies:

- a hit or a hit with inversions carries one word inside the codeword
- a literal carries one word after its data
- a repeat carries run + 1 words, each of which becomes a separate shift
- an end of stream carries L words, one per flush shift

This applies whatever the pattern state, so a codeword that is discarded by an
error rule still carries its words, and they are discarded with it.

Schedule
--------

Stream open
~~~~~~~~~~~

The front end keeps a flag ``armed``. It is set at reset and at the end of any
cycle in which no stream is open and ``tst_en`` is low, and cleared when a
stream opens.

A stream opens in cycle t when no stream is open, ``armed`` is set, ``tst_en``
is high and the codec is idle. The codec is idle when the sequencer has popped
the end-of-stream entry of the previous stream (or none was ever opened) and no
shift was decided in cycles t − 4 to t − 1. The stream is open from cycle t + 1,
and the mode registers are captured at the end of cycle t. ``tst_en`` rising
while the previous stream still flushes is therefore legal, and the stream
opens on the first idle cycle.

Sampling
~~~~~~~~

The funnel holds up to 64 bits. ``occ(t)`` is its occupancy at the start of
cycle t and C(t) the channel count in force.

- ``tst_ready(t)`` = stream open, ``stop`` clear and occ(t) + C(t) ≤ 64.
- The funnel samples in cycle t if ``tst_ready(t)`` and ``tst_en(t)``.
- ``stop`` is set at the end of any cycle in which the stream is open and
  ``tst_en`` is low. Once set, the stream samples no more, even if ``tst_en``
  rises again.
- occ(t + 1) = occ(t) − consumed(t) + C(t) if it sampled. The bits sampled in
  cycle t can be decoded from cycle t + 1.
- A pattern start with format, consumed in cycle t, sets C and w from cycle
  t + 1. The sample in cycle t uses the old C, and the next codeword is decoded
  with the new w. A codeword may straddle the change, because the funnel is a
  plain bit queue.

Decode
~~~~~~

In each cycle the decoder looks at the item at the head of the funnel: a
codeword, or the next chunk of a payload. It consumes the item in cycle t if

- all its bits are in the funnel at the start of cycle t, and
- the item issues no command, or a command credit is available: the credit
  count is non-zero or a credit returns in cycle t.

At most one item is consumed and at most one command issued per cycle. The
decoder never waits for anything else. The credit count starts at 6 and is
decremented for every issued command except dictionary writes and end of
stream. The sequencer returns a credit in cycle p + 1 for every entry other
than end of stream that it pops in cycle p.

The command issued for each item is:

.. list-table::
   :header-rows: 1

   * - item
     - pattern open and fewer than L slices so far
     - otherwise
   * - hit, hit with inversions
     - Slice. An index ≥ depth gives a zero slice with no inversion applied and
       sets the index range error. An inversion position ≥ N is ignored and
       sets the index range error.
     - Discarded. The order error is set if no pattern is open, and the long
       pattern error otherwise.
   * - repeat, E = 0
     - Repeat of min(run + 1, L − slices) shifts. The long pattern error is set
       if the repeat is cut.
     - Discarded as for a hit.
   * - repeat, E > 0
     - The header issues nothing. Each expected word issues a one-shift repeat
       with its word while fewer than L slices exist. After that, each word is
       discarded with a long pattern error.
     - Header and words discarded as for a hit.
   * - literal
     - Slice, issued by the last data chunk (E = 0) or by the expected word.
     - Discarded as for a hit. The header decides, and the data is still
       consumed.
   * - pattern start
     - Not applicable.
     - Pattern start. If a pattern is open, the order error is set, the command
       closes it and the unload is no longer pending.
   * - capture
     - Capture. The short pattern error is set if there are fewer than L
       slices.
     - Capture as on the left if a pattern is open with L slices. If no
       pattern is open, it is discarded and the order error is set.
   * - mask select
     - Mask command. Kind 1 with index ≥ depth or kind 2 with chain ≥ N masks
       every chain and sets the index range error. Kind 3 issues nothing and
       sets the order error.
     - If no pattern is open, it is discarded and the order error is set.
   * - dictionary write
     - Discarded with its data. The order error is set.
     - With no pattern open, the last data chunk writes the entry (bits at and
       above N are written as 0). A write with index ≥ depth is discarded and
       sets the index range error.
   * - end of stream
     - See Stream close.
     - See Stream close.
   * - reserved opcode
     - Nothing. The order error is set.
     - Nothing. The order error is set.

In this table "slices so far" counts the shifts that the pattern's codewords
have supplied, repeats included. A pattern opens with a pattern start and
closes with a capture, with a pattern start that closes it, or at the end of
the stream. A pattern start whose format has index width code 7 sets the order
error and keeps the old channel count and width, and the pattern starts
normally.

Stream close
~~~~~~~~~~~~

A normal close begins when the end-of-stream codeword is consumed.

- With E > 0 the decoder then consumes L expected words. If no pattern is open
  each word issues a zero slice with its word (a compared flush shift). If a
  pattern is open the words are discarded.
- In the cycle after the end-of-stream codeword or its last expected word is
  consumed, the decoder issues the end-of-stream command, without a credit, and
  the stream closes at the end of that cycle. The funnel is emptied, so the
  rest of the last sample is padding.
- If a pattern is open at the end of stream, the order error is set and the
  end-of-stream command pads the pattern to L and closes it without capture.
- If no pattern is open, an unload is pending and E = 0, the end-of-stream
  command carries a flush of L zero slices.

An abnormal close happens in any cycle t in which ``stop`` is set, the close
above has not reached its final cycle, and the head item cannot be consumed for
lack of bits (an empty funnel between codewords counts). The stream closes at
the end of cycle t and the decoder issues an end-of-stream command in cycle t.
The command carries abort if a pattern is open or an unload is pending, and
does nothing else otherwise.

- The truncated error is set if the funnel held any bits or the decoder was
  inside a payload.
- The aborted error is set if the command carries abort.

A stream that ends with an end of stream in mid-payload (for example the
tester stops inside the flush words) is therefore truncated and aborted, and
never absorbs the next stream.

Dictionary store pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~

A command issued in cycle t reaches the head of an empty slice queue in cycle
t + 4. Hits, mask reads and writes use one single-port SRAM in stream order,
one access per command. A dictionary write followed by a hit of the same entry
therefore returns the written data. A dictionary write is applied to the SRAM
one cycle after its command is issued. Because writes are refused while a
pattern is open, every pattern reads the dictionary as it stood at its start.

Slice data bits at and above N are always 0 on ``scan_in``.

Sequencer
~~~~~~~~~

The sequencer pops the slice queue in order. Every entry below is processed
at the head of the queue. ``cnt`` counts the shifts of the current pattern (or
of the flush), ``pend`` says whether an unload is pending, and ``since`` counts
cycles since the previous shift decision (1 in the cycle after a shift,
saturating at 8, and 8 after reset). A shift may be decided in a cycle only if
``since`` ≥ cadence. A shift decided in cycle s drives ``scan_in`` and
``chain_shift_en`` in cycle s + 1.

.. list-table::
   :header-rows: 1

   * - entry
     - behaviour
   * - slice
     - One shift of its data, popped in the cycle of the shift.
   * - repeat of k shifts
     - k shifts of the previous slice, popped in the cycle of the last one.
   * - pattern start
     - If it closes an open pattern with cnt < L, zero shifts are made until
       cnt = L, uncompared. The entry is then popped in the cycle of the last
       pad shift, or in its first cycle at the head if there is none. In that
       cycle ``pend`` is cleared if it closed a pattern, and a new pattern
       opens with cnt = 0, previous slice zero and next mask "none".
   * - mask
     - No shift. It is popped in its first cycle at the head, and the next
       mask is replaced.
   * - capture
     - Zero shifts until cnt = L, uncompared. In the first cycle at the head
       with cnt = L the capture begins (see below).
   * - end of stream
     - If it carries abort, it is popped in its first cycle and nothing more
       is shifted. Otherwise pad shifts are made while an open pattern has
       cnt < L, or L flush shifts if it carries a flush. It is popped in the
       cycle of the last shift, or in its first cycle at the head if there is
       none. The sequencer is then idle and ``pend`` is cleared.

Every shift made while ``pend`` is set is an unload shift. Its unload cycle is
the value of ``cnt`` before the shift, and it is compared only if it comes from
a slice or a one-shift repeat that carried an expected word. A shift made while
``pend`` is clear produces no output word.

Capture
~~~~~~~

The capture begins in cycle a. ``occ_capture_req`` rises in cycle a + 1. The
acknowledge passes through a two-flop synchronizer. When the synchronized
acknowledge is high the request drops, and the handshake is complete in the
first cycle in which the synchronized acknowledge is low after the request has
fallen. The clock controller must hold the acknowledge until the request
falls. A capture does not begin while the synchronized acknowledge is high.

The capture entry is popped at the end of cycle a + W, where W is the capture
window of the mode. If the handshake is not complete by then, the entry is
popped in the cycle in which it completes, and the capture timeout error is
set (see Errors). The schedule of a stream therefore depends only on W, never
on the controller's latency, as long as the handshake finishes within the
window.

At the pop the pattern closes: it gets the next pattern number, the unload
becomes pending with the pattern's mask, cnt returns to 0 and the next entry
is processed from cycle a + W + 1.

A capture request that has been raised is always completed, whether the stream
aborts or the codec is reset. The handshake is reset only when ``rst_n`` and
``presetn`` are asserted together (see Resets). After a codec reset the
sequencer makes no shift and raises no request until the handshake left over
from before the reset is complete. Entries that need no shift still pop
meanwhile in their first cycle at the head, and their credits return as usual.
These are a mask, a pattern start that closes no pattern or one that already
has L shifts, and an end of stream that carries abort or has nothing to pad or
flush. The first entry that needs a shift waits at the head, so the decoder can
run ahead of it by the credits that remain. ``STATUS`` shows sequencer state 3
only while such a handshake is in progress, or while an acknowledge that is
already high holds shifts off as Both resets describes.

Pattern numbers count completed captures from the codec reset or from a
pattern counter clear, and run across streams. The first pattern captured gets
number 0. A counter clear in the same clock as a capture pop gives that pattern
the old number and leaves the counter at 0.

Masks
~~~~~

The next mask is set to "none" by a pattern start and replaced by each mask
select of the pattern, so the last one wins. At the capture pop it becomes the
unloading mask, used for every unload shift until the next capture pop. Chains
at and above N are always masked. A masked chain contributes 0 to the
compactor, whatever its ``scan_out`` holds.

Output
~~~~~~

An unload shift decided in cycle s samples ``scan_out`` in cycle s + 1 (while
``chain_shift_en`` is high, so before the chains shift) and its word is on
``tst_out`` with ``tst_out_valid`` high in cycle s + 4. ``tst_out`` holds its
value until the next word, and a codec reset clears it to 0.

Unload cycle k of pattern p therefore carries the response bit that was loaded
by shift k of pattern p: the first slice of a pattern reaches the tail after L
shifts and is the first bit to leave.

Diagnosis
---------

Compare and syndrome queue
~~~~~~~~~~~~~~~~~~~~~~~~~~

For a compared shift the difference of the observed and the expected word is
(S1, S3). A non-zero difference is pushed into the syndrome queue in cycle s + 4
with the pattern number, the unload cycle and N of the stream. The queue holds
32 entries. A push that finds the queue full at the start of the cycle is
dropped and counted in the overflow count, even if an entry leaves in the same
cycle. This is the only place a record can be lost.

Decoder
~~~~~~~

The decoder is the parallel step-by-step decoder of "Fast Parallel Decoding of
Double-Error-Correcting Binary BCH Codes" (sections 2 and 3), split over eight
steps. It takes one syndrome every eight clocks with no bubble between
syndromes.

- Indicators: I0 if S1 = S3 = 0, I1 if S1 ≠ 0 and S3 = S1^3, I2 if S1 ≠ 0 and
  S3 ≠ S1^3, I3 if S1 = 0 and S3 ≠ 0.
- Branch j, for j from 0 to 2^M − 2, forms S1 + α^j and S3 + α^3j and their
  indicator. There is no branch 2^M − 1, because α^(2^M − 1) = α^0 would repeat
  chain 0. A branch is active if j < N of the queue entry.
- One chain: the original indicator is I1 and exactly one active branch reaches
  I0. The record names that chain.
- Two chains: the original indicator is I2 and exactly two active branches
  reach I1. The record names both, the lower number first.
- Every other non-zero syndrome is "more than two" and the record carries S1
  and S3 in its chain fields. A syndrome is never reported as clean, so three
  or four failing chains always produce a record.
- A failure of three or more chains can have the syndrome of one or two other
  chains, and is then reported as those chains. This is a property of the code
  (minimum distance 5), not of the decoder.

Fail log
~~~~~~~~

The fail log holds 64 records in the register reset domain. A record holds
the pattern number (20 bits), the unload cycle (13 bits), the kind (1 one
chain, 2 two chains, 3 more than two) and two 9-bit chain fields. The log takes
no record while it is full or the register domain is in reset. While the log
takes no record, the decoder takes syndromes until it holds two records,
finished or in its steps, and then stalls. A push and a pop in the same clock
both happen. A log clear in the same clock as a push empties the log and then
stores the pushed record.

Software reads a record with two transfers: ``LOG_HEAD0`` (valid bit and first
half) and then ``LOG_HEAD1`` (second half), which pops it at the end of the
clock after its access phase. ``LOG_HEAD1`` pops only if the latest
``LOG_HEAD0`` read since the previous pop or clear returned valid = 1.
Otherwise it returns 0 and leaves the log unchanged, so a record that arrives
between the two reads is never popped unseen.

No record is lost while at most one shift cycle in any eight consecutive shift
cycles fails and software drains the log at one record per eight clocks
(two transfers, four APB clocks, with at most four idle clocks between
records). Above that rate records can be dropped at the syndrome queue, and
records read plus the overflow count equal the failing cycles exactly. Beyond
this rate rule, the time from a syndrome push to its record is free.

Registers
---------

Addresses are byte addresses. ``paddr[1:0]`` are ignored. Bits not listed
read 0, and ``LOG_HEAD0``, ``LOG_HEAD1`` and the peek registers read 0 while
the log is empty. An access to an address not listed completes with PSLVERR, a
read returning 0. Writes to read-only registers are ignored without error.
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
     - WO, reads 0
     - [0] log clear, [1] overflow clear, [2] pattern counter clear
   * - 0x008
     - ``MODE0``
     - RW
     - [8:0] N (NCH), [28:16] L − 1 (0)
   * - 0x00C
     - ``MODE1``
     - RW
     - [3:0] channels − 1 (15), [6:4] index width − 2 (6), [15:8] depth − 1
       (255), [18:16] cadence − 1 (0), [24] diagnosis enable (0)
   * - 0x010
     - ``MODE2``
     - RW
     - [9:0] capture window W in clocks (64)
   * - 0x014
     - ``STATUS``
     - RO
     - [0] stream open, [1] pattern open, [2] unload pending (bits 1 and 2 as
       the decoder sees them), [5:4] sequencer state (0 idle, 1 run from cycle
       t + 2 of a stream that opens in cycle t to the cycle in which its
       end-of-stream entry is popped, 2 capture from cycle a + 1 to the cycle
       in which the capture entry is popped, 3 waiting for a handshake left
       from a reset, which takes precedence), [6] diagnosis busy (a syndrome
       is queued, or the decoder holds a syndrome or a record), [31:12]
       pattern count
   * - 0x018
     - ``ERR``
     - W1C
     - [0] index range, [1] short pattern, [2] long pattern, [3] order,
       [4] truncated, [5] aborted, [6] capture timeout (all 0)
   * - 0x01C
     - ``IRQ_EN``
     - RW
     - [6:0] error enables, [8] log not empty, [9] overflow non-zero (all 0)
   * - 0x020
     - ``LOG_STATUS``
     - RO
     - [6:0] record count, [8] full
   * - 0x024
     - ``LOG_HEAD0``
     - RO
     - [31] valid, [30:29] kind, [19:0] pattern; arms the pop
   * - 0x028
     - ``LOG_HEAD1``
     - RO, pops
     - [12:0] unload cycle, [21:13] chain a, [30:22] chain b
   * - 0x02C
     - ``LOG_PEEK0``
     - RO
     - as ``LOG_HEAD0``, without arming
   * - 0x030
     - ``LOG_PEEK1``
     - RO
     - as ``LOG_HEAD1``, without popping
   * - 0x034
     - ``OVERFLOW``
     - RO
     - dropped syndromes, 32 bits, saturating (0)
   * - 0x038
     - ``IRQ_STATUS``
     - RO
     - [6:0] ERR bits whose enable is set, [8] log not empty and [9] overflow
       non-zero, whatever ``IRQ_EN``

``irq`` leaves a flop and follows ``IRQ_STATUS`` and ``IRQ_EN`` one clock later.
It is high while any bit of ``IRQ_STATUS`` is set together with its enable bit.
A write changes its register at the end of its access phase, so a stream that
opens in that cycle captures the old value. A ``CTRL`` action takes effect at
the end of the clock after the access phase, and an event in that clock meets
the clear as described below. A transfer whose access phase finds the register
domain in reset completes with PSLVERR, reads 0 and has no effect. For a
one-chain record chain b is 0, and for a more-than-two record chain a holds S1
and chain b holds S3.

Mode registers can be written at any time and are captured when a stream
opens. A pattern start with format changes the channel count and index width of
the running stream only. A write that would leave an illegal value is refused
with PSLVERR and changes nothing: N outside the legal range of the build, index
width code 7, or W below 16.

When requests meet in one clock:

- an error event and a write-one-to-clear of the same bit: see Errors
- an overflow event and an overflow clear: the count becomes 1
- a log push and a log clear: the log holds the pushed record
- a capture pop and a pattern counter clear: see Capture

A ``STATUS`` read or a ``CTRL`` write with bit 2 set while the codec is in reset
completes with PSLVERR and has no effect (bits 0 and 1 of that write are not
applied either), because it reaches codec state.

Errors
------

Each case sets a bit in ``ERR``. The decoder turns every malformed stream into
a well-formed command sequence, so the sequencer never waits for a command that
cannot arrive.

The event of a case is in the cycle in which the decoder consumes the
codeword or expected word that raises it, in the cycle in which the stream
closes for the truncated and aborted errors, and in cycle a + W of the capture
for a capture timeout. An event of cycle t reads in ``ERR`` from cycle t + 2,
and a clear whose access phase is t + 1 leaves the bit set.

.. list-table::
   :header-rows: 1

   * - case
     - behaviour
     - bit
   * - hit or mask index ≥ depth, observe chain ≥ N
     - zero slice; mask of every chain
     - index range
   * - inversion position ≥ N
     - that inversion is ignored
     - index range
   * - dictionary write index ≥ depth
     - write discarded
     - index range
   * - capture after fewer than L slices
     - padded with zero slices to L, uncompared, then captured
     - short pattern
   * - slices beyond L before capture
     - consumed and discarded with their expected words; a repeat is cut at L
     - long pattern
   * - pattern start while a pattern is open
     - open pattern padded to L, uncompared, closed without capture, no unload
       pending
     - order
   * - end of stream while a pattern is open
     - expected words consumed and discarded, pattern padded to L, uncompared,
       closed without capture, no flush
     - order
   * - capture, slice or mask select with no pattern open
     - consumed and discarded
     - order
   * - dictionary write while a pattern is open
     - consumed and discarded, dictionary unchanged
     - order
   * - reserved opcode, mask kind 3, index width code 7
     - consumed, no effect (a pattern start still starts)
     - order
   * - stream stops with part of a codeword or payload in the funnel
     - partial bits discarded, stream closes
     - truncated
   * - stream closes without a complete end of stream while a pattern is open
       or an unload is pending
     - commands already decoded run, a raised capture request completes, the
       load stops, the pending unload and any flush are dropped, the sequencer
       returns to idle
     - aborted
   * - capture handshake not complete within W clocks
     - the sequencer waits for it
     - capture timeout

Resets
------

Both reset inputs are active low. Each passes a three-flop synchronizer, so
assertion and release both take effect three clocks after the pin changes. A
pin that is first sampled low by the edge that ends cycle t puts its domain in
reset from cycle t + 3, and a pin that is first sampled high again by the edge
that ends cycle u releases the domain from cycle u + 3. Cycle t + 2 is the last
cycle before the reset, and cycle u + 3 the first cycle after it.

A reset pulse on either pin must last at least three clocks. At power-up both
pins must be held low for at least three clocks with ``clk`` running. Until
then the outputs are undefined, and from the first clock after release every
output is known.

In the last cycle before a domain enters reset, the transfers that could leave
a half-cleared value behind are gated:

- before a codec reset, the record offered to the fail log, a pattern counter
  clear and the dictionary access of a command are dropped
- before a register reset, the fail log takes no record

Error events and syndrome drops of the last two cycles before a codec reset
are lost. Nothing else is gated. A stream that opens and a capture that begins
in that cycle behave as in any other cycle, as described below.

Codec reset
~~~~~~~~~~~

``rst_n`` alone resets the codec datapath: front end, decoder, dictionary store
pipeline, sequencer, mask, compactor, syndrome queue and diagnosis decoder. The
stream is abandoned at once: ``chain_shift_en`` drops, the funnel and the
queues empty, and syndromes or records not yet logged are lost. The registers,
the sticky errors, the overflow count and the fail log keep their contents, and
the reset itself sets no error bit. ``tst_ready`` is low while the codec is in
reset, and a stream can open in the first cycle after the reset if ``tst_en``
is high. The pattern counter restarts at 0.

The dictionary contents are kept. Because a write reaches the SRAM a cycle
after its command (see Dictionary store pipeline), a write whose command is
issued in one of the last two cycles before the codec reset may be lost. Its
entry then holds either its old or its new word, never a mix of the two. Every
write issued earlier is kept, and a write whose last data bits were still in
the funnel is lost with the stream.

A capture that begins in the last cycle before the codec reset raises
``occ_capture_req`` in the next cycle, the first cycle of the reset, and its
handshake is completed like any other that the reset finds in progress. No
capture begins while the codec is in reset.

Register reset
~~~~~~~~~~~~~~

``presetn`` alone returns the registers to their reset values and empties the
fail log. A running stream continues with the mode it captured. An APB transfer
in the first cycle after the reset sees the reset values.

Error and overflow events that reach the register block in reset are not
recorded. A syndrome dropped at the queue in cycle p reaches it in cycle p + 1,
so a drop in the last cycle of the reset is the first one counted.
``OVERFLOW`` therefore reads 0 in the first cycle after the reset however many
syndromes were dropped during it, and counts again from then on.

The reset also clears the pop arming of ``LOG_HEAD1``. A ``LOG_HEAD0`` read
before the reset therefore arms nothing after it, and the first ``LOG_HEAD1``
after the reset returns 0 and pops nothing until a ``LOG_HEAD0`` read after the
reset has returned valid = 1, even if records have arrived since.

A stream captures the mode registers as they stand in its open cycle. A stream
that opens in or before the last cycle before the register reset captures the
written values. A stream that opens later, while the domain is in reset or
after it, captures the reset values of every mode field, until software writes
the registers again.

Both resets
~~~~~~~~~~~

The capture handshake is reset only when both pins are low together, through a
synchronizer of its own. If both pins are first sampled low together by the
edge that ends cycle t, ``occ_capture_req`` is low from cycle t + 3, whichever
pin fell first. The overlap must last at least three clocks. Either reset alone
leaves the request and the handshake running. A request withdrawn this way is
not completed, so the clock controller must be reset with the codec. An
acknowledge that is still high afterwards holds off the next capture until it
falls. If the synchronized acknowledge is already high in the first cycle after
the codec reset, which needs ``presetn`` to be released at least two clocks
before ``rst_n``, it also holds off shifts until it falls, as a handshake left
over from a codec reset does, and ``STATUS`` reads state 3 meanwhile.
