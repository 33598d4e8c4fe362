GD on-chip clock controller interface specification
===================================================

The on-chip clock controller, ``gd_occ``, drives the clock and the scan enable
of each clock domain of the image signal processor. In mission mode it passes
every functional clock through unchanged. In test mode it gates the test clock
``clk`` into every domain while the chains shift, and at each capture it gives
every capturing domain a burst of up to four pulses, from the domain's own
functional clock (at speed) or from ``clk`` (slow). It answers the capture
handshake of the codec and of the logic BIST controller, which reach it through
``gd_chain_mux`` as ``occ_capture_req`` and ``occ_capture_ack``.

This document is the reference for the testbench and the Python model. Cycles
are numbered as in the codec specification: a register written at the end of
cycle t shows its new value in cycle t + 1, and cycle t begins with the rising
edge of ``clk`` at time T_t.

Builds
------

The RTL has one parameter, ``NDOM``, the number of domains, 1 to 4. The full
build has ``NDOM`` = 4 (pixel input, core, line buffer and bus domains) and the
reduced build ``NDOM`` = 2. The register map has room for four domains in every
build. Fields of domains at or above ``NDOM`` read 0 and ignore writes. Only
the two builds above are tested.

Ports
-----

``dom_clk_out`` is a clock. ``occ_capture_ack``, ``occ_cond_so`` and ``irq``
leave flops on ``clk``. ``dom_scan_en[d]`` is a flop on ``clk`` ANDed with
``test_mode``. ``pready``, ``prdata`` and ``pslverr`` are decoded from flops
and the APB request in the same cycle. Every other input is sampled on the
rising edge of ``clk``, except ``dom_clk_in``, ``test_mode`` and the two
resets.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - test clock, the codec's clock, 2.78 ns
   * - ``rst_n``
     - in
     - 1
     - control reset, active low
   * - ``presetn``
     - in
     - 1
     - register reset, active low
   * - ``test_mode``
     - in
     - 1
     - 0 mission mode, 1 test mode, static
   * - ``dom_clk_in``
     - in
     - NDOM
     - functional clock of each domain, 100 MHz to 1 GHz, asynchronous
   * - ``dom_clk_out``
     - out
     - NDOM
     - clock of each domain
   * - ``dom_scan_en``
     - out
     - NDOM
     - scan enable of each domain, 1 to shift
   * - ``chain_shift_en``
     - in
     - 1
     - the chains shift at the end of this cycle
   * - ``occ_capture_req``
     - in
     - 1
     - capture request, a flop on ``clk``
   * - ``occ_capture_ack``
     - out
     - 1
     - capture acknowledge
   * - ``occ_cond_si``, ``occ_cond_so``
     - in, out
     - 1, 1
     - head and tail of the condition chain
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot``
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

Clock structure
---------------

Each domain has two clock gates, a fast gate on ``dom_clk_in[d]`` and a slow
gate on ``clk``. Their outputs are ORed, and a static mux on ``test_mode``
selects ``dom_clk_in[d]`` in mission mode and the OR in test mode. A gate is a
latch that is transparent while its clock is low, followed by an AND, so a gate
passes the rising edge that ends a low phase in which its enable was high, and
the whole high phase after it.

The gates, the OR and the mux are the wrappers ``gd_clk_gate``, ``gd_clk_or``
and ``gd_clk_mux``, which are behavioural models in simulation and fixed ASAP7
cells in synthesis (``ICGx1_ASAP7_75t_R``, an OR2, and an inverter with an AO22).
They are the only logic in the clock paths.

We say a gate pulses "at the end of cycle t" when it passes the ``clk`` edge
that begins cycle t + 1. The two gates of a domain are never enabled together:
the fast gate opens only after the slow gate has been closed for at least one
whole ``clk`` cycle, and the slow gate opens only while the fast gate is
reported closed. Outside the two integration cases at the end of this
document, every high and low phase of ``dom_clk_out[d]`` is at least as long
as the shorter half period of ``clk`` and ``dom_clk_in[d]``.

Crossings
~~~~~~~~~

Three levels cross between ``clk`` and each domain clock, each through a
two-flop synchronizer: ``fire`` from the sequencer to the domain's pulse
generator, and ``done`` and ``closed`` back.

In simulation every element has zero delay, so the crossings are exact. A
level that changes at an edge of one clock is seen by an edge of the other
clock only if that edge comes strictly later. For a level X from a domain we
write X_seen(t) for the value that the sequencer acts on in cycle t. It is the
value of X just before time T_(t−1). In the first two cycles after the control
reset ends X_seen reads 0. In silicon a synchronizer can take one more edge of
its own clock, and the bounds below say so.

The pulse generator of a domain counts its own rising edges after a change of
``fire``. When ``fire`` rises at time T_s, number the rising edges of
``dom_clk_in[d]`` strictly after T_s as 1, 2, and so on. Then:

- the generator sees ``fire`` high at edge 2 and starts the burst at edge 3
- slot i (bit i of the domain's condition bits, i = 0 to 3) ends with edge
  4 + i, and ``dom_clk_out[d]`` pulses at that edge when bit i is 1
- the fast gate's enable is low from edge 7, ``closed`` is low from edge 3,
  and ``done`` and ``closed`` are high from edge 8

When ``fire`` falls at time T_u, number the edges strictly after T_u in the
same way. The generator sees ``fire`` low at edge 2 and lowers ``done`` at
edge 3. ``closed`` stays high.

In silicon each of these edges can come one edge later.

If edge k of ``dom_clk_in[d]`` is the first to sample ``rst_n`` high, the
pulse generator is out of reset after edge k + 2 and raises ``closed`` at edge
k + 3, with ``done`` low. ``done`` rises at the end of a burst only if the
generator still sees ``fire`` high then.

``rst_n`` low clears ``closed`` at once, whatever the domain clock does, so a
domain whose clock is stopped never reports closed through a control reset.
When the generator's own synchronizer does not see that reset (its clock was
stopped, or the pulse was too short), the generator counts its quiet edges,
those at which no burst starts and it sees ``fire`` low, also while it
finishes a burst. From the second of two quiet edges in a row on, ``closed``
rises at the first edge that starts no burst and ends no slot, and it follows
the rules above after that. A generator still in reset from an earlier control
reset has missed none, and leaves reset by the rules above. This keeps a
``fire`` that the synchronizer took before the clock stopped from starting a
burst after the domain has been reported closed.

Mission mode
------------

``test_mode`` low is mission mode. ``dom_clk_out[d]`` equals
``dom_clk_in[d]`` edge for edge, and ``dom_scan_en[d]`` is 0, whatever the
resets, the registers and the request do.

The sequencer takes its mode from ``test_mode`` through a two-flop
synchronizer while the control is in reset, and keeps it until the next
control reset. The mode is the value of ``test_mode`` just before T_(t0 − 2),
where t0 is the first cycle out of reset. ``STATUS`` bit 0 shows it. In mission mode the sequencer never
shifts, raises no ``fire`` and keeps every gate closed. Every domain stays
joining with its scan enable flop 0, and no watchdog runs. A request seen in
cycle r is answered without a capture. ``occ_capture_ack`` is high from cycle
r + 1 (so L = 1) and is held until the request falls, and ``ERR`` bit 4 reads
1 from cycle r + 2.

Test mode
---------

Domain service
~~~~~~~~~~~~~~

Each domain is in one of three service states, shown in ``STATUS``.

- Joining. Every domain joins after a control reset. Its slow gate is closed
  and its scan enable is 0. It enters service at the end of the first cycle h
  in which ``closed_seen`` is 1, ``done_seen`` is 0 and ``fire`` is low.
- In service. The domain shifts and takes part in captures.
- Held. The domain's clock was lost (see Watchdog). Its slow gate is closed,
  its scan enable is 0 and it takes part in no capture. It keeps its capture
  fields and its ``fire`` level. It returns to service at the end of the first
  cycle h in which the sequencer is in shift and starts no capture, ``fire``
  is low, ``done_seen`` is 0 and ``closed_seen`` is 1.

A domain that enters or returns to service at the end of cycle h has its scan
enable 1 from cycle h + 1, and its slow gate follows ``chain_shift_en`` from
cycle h + 1.

Shift
~~~~~

The sequencer is in shift from the first cycle after the control reset ends
until it starts a capture, and again after each capture. A cycle t is a shift
cycle when the sequencer is in shift, no domain is joining, ``occ_capture_req``
is low in t and ``chain_shift_en`` is high in t. In a shift cycle the slow gate of every
domain in service pulses at the end of t, and the condition chain shifts at
the end of t. The scan enable of a domain in service and not capturing is 1.

A cycle in which ``chain_shift_en`` is high and which is not a shift cycle
passes no pulse and shifts nothing, and ``ERR`` bit 6 reads 1 from cycle t + 2.
This includes every cycle in which a domain is joining, every cycle in which
the request is high, every cycle of a capture and every cycle in mission mode,
so the chains of all domains stay aligned.

The handshake of a domain is low in cycle t when ``fire`` is low and
``done_seen`` is 0 in t.

Capture sequence
~~~~~~~~~~~~~~~~

The capture starts in the first cycle r in shift in which the request is high,
no domain is joining and the handshake of every domain that is not held is
low. Let q be the first cycle of the current stay in shift from which the
request has been high in every cycle up to r. A request that falls before r
starts nothing, and ``ERR`` bit 5 reads 1 from two cycles after the first
cycle in which it is low. Cycle r is the last cycle of shift. In cycle r
the sequencer copies the settings into its capture registers:

- the order, the settle counts P and Q and the watchdog limit, always
- the capture enable, the slow bit and the four condition bits of each domain
  that is not held. A held domain keeps the fields it has.

The condition bits come from ``COND`` or from the condition chain, as
``CTRL`` bit 1 selects in cycle r. A write whose access phase is r or later
applies from the next capture. The domains that take part are those in
service in cycle r whose copied capture enable is 1.

Then, with P and Q from ``SETTLE``:

1. Pre-capture settle. The scan enable of every taking part domain is 0 from
   cycle r + 1. Cycles r + 1 to r + P pass no pulse.
2. Bursts. The burst phase starts in cycle b = r + P + 1. A domain's burst
   starts in cycle s and ends in cycle e_d.

   - A slow burst runs its slots in cycles s to s + 3. Its slow gate pulses at
     the end of cycle s + i when condition bit i is 1. It ends in e_d = s + 3.
   - An at-speed burst raises ``fire`` from cycle s. Its pulses follow the
     crossing rules above. It ends in the first cycle x ≥ s in which
     ``done_seen`` is 1, e_d = x, and ``fire`` is low from x + 1. If the
     domain is lost first, its burst ends in the cycle it is lost.

   In together order every taking part domain starts in s = b. In staggered
   order they run in index order: the first starts in s = b and each next one
   in the cycle after the previous one ends.
3. Post-capture settle. Let e be the last cycle of the burst phase, the latest
   e_d, or b − 1 when no domain takes part. Cycles e + 1 to e + Q pass no
   pulse.
4. Acknowledge. In cycle A = e + Q + 1 ``occ_capture_ack`` rises, and the scan
   enable of every taking part domain still in service returns to 1.
5. The acknowledge is held until the first cycle c ≥ A in which the request is
   low. It is low from c + 1, and the sequencer is in shift from c + 1.

A domain that does not take part gets no pulse and keeps its scan enable. A
burst of four 0 bits runs its slots or its handshake and gives no pulse.

Order
~~~~~

Within a domain the slots run in bit order. In staggered order each burst ends
before the next domain's burst starts, except for the late pulses of a domain
lost in its burst. In together order the slow domains
pulse at the same ``clk`` edges, so a flop of one slow domain that captures
from another slow domain takes the value from before that edge. The pulses of
an at-speed domain have no specified order against those of any other domain,
slow or at speed, because each ``fire`` crosses at its own clock's phase. The
model predicts the set of pulses of each domain. A flop that captures data
from another domain in a together capture that has an at-speed domain among
the two is unknown, and tests and logic BIST programs mask it. Staggered order is the way to test paths
between domains.

Return to low
~~~~~~~~~~~~~

After ``fire`` falls in cycle x + 1, ``done_seen`` returns to 0 in a cycle y
that follows the crossing rules. The return overlaps the post-capture settle,
the acknowledge and the next shifts. A domain whose handshake is returning
shifts normally, because ``done`` high means its fast gate is closed. A new
capture starts only when the handshake of every domain that is not held is
low, so a request that comes before y waits, and the wait counts in its
latency.

Latency
-------

The latency L of a capture is A − q. ``LATENCY`` reports the L of the last
acknowledged capture. With R the ratio of the domain's period to the ``clk``
period, and ⌊ ⌋ rounding down:

.. list-table::
   :header-rows: 1

   * - interval
     - simulation
     - silicon, at most
   * - L with no wait, when no domain takes part
     - P + Q + 1
     - P + Q + 1
   * - slow burst, s to e_d
     - 3
     - 3
   * - at-speed burst, x − s
     - ⌊7R⌋ + 2 to ⌊8R⌋ + 2
     - ⌊9R⌋ + 3
   * - at-speed burst lost to the watchdog, e_d − s
     - N
     - N
   * - return to low, y − (x + 1)
     - ⌊2R⌋ + 2 to ⌊3R⌋ + 2
     - ⌊4R⌋ + 3

So a capture with no wait has L = P + Q + 1 + (e − b + 1), where the burst
phase e − b + 1 is the longest burst in together order and the sum of the
bursts (slow bursts 4, at-speed bursts x − s + 1) in staggered order.

L here is the acknowledge latency, not the codec's chain length. The codec
completes its handshake six cycles after the acknowledge rises, so its capture
window must be W ≥ L + 7, where L includes the wait for the return to low of
the previous capture. The logic BIST controller's 4,096-clock limit is met the
same way, counted from its own capture point. With the full build's reset settings (every domain
at speed, bits 0011, P = Q = 4) and every domain at 100 MHz, R = 3.6, L is 37
to 40 in together order and 121 to 133 in staggered order in simulation, and
at most 45 and 153 in silicon. The return to low then ends at most 8 cycles
after A in simulation and 13 in silicon. In general the return of the last
at-speed burst ends at most ⌊3R⌋ + 2 − Q cycles after A in simulation and
⌊4R⌋ + 3 − Q in silicon, so a capture requested sooner than that after the
previous acknowledge waits for it.

Condition chain
---------------

The condition chain has ``NDOM`` × 4 flops on ``clk``, ``cond[NDOM·4−1:0]``.
At the end of a shift cycle it takes ``cond`` = {``occ_cond_si``,
``cond[NDOM·4−1:1]``}, and ``occ_cond_so`` is ``cond[0]``. It holds in every
other cycle, through every capture and slow burst, so ATPG and the models treat
its flops as cells that hold in capture. After a load of ``NDOM`` × 4 shifts,
the bit shifted in first is ``cond[0]``. Condition bit i of domain d is
``cond[4d + i]``, in the same place as in ``COND``. The control reset clears
it.

Watchdog
--------

The watchdog of a domain waits for one of three things:

- in an at-speed burst, from cycle s, for ``done_seen`` to be 1
- after ``fire`` falls, from cycle x + 1, for ``done_seen`` to be 0
- while joining, from the first cycle after the control reset, for the
  condition that ends joining

If a wait begins in cycle u and the condition is false in every cycle from u
to u + N, where N is the watchdog limit of the capture registers (255 after a
control reset), the domain is lost in cycle u + N. A held domain is never lost
again. N must be at least ⌊9R⌋ + 3 for the slowest domain clock (35 at
100 MHz), or a domain whose clock runs can be lost. When a domain is lost in cycle t:

- it is held from cycle t + 1 and its slow gate is closed from t + 1
- ``ERR`` bit d reads 1 from cycle t + 2
- if its scan enable is 1 in cycle t, it is 0 from cycle t + 2, one cycle
  after the slow gate closes, so that it never changes at a shift edge,
  unless the domain returns to service at the end of cycle t + 1, which
  keeps it 1
- if it is in an at-speed burst, that burst ends in cycle t, and the capture
  goes on without it

A held domain keeps ``fire`` high until ``done_seen`` is 1 and lowers it in
the next cycle, as in any burst. A burst that it finishes late lands while
its scan enable is 0, so it captures and never shifts. It returns to service
as given under Domain service, which needs its clock to run.

Errors
------

Each error sets a sticky bit in ``ERR``. Software clears a bit by writing 1.
The event of cycle t reaches ``ERR`` at the end of cycle t + 1, and a clear
whose access phase is t + 1 leaves the bit set. An event
of cycle t reads in ``ERR`` from cycle t + 2, and is lost if the register
domain is in reset in cycle t + 1. An event of the last cycle before a control
reset is still recorded. Errors are detected only while the control
is out of reset.

.. list-table::
   :header-rows: 1

   * - bit
     - error
     - event cycle t
     - outcome
   * - 0 to 3
     - clock lost, domain d
     - the cycle the domain is lost
     - the domain is held
   * - 4
     - request in mission mode
     - r
     - acknowledged with no pulse and no scan enable change
   * - 5
     - request lost
     - the first cycle w from r + 1 to A − 1 in which the request is low, the
       first cycle in which a request that waited for r is low, or t0 for a
       request cut by a control reset
     - a capture that started runs to its end and restores the scan enables,
       no acknowledge is raised, ``CAPTURES`` and ``LATENCY`` do not change,
       and the sequencer is in shift from cycle A. A request cut by a control
       reset is acknowledged without a capture
   * - 6
     - ``chain_shift_en`` outside shift
     - every cycle with ``chain_shift_en`` high that is not a shift cycle
     - no pulse and no condition chain shift
   * - 7
     - ``test_mode`` differs from the mode
     - every cycle in which the synchronized pin differs from the mode
     - none, and the mux follows the pin, so the clocks are not protected

Registers
---------

Addresses are byte addresses. ``paddr[1:0]`` are ignored. Bits not listed
read 0. ``pready`` is always high, so every transfer takes two cycles.
``pstrb`` selects the byte lanes written. A transfer completes with PSLVERR,
reads 0 and changes nothing when its address is not listed, when it writes a
read-only register, or when its access phase finds the register domain in
reset.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - [7:0] version (0x10), [10:8] NDOM
   * - 0x004
     - ``CTRL``
     - RW
     - [0] staggered order (0), [1] condition bits from the chain (0)
   * - 0x008
     - ``DOMAIN``
     - RW
     - [3:0] capture enable per domain (1 for each domain below NDOM), [11:8]
       slow burst per domain (0)
   * - 0x00C
     - ``COND``
     - RW
     - [4d + 3 : 4d] condition bits of domain d (0011 for each domain below
       NDOM)
   * - 0x010
     - ``SETTLE``
     - RW
     - [3:0] P − 1 (3), [11:8] Q − 1 (3)
   * - 0x014
     - ``LIMIT``
     - RW
     - [7:0] watchdog limit N in ``clk`` cycles (255)
   * - 0x018
     - ``STATUS``
     - RO
     - [0] test mode, [1] busy, [2] ``occ_capture_ack``, [7:4] held per
       domain, [11:8] joining per domain, [15:12] scan enable flop per domain
   * - 0x01C
     - ``ERR``
     - W1C
     - [3:0] clock lost per domain, [4] request in mission mode, [5] request
       lost, [6] shift outside shift, [7] mode mismatch (all 0)
   * - 0x020
     - ``IRQ_EN``
     - RW
     - [7:0] interrupt enable per ``ERR`` bit (0), every bit writable in
       every build
   * - 0x024
     - ``IRQ_STATUS``
     - RO
     - [7:0] ``ERR`` AND ``IRQ_EN``
   * - 0x028
     - ``CAPTURES``
     - RO
     - [31:0] acknowledges, modulo 2^32 (0)
   * - 0x02C
     - ``LATENCY``
     - RO
     - [15:0] L of the last acknowledged capture, saturating at 65,535 (0)
   * - 0x030
     - ``LAST_COND``
     - RO
     - [15:0] condition bits of each domain's capture fields after the last
       capture start (0)

A read whose access phase is cycle t returns the values of cycle t, and a
write with access phase t changes its register at the end of t. ``STATUS``
reads the sequencer's flops. Its mode bit is 0 while the control is in reset.
Busy is high from cycle r + 1 to c, or to A − 1 after a withdrawn request, in
mission mode from r + 1 to c, and for a request cut by a control reset from
t0 + 1 to c. Bits [15:12] are the scan enable flops before the AND with
``test_mode``.

``CAPTURES`` and ``LATENCY`` change with an acknowledge rising in cycle A and
read the new values from A + 2. ``CAPTURES`` counts every acknowledge, those of
mission mode and of a request cut by a control reset included, with L = 1.
``LAST_COND`` reads the capture fields copied in cycle r from r + 2, held
domains with the bits they kept, and these two kinds of acknowledge change no
``LAST_COND``. The same rule as for errors applies in a register reset.

``irq`` is high in cycle t + 1 when a bit of ``IRQ_STATUS`` is set in cycle t,
and low while the register domain is in reset.

Resets
------

Both resets are asserted and released through synchronizers. If the edge that
ends cycle t is the first to sample a reset pin low, its domain is in reset
from cycle t + 3. If the edge that ends cycle t is the first to sample it high,
the domain is out of reset from cycle t + 3. Each domain's pulse generator
takes ``rst_n`` through its own synchronizer on ``dom_clk_in[d]`` in the same
way, counted in that clock's edges. ``rst_n`` must stay low for at least four
cycles of ``clk`` and of every running domain clock, which is 15 cycles of
``clk`` with a domain at 100 MHz. A pulse generator that misses a shorter
reset goes on as one whose clock stopped through the reset.

Control reset alone
~~~~~~~~~~~~~~~~~~~

``rst_n`` resets the sequencer, the condition chain, the capture registers and
each pulse generator. While the control is in reset ``occ_capture_ack`` is
low, every scan enable is 0, every slow gate is closed, ``fire`` is low and no
request is seen. A capture in progress ends. Slow pulses can still pass at the
end of cycle t + 1 and none after, so every slow gate is closed in the cycle
before the scan enables fall. The fast gate of a
domain whose clock runs passes at most the two edges after the first edge
that samples ``rst_n`` low, and fewer when the control reset has already
cleared the domain's condition bits. The pulses still to come in its burst
are lost. A domain whose clock is stopped through the reset cannot report
closed, so it is lost while joining unless its clock runs again within the
watchdog limit. The rest of its generator is not reset until its clock runs,
and it keeps its state, including a ``fire`` that its synchronizer had taken.
When its clock runs again it finishes a burst it had started, or starts one
for such a ``fire``, with the condition bits it then reads, which are 0 after
the reset, so at most the one pulse already enabled when the clock stopped
passes, and ``done`` stays low. A generator whose clock stops after its
synchronizer has sampled ``rst_n`` low is reset by its first edges after the
clock restarts. After any reset a generator starts a burst whenever it sees
``fire`` high with ``done`` low. The registers, ``ERR``, ``CAPTURES``,
``LATENCY`` and ``LAST_COND`` keep their values.

A capture request that is high in the last cycle of the control reset and
still high in t0 was cut by it. In test mode it is acknowledged without a
capture, with the acknowledge high from cycle t0 + 1 until the request falls
and L = 1, and ``ERR`` bit 5 reads 1 from t0 + 2, so a requester that was not
reset completes its handshake and software sees that its capture was lost. A
request that rises in t0 or later is captured as usual.

In the first cycle t0 after the reset every domain is joining, the sequencer
is in shift (or idle in mission mode) and its capture registers hold their
reset values: together order, every domain's capture enable, slow bit and
condition bits 0, and the limit 255. A request that is high in t0 has q = t0 and starts
its capture when every domain has joined or been lost.

Register reset alone
~~~~~~~~~~~~~~~~~~~~

``presetn`` returns every register to its reset value. A capture in progress
continues with the settings it copied, and only ``rst_n`` ends a capture. An
APB transfer in the first cycle after the reset sees the reset values.

Requests that meet
------------------

- A settings write and a capture start: a write whose access phase is r
  applies from the next capture.
- A request and ``chain_shift_en`` in one cycle: no pulse, ``ERR`` bit 6.
- A held domain's return and a capture start in one cycle: the domain stays
  held through that capture and returns after it.
- A wait of the watchdog and its condition in cycle u + N: the condition wins
  and the domain is not lost.
- A request that falls and rises again before A: the capture is withdrawn, and
  a request still high in cycle A has q = A.
- An error event of cycle t and a clear with access phase t + 1: the bit stays
  set.

Integration
-----------

- ``test_mode`` changes only while ``rst_n`` is asserted and the domains' own
  logic is in reset, and at least three ``clk`` cycles before ``rst_n`` is
  released. The mux then switches at an arbitrary time and can
  shorten one pulse of each domain clock.
- ``chain_shift_en`` reaches the slow gates through gates only, so a codec or
  controller reset asserted while it is high can cut one shift pulse short.
  The scan state of the aborted stream is lost in any case.
- ``rst_n`` is asserted at power-on and whenever the codec's capture handshake
  is reset (both codec resets together), because a request that the codec
  withdraws is never acknowledged. A request that falls in the cycle in which
  the control reset begins sets no error. A requester's reset that leaves its
  request high, such as the logic BIST controller's ``rst_n`` alone, leaves
  the capture running, and it is acknowledged as usual.
- ``occ_capture_req``, ``chain_shift_en`` and ``occ_cond_si`` come from flops
  on ``clk``. The condition chain is stitched into one codec chain, with
  ``occ_cond_si`` from the chain's head and ``occ_cond_so`` into its next
  cell.
