import bisect
import copy
from dataclasses import dataclass, field

# TIME BASE
CLK_PERIOD = 2780
CLK_HALF = 1390
CLK_START = 10000
EDGE_OFFSET = 5  # every domain edge time is 5 modulo 10 ps
FOREVER = 1 << 62

# BUILD SIZES
DOM_MAX = 4
SLOTS = 4
VERSION = 0x10

# RESET VALUES
COND_RESET = 0b0011
SETTLE_RESET = 3
LIMIT_RESET = 255
LATENCY_MAX = 0xFFFF

# ERRORS
ERR_LOST = 0
ERR_MISSION = 4
ERR_REQUEST = 5
ERR_SHIFT = 6
ERR_MODE = 7

# REGISTER MAP
REGS = {
    "ID": 0x000,
    "CTRL": 0x004,
    "DOMAIN": 0x008,
    "COND": 0x00C,
    "SETTLE": 0x010,
    "LIMIT": 0x014,
    "STATUS": 0x018,
    "ERR": 0x01C,
    "IRQ_EN": 0x020,
    "IRQ_STATUS": 0x024,
    "CAPTURES": 0x028,
    "LATENCY": 0x02C,
    "LAST_COND": 0x030,
}
REG_NAMES = {address: name for name, address in REGS.items()}
REG_FIELDS = {"CTRL": "ctrl", "DOMAIN": "domain", "COND": "cond", "SETTLE": "settle", "LIMIT": "limit",
              "IRQ_EN": "irq_en"}
READ_ONLY = {"ID", "STATUS", "IRQ_STATUS", "CAPTURES", "LATENCY", "LAST_COND"}

# OUTPUT MASK BITS
MASK_ACK = 1 << 0
MASK_SCAN = 1 << 1
MASK_COND_SO = 1 << 2
MASK_IRQ = 1 << 3
MASK_READ = 1 << 4
MASK_READY = 1 << 5
MASK_WRITE = 1 << 6

# SERVICE STATES
JOIN = "join"
SERVICE = "service"
HELD = "held"


class ModelError(Exception):
    pass


def clk_edge(t):
    return CLK_START + CLK_PERIOD * t


# LATENCY BOUNDS
def ratio_floor(k, period):
    return (k * period) // CLK_PERIOD


def burst_bounds(period):
    """x - s of an at-speed burst: simulation min, max and silicon max."""
    return ratio_floor(7, period) + 2, ratio_floor(8, period) + 2, ratio_floor(9, period) + 3


def watchdog_minimum(period):
    """Smallest watchdog limit N that never loses a domain whose clock runs at this period."""
    return ratio_floor(9, period) + 3


def return_bounds(period):
    """y - (x + 1) of the return to low: simulation min, max and silicon max."""
    return ratio_floor(2, period) + 2, ratio_floor(3, period) + 2, ratio_floor(4, period) + 3


def burst_length_bounds(slow, period):
    if slow:
        return 4, 4, 4
    low, high, silicon = burst_bounds(period)
    return low + 1, high + 1, silicon + 1


def latency_bounds(pre, post, domains, staggered):
    """L with no wait for settle counts P, Q and domains given as (slow, period) of every
    taking part domain. Returns simulation min, max and silicon max."""
    base = pre + post + 1
    if not domains:
        return base, base, base
    lengths = [burst_length_bounds(slow, period) for slow, period in domains]
    if staggered:
        return tuple(base + sum(item[k] for item in lengths) for k in range(3))
    return tuple(base + max(item[k] for item in lengths) for k in range(3))


def return_end_bounds(post, period):
    """Cycles from A to the end of the return to low, y - A, of the last at-speed domain."""
    low, high, silicon = return_bounds(period)
    return low - post, high - post, silicon - post


# DOMAIN CLOCK
class Clock:
    """Edge source of one dom_clk_in, generated lazily so that stops can be armed from events."""

    def __init__(self, period, first_edge, stops=()):
        if period % 20 or not 1000 <= period <= 10000:
            raise ModelError(f"period {period} ps is not a multiple of 20 from 1000 to 10000")
        if first_edge % 10 != EDGE_OFFSET or first_edge <= 0:
            raise ModelError(f"first edge {first_edge} ps is not 5 modulo 10")
        self.period = period
        self.half = period // 2
        self.level = 0
        self.next_time = first_edge
        self.stops = sorted([list(stop) for stop in stops])
        for start, end in self.stops:
            if end % 10 != EDGE_OFFSET or end <= start:
                raise ModelError(f"stop {start} to {end} does not end 5 modulo 10 after its start")
        self.transitions = [(0, 0)]
        self.falls = []
        self.stop_after = None  # (time, level, restart delay) of a stop armed by time

    def _static_stop(self, time):
        for start, end in self.stops:
            if start <= time < end:
                return end
        return None

    def peek(self):
        return self.next_time

    def advance(self):
        time = self.next_time
        self.level ^= 1
        self.transitions.append((time, self.level))
        if not self.level:
            self.falls.append(time)
        following = time + self.half
        restart = self._static_stop(following)
        if restart is not None:
            following = restart
        if self.stop_after is not None:
            at, level, delay = self.stop_after
            if time >= at and self.level == level:
                self.stop_after = None
                following = FOREVER if delay is None else time + delay
        self.next_time = following
        return time, self.level

    def hold(self, delay):
        """Stop right after the transition just made, restarting delay ps later."""
        last = self.transitions[-1][0]
        self.next_time = FOREVER if delay is None else last + delay

    def hold_after_next(self, delay):
        """Make one more transition, then stop."""
        self.stop_after = (self.next_time, self.level ^ 1, delay)

    def stops_between(self, begin, end):
        """True when the clock makes no transition for longer than its half period in the span."""
        times = [time for time, _ in self.transitions if begin <= time < end] + [self.next_time]
        return any(later - earlier > self.half for earlier, later in zip(times, times[1:]))

    def falling_after(self, time):
        index = bisect.bisect_right(self.falls, time)
        return self.falls[index] if index < len(self.falls) else None


# PULSE GENERATOR
class PulseGen:
    def __init__(self):
        self.sync = [None, None, None]
        self.reset()
        self.known = False  # until its reset synchronizer first reads 0

    def reset(self):
        self.known = True
        self.optional = 0
        self.fire1 = 0
        self.fire2 = 0
        self.state = "idle"
        self.count = 0
        self.fast_en = 0
        self.done = 0
        self.closed = 0
        self.stale = False  # rst_n went low and this generator has not been reset since
        self.clean = 0  # edges in a row with no burst start and fire seen low

    def in_reset(self):
        return self.sync[2] == 0

    def clear_closed(self):
        self.closed = 0
        self.stale = True
        self.clean = 0


@dataclass
class Burst:
    domain: int
    cond: int
    edges: list = field(default_factory=list)  # rising edges 3 to 8 of the burst
    passes: list = field(default_factory=list)


# SEQUENCER STATE
class Seq:
    def __init__(self, ndom):
        self.ndom = ndom
        self.mode_sync = [None, None]
        self.mode = None
        self.reset()

    def reset(self):
        ndom = self.ndom
        self.phase = "shift"
        self.count = 0
        self.q = None
        self.withdrawn = False
        self.cut = 0  # request high in the last cycle of the control reset
        self.ack = 0
        self.ack_cycle = None
        self.latency = 0
        self.busy = 0
        self.staggered = 0
        self.pre = SETTLE_RESET + 1
        self.post = SETTLE_RESET + 1
        self.limit = LIMIT_RESET
        self.cap_enable = [0] * ndom
        self.cap_slow = [0] * ndom
        self.cap_cond = [0] * ndom
        self.chain = 0
        self.svc = [JOIN] * ndom
        self.scan = [0] * ndom
        self.scan_drop = [False] * ndom
        self.fire = [0] * ndom
        self.part = [False] * ndom
        self.burst = [None] * ndom  # None, "slow", "run"
        self.slot = [0] * ndom
        self.start = [None] * ndom
        self.queue = []
        self.wait = [None] * ndom  # (kind, first cycle)
        self.done_sync = [[0, 0] for _ in range(ndom)]
        self.closed_sync = [[0, 0] for _ in range(ndom)]

    def clone(self):
        return copy.deepcopy(self)


class Regs:
    def __init__(self, ndom):
        self.ndom = ndom
        self.reset()

    def reset(self):
        ndom = self.ndom
        full = (1 << ndom) - 1
        self.ctrl = 0
        self.domain = full
        self.cond = sum(COND_RESET << (SLOTS * d) for d in range(ndom))
        self.settle = SETTLE_RESET | SETTLE_RESET << 8
        self.limit = LIMIT_RESET
        self.err = 0
        self.irq_en = 0
        self.captures = 0
        self.latency = 0
        self.last_cond = 0
        self.irq = 0

    def field_masks(self):
        ndom = self.ndom
        full = (1 << ndom) - 1
        return {
            "CTRL": 0x3,
            "DOMAIN": full | full << 8,
            "COND": (1 << (SLOTS * ndom)) - 1,
            "SETTLE": 0xF0F,
            "LIMIT": 0xFF,
            "IRQ_EN": 0xFF,
            "ERR": 0xF0 | full,
        }


@dataclass
class Pins:
    rst_n: int = 1
    presetn: int = 1
    test_mode: int = 1
    req: int = 0
    shift: int = 0
    si: int = 0
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0


@dataclass
class Outputs:
    mask: int = 0
    ack: int = 0
    scan: int = 0
    cond_so: int = 0
    irq: int = 0
    pslverr: int = 0
    prdata: int = 0


class Occ:
    def __init__(self, ndom, clocks):
        if ndom not in (1, 2, 3, 4):
            raise ModelError(f"ndom {ndom}")
        if len(clocks) != ndom:
            raise ModelError(f"{len(clocks)} clocks for {ndom} domains")
        self.ndom = ndom
        self.clocks = clocks
        self.pulse = [PulseGen() for _ in range(ndom)]
        self.seq = Seq(ndom)
        self.regs = Regs(ndom)
        self.t = 0
        self.pins = []
        self.ctl_reset = []  # per cycle, None while unknown
        self.reg_reset = []
        self.known = False
        self.reg_known = False
        self.slow_pulses = [[] for _ in range(ndom)]  # cycles t whose end the slow gate passes
        self.fast_passes = [[] for _ in range(ndom)]  # rising edge times the fast gate passes
        self.optional_passes = [[] for _ in range(ndom)]
        self.pulse_known_at = [None] * ndom
        self.ctl_known_cycle = None
        self.pending_events = {}  # register events due at the end of a cycle
        self.events = []  # (cycle, text)
        self.notes = []  # (cycle, kind, data) for the case writer and tests
        self.bursts = []
        self.open_burst = [None] * ndom
        self.armed_stop = [None] * ndom
        self.reset_stop = [None] * ndom  # (level, restart delay) at the next rst_n fall
        self.fire_stop = [None] * ndom  # stop at a rising edge counted from the next fire rise
        self.captures = []

    # EVENTS
    def event(self, cycle, text, kind=None, data=None):
        self.events.append((cycle, text))
        if kind:
            self.notes.append((cycle, kind, data))

    def notes_of(self, kind, since=0):
        return [(cycle, data) for cycle, name, data in self.notes if name == kind and cycle >= since]

    # RESET SYNCHRONIZERS ON CLK
    def _in_reset(self, history, t):
        if t < 3:
            return None
        return history[t - 3] == 0

    # DOMAIN EDGES
    def _domain_edges(self, d, until, pins, fire, cond, cycle):
        clock = self.clocks[d]
        while clock.peek() < until:
            time, level = clock.advance()
            if level == 1:
                self._rising(d, time, pins, fire, cond, cycle)

    def _rising(self, d, time, pins, fire, cond, cycle):
        gen = self.pulse[d]

        # fast gate passes the edge on the latched enable
        if gen.known and gen.fast_en:
            self.fast_passes[d].append(time)
            if self.open_burst[d] is not None:
                self.open_burst[d].passes.append(time)
            if gen.optional:
                self.optional_passes[d].append(time)
        gen.optional = max(gen.optional - 1, 0)

        if gen.known and not gen.in_reset():
            self._pulse_step(d, gen, time, fire, cond, cycle)

        # The two edges after the first edge that samples rst_n low may pass or not.
        if gen.known and gen.sync[0] == 1 and not pins.rst_n:
            gen.optional = 2
            if self.reset_stop[d] is not None:
                self._stop_now(d, cycle, *self.reset_stop[d])
                self.reset_stop[d] = None
        self._stop_after_fire(d, fire, cycle)
        gen.sync = [pins.rst_n, gen.sync[0], gen.sync[1]]
        if gen.sync[2] == 0:
            if not gen.known and self.pulse_known_at[d] is None:
                self.pulse_known_at[d] = time
            if gen.known and gen.state == "burst" and self.open_burst[d] is not None:
                self.event(cycle, f"burst {d} cut by reset", "cut", d)
                self.open_burst[d] = None
            gen.reset()

        # raw rst_n holds closed low
        if not pins.rst_n:
            gen.clear_closed()

    def _pulse_step(self, d, gen, time, fire, cond, cycle):
        fire2 = gen.fire2
        gen.fire2 = gen.fire1
        gen.fire1 = fire
        burst = self.open_burst[d]
        starts = gen.state == "idle" and fire2

        if gen.state == "idle":
            if fire2:
                gen.state = "burst"
                gen.count = 0
                gen.fast_en = cond & 1
                gen.closed = 0
                burst = Burst(d, cond, [time])
                self.open_burst[d] = burst
                self.bursts.append(burst)
                self.event(cycle, f"slot {d} 0", "slot", (d, 0))
                self._stop_at_slot(d, 0, cycle)
        elif gen.state == "burst":
            gen.count += 1
            if burst is not None:
                burst.edges.append(time)
            if gen.count <= 3:
                gen.fast_en = cond >> gen.count & 1
                self.event(cycle, f"slot {d} {gen.count}", "slot", (d, gen.count))
            elif gen.count == 4:
                gen.fast_en = 0
            else:
                # done rises only while the generator still sees fire, so a burst that a
                # control reset met ends with done low
                self.open_burst[d] = None
                if fire2:
                    gen.done = 1
                    gen.state = "done"
                else:
                    gen.state = "idle"
            self._stop_at_slot(d, gen.count, cycle)
        elif gen.state == "done":
            if not fire2:
                gen.done = 0
                gen.state = "idle"

        if gen.state != "burst" and not gen.stale:
            gen.closed = 1

        # Count clean edges only while no reset waits in the synchronizer. A generator that sampled
        # rst_n low before its clock stopped is reset by its next edges and goes by edge k + 3.
        if gen.stale and 0 not in gen.sync:
            gen.clean = 0 if starts or gen.fire2 else gen.clean + 1
            if gen.clean >= 2:
                gen.stale = False
                self.event(cycle, f"generator {d} clean", "clean", d)

    def _stop_at_slot(self, d, count, cycle):
        # A stop armed for slot i waits for the next burst and acts at the edge ending the slot,
        # edge 4 + i, where the count becomes i + 1.
        armed = self.armed_stop[d]
        if armed is None:
            return
        if count == 0:
            armed["active"] = True
        if armed["active"] and count == armed["slot"] + 1:
            self.armed_stop[d] = None
            self._stop_now(d, cycle, armed["level"], armed["delay"])

    def _stop_now(self, d, cycle, level, delay):
        # called at a rising edge, so a stop low waits for the next fall
        self.event(cycle, f"clock {d} stops {'high' if level else 'low'}", "stop", d)
        if level:
            self.clocks[d].hold(delay)
        else:
            self.clocks[d].hold_after_next(delay)

    def arm_stop(self, d, slot, level, delay):
        self.armed_stop[d] = {"slot": slot, "level": level, "delay": delay, "active": False}

    def arm_reset_stop(self, d, level, delay):
        self.reset_stop[d] = (level, delay)

    def _stop_after_fire(self, d, fire, cycle):
        # edges are counted from a rise of fire seen after the stop was armed
        armed = self.fire_stop[d]
        if armed is None:
            return
        if not fire:
            armed["low"] = True
            armed["count"] = 0
            return
        if not armed["low"]:
            return
        armed["count"] += 1
        if armed["count"] == armed["edges"]:
            self.fire_stop[d] = None
            self._stop_now(d, cycle, armed["level"], armed["delay"])

    def arm_fire_stop(self, d, edges, level, delay):
        self.fire_stop[d] = {"edges": edges, "level": level, "delay": delay, "low": False, "count": 0}

    # ONE CLK CYCLE
    def step(self, pins):
        t = self.t
        self.pins.append(pins)
        ctl_reset = self._in_reset([p.rst_n for p in self.pins], t)
        reg_reset = self._in_reset([p.presetn for p in self.pins], t)
        self.ctl_reset.append(ctl_reset)
        self.reg_reset.append(reg_reset)
        seq = self.seq
        regs = self.regs

        # asynchronous assertion
        if ctl_reset:
            seq.reset()
            if not self.known:
                self.ctl_known_cycle = t
            self.known = True
        if reg_reset:
            regs.reset()
            self.reg_known = True
        if ctl_reset is None:
            seq.mode_sync = [pins.test_mode, seq.mode_sync[0]]

        outputs = self._outputs(t, pins, ctl_reset, reg_reset)

        # The raw rst_n clears closed right after the clk edge, before any domain edge of the
        # cycle, whatever the domain clock does.
        if not pins.rst_n:
            for gen in self.pulse:
                gen.clear_closed()

        # domain edges of this cycle
        until = clk_edge(t + 1)
        for d in range(self.ndom):
            fire = seq.fire[d] if self.known and not ctl_reset else 0
            cond = seq.cap_cond[d]
            self._domain_edges(d, until, pins, fire, cond, t)

        # sequencer and registers at the end of the cycle
        if self.known:
            reg_events, slow = self._seq_cycle(t, pins, ctl_reset)
        else:
            reg_events, slow = {}, [False] * self.ndom

        # Drop slow pulses at the end of the cycle before the control reset. The slow gates
        # close a cycle ahead of the scan enables while the sequencer still runs.
        closing = t >= 2 and self.pins[t - 2].rst_n == 0
        for d in range(self.ndom):
            if slow[d] and not closing:
                self.slow_pulses[d].append(t)
        self._regs_cycle(t, pins, reg_reset, reg_events)

        self.t += 1
        return outputs

    def _status(self, ctl_reset):
        seq = self.seq
        if ctl_reset:
            return sum(1 << (8 + d) for d in range(self.ndom))
        value = seq.mode | seq.busy << 1 | seq.ack << 2
        for d in range(self.ndom):
            value |= (seq.svc[d] == HELD) << (4 + d)
            value |= (seq.svc[d] == JOIN) << (8 + d)
            value |= seq.scan[d] << (12 + d)
        return value

    def read_value(self, name, ctl_reset):
        regs = self.regs
        if name == "ID":
            return VERSION | self.ndom << 8
        if name == "CTRL":
            return regs.ctrl
        if name == "DOMAIN":
            return regs.domain
        if name == "COND":
            return regs.cond
        if name == "SETTLE":
            return regs.settle
        if name == "LIMIT":
            return regs.limit
        if name == "STATUS":
            return self._status(ctl_reset)
        if name == "ERR":
            return regs.err
        if name == "IRQ_EN":
            return regs.irq_en
        if name == "IRQ_STATUS":
            return regs.err & regs.irq_en
        if name == "CAPTURES":
            return regs.captures
        if name == "LATENCY":
            return regs.latency
        return regs.last_cond

    def _apb(self, pins, reg_reset):
        """Response of an access phase: (error, read data, register name or None)."""
        name = REG_NAMES.get(pins.paddr & 0xFFC)
        if reg_reset or name is None or (pins.pwrite and name in READ_ONLY):
            return 1, 0, None
        if pins.pwrite:
            return 0, 0, name
        return 0, self.read_value(name, self.ctl_reset[-1]), name

    def _outputs(self, t, pins, ctl_reset, reg_reset):
        out = Outputs()
        seq = self.seq
        if self.known:
            out.mask |= MASK_ACK | MASK_SCAN | MASK_COND_SO | MASK_READY
            out.ack = seq.ack
            out.scan = sum(seq.scan[d] << d for d in range(self.ndom)) if pins.test_mode else 0
            out.cond_so = seq.chain & 1
        if self.reg_known:
            out.mask |= MASK_IRQ
            out.irq = self.regs.irq
            if pins.psel and pins.penable:
                error, data, _ = self._apb(pins, reg_reset)
                out.mask |= MASK_WRITE if pins.pwrite else MASK_READ
                out.pslverr = error
                out.prdata = 0 if pins.pwrite else data
        return out

    # SEQUENCER
    def _seq_cycle(self, t, pins, ctl_reset):
        seq = self.seq
        ndom = self.ndom
        events = {}
        slow = [False] * ndom

        if ctl_reset:
            seq.mode = seq.mode_sync[1]
            seq.mode_sync = [pins.test_mode, seq.mode_sync[0]]
            seq.cut = pins.req
            self._sample_seen(seq, t)
            return events, slow

        now = seq
        seq = now.clone()  # next state, built from now
        done_seen = [now.done_sync[d][1] for d in range(ndom)]
        closed_seen = [now.closed_sync[d][1] for d in range(ndom)]
        err = 0

        if now.mode_sync[1] != now.mode:
            err |= 1 << ERR_MODE

        if now.ack and now.ack_cycle == t:
            self.event(t, f"ack {now.latency}", "ack", (t, now.latency))
            self.pending_events.setdefault(t + 1, {})["ack"] = now.latency

        if now.mode == 0:
            err |= self._mission_cycle(t, pins, now, seq)
        else:
            err |= self._test_cycle(t, pins, now, seq, done_seen, closed_seen, slow)

        if err:
            events["err"] = err
            for bit in range(8):
                if err >> bit & 1:
                    self.event(t, f"error {bit}", "error", bit)
        seq.mode_sync = [pins.test_mode, now.mode_sync[0]]
        self._sample_seen(seq, t)
        self.seq = seq
        return events, slow

    def _sample_seen(self, seq, t):
        for d in range(self.ndom):
            gen = self.pulse[d]
            done = gen.done if gen.known else 0
            closed = gen.closed if gen.known else 0
            if self.ctl_reset[t]:
                seq.done_sync[d] = [0, 0]
                seq.closed_sync[d] = [0, 0]
            else:
                seq.done_sync[d] = [done, seq.done_sync[d][0]]
                seq.closed_sync[d] = [closed, seq.closed_sync[d][0]]

    def _mission_cycle(self, t, pins, now, seq):
        err = 0
        seq.cut = 0
        if pins.shift:
            err |= 1 << ERR_SHIFT
        if now.phase in ("shift", "idle"):
            seq.phase = "idle"
            if pins.req:
                err |= 1 << ERR_MISSION
                seq.ack = 1
                seq.ack_cycle = t + 1
                seq.latency = 1
                seq.busy = 1
                seq.phase = "mission_ack"
                self.event(t, "mission request", "mission", t)
        elif now.phase == "mission_ack":
            if not pins.req:
                seq.ack = 0
                seq.busy = 0
                seq.phase = "idle"
        return err

    def _test_cycle(self, t, pins, now, seq, done_seen, closed_seen, slow):
        ndom = self.ndom
        err = 0

        # request cut by the control reset, still high in the first cycle after it
        cut = now.cut and pins.req
        in_shift = now.phase == "shift" and not cut
        if now.cut:
            seq.cut = 0
        if cut:
            seq.ack = 1
            seq.ack_cycle = t + 1
            seq.latency = 1
            seq.busy = 1
            seq.phase = "ack"
            err |= 1 << ERR_REQUEST
            self.event(t, "request cut by reset", "cut_request", t)

        # shift
        joining = JOIN in now.svc
        shift_cycle = in_shift and not joining and not pins.req and pins.shift
        if pins.shift and not shift_cycle:
            err |= 1 << ERR_SHIFT
        if shift_cycle:
            for d in range(ndom):
                if now.svc[d] == SERVICE:
                    slow[d] = True
            width = SLOTS * ndom
            seq.chain = now.chain >> 1 | pins.si << (width - 1)

        # capture start
        start = False
        if in_shift and pins.req:
            if now.q is None:
                seq.q = t
            handshakes_low = all(now.svc[d] == HELD or (not now.fire[d] and not done_seen[d])
                                 for d in range(ndom))
            start = handshakes_low and not joining
        elif in_shift and now.q is not None:
            seq.q = None
            err |= 1 << ERR_REQUEST
            self.event(t, "request lost before its capture", "lost_request", t)

        # service and watchdog
        for d in range(ndom):
            if now.scan_drop[d]:
                seq.scan[d] = 0
                seq.scan_drop[d] = False
            if now.svc[d] == HELD:
                if now.fire[d] and done_seen[d]:
                    seq.fire[d] = 0
                if (in_shift and not start and not now.fire[d] and not done_seen[d]
                        and closed_seen[d]):
                    seq.svc[d] = SERVICE
                    seq.scan[d] = 1
                    self.event(t, f"domain {d} returns", "return", d)
                continue
            wait = now.wait[d]
            if now.svc[d] == JOIN:
                if closed_seen[d] and not done_seen[d] and not now.fire[d]:
                    seq.svc[d] = SERVICE
                    seq.scan[d] = 1
                    seq.wait[d] = None
                    self.event(t, f"domain {d} joins", "join", d)
                    continue
                if wait is None:
                    wait = seq.wait[d] = ("join", t)
            elif wait is not None and wait[0] == "return":
                if not done_seen[d]:
                    seq.wait[d] = None
                    self.event(t, f"handshake {d} low", "low", d)
                    continue
            elif wait is not None and wait[0] == "burst":
                if done_seen[d]:
                    continue
            if wait is not None and t - wait[1] >= now.limit:
                err |= 1 << (ERR_LOST + d)
                seq.svc[d] = HELD
                seq.wait[d] = None
                if now.scan[d]:
                    seq.scan_drop[d] = True
                self.event(t, f"lost {d}", "lost", d)

        if start:
            self._start(t, now, seq)
            return err

        # capture phases
        if now.phase in ("pre", "burst", "post") and not pins.req and not now.withdrawn:
            seq.withdrawn = True
            err |= 1 << ERR_REQUEST
            self.event(t, "request withdrawn", "withdrawn", t)

        if now.phase == "pre":
            if now.count == 1:
                self._burst_phase_begin(t, now, seq)
            else:
                seq.count = now.count - 1
        elif now.phase == "burst":
            self._burst_cycle(t, now, seq, done_seen, slow)
        elif now.phase == "post":
            if now.count == 1:
                self._acknowledge(t, now, seq)
            else:
                seq.count = now.count - 1
        elif now.phase == "ack":
            if not pins.req:
                seq.ack = 0
                seq.busy = 0
                seq.phase = "shift"
                seq.q = None
        return err

    def _start(self, t, now, seq):
        regs = self.regs
        ndom = self.ndom
        seq.phase = "pre"
        seq.busy = 1
        seq.withdrawn = False
        seq.staggered = regs.ctrl & 1
        seq.pre = (regs.settle & 0xF) + 1
        seq.post = (regs.settle >> 8 & 0xF) + 1
        seq.limit = regs.limit
        seq.count = seq.pre
        source = now.chain if regs.ctrl >> 1 & 1 else regs.cond
        for d in range(ndom):
            if now.svc[d] == HELD:
                seq.part[d] = False
                continue
            seq.cap_enable[d] = regs.domain >> d & 1
            seq.cap_slow[d] = regs.domain >> (8 + d) & 1
            seq.cap_cond[d] = source >> (SLOTS * d) & 0xF
            seq.part[d] = now.svc[d] == SERVICE and bool(seq.cap_enable[d])
            if seq.part[d]:
                seq.scan[d] = 0
        last_cond = sum(seq.cap_cond[d] << (SLOTS * d) for d in range(ndom))
        self.pending_events.setdefault(t + 1, {})["last_cond"] = last_cond
        taking = [d for d in range(ndom) if seq.part[d]]
        self.captures.append({"q": seq.q, "r": t, "part": taking, "cond": list(seq.cap_cond),
                              "slow": list(seq.cap_slow), "staggered": seq.staggered,
                              "pre": seq.pre, "post": seq.post, "bursts": {}})
        self.event(t, f"capture start, domains {taking}", "start", t)

    def _begin_domain(self, d, s, seq):
        # Called at the end of cycle s - 1 for a burst that starts in cycle s.
        seq.start[d] = s
        if seq.cap_slow[d]:
            seq.burst[d] = "slow"
            seq.slot[d] = 0
        else:
            seq.burst[d] = "run"
            seq.fire[d] = 1
            seq.wait[d] = ("burst", s)

    def _burst_phase_begin(self, t, now, seq):
        taking = [d for d in range(self.ndom) if now.part[d]]
        b = t + 1
        seq.queue = []
        if not taking:
            seq.phase = "post"
            seq.count = now.post
            return
        seq.phase = "burst"
        if now.staggered:
            self._begin_domain(taking[0], b, seq)
            seq.queue = taking[1:]
        else:
            for d in taking:
                self._begin_domain(d, b, seq)

    def _end_domain(self, t, d, seq):
        self.captures[-1]["bursts"][d] = (seq.start[d], t)
        seq.burst[d] = None

    def _burst_cycle(self, t, now, seq, done_seen, slow):
        ended = []
        for d in range(self.ndom):
            kind = now.burst[d]
            if kind == "slow":
                slot = now.slot[d]
                if now.cap_cond[d] >> slot & 1:
                    slow[d] = True
                self.event(t, f"slot {d} {slot}", "slot", (d, slot))
                if slot == 3:
                    ended.append(d)
                else:
                    seq.slot[d] = slot + 1
            elif kind == "run":
                if done_seen[d]:
                    seq.fire[d] = 0
                    seq.wait[d] = ("return", t + 1)
                    ended.append(d)
                elif seq.svc[d] == HELD:
                    ended.append(d)
        for d in ended:
            self._end_domain(t, d, seq)
        running = any(seq.burst[d] for d in range(self.ndom))
        if ended and not running and now.staggered and now.queue:
            self._begin_domain(now.queue[0], t + 1, seq)
            seq.queue = now.queue[1:]
            running = True
        if not running and not seq.queue:
            seq.phase = "post"
            seq.count = now.post

    def _acknowledge(self, t, now, seq):
        a = t + 1
        for d in range(self.ndom):
            if now.part[d] and seq.svc[d] == SERVICE:
                seq.scan[d] = 1
                seq.scan_drop[d] = False
        capture = self.captures[-1]
        capture["A"] = a
        # Read the next state, so that a request first low in A - 1 also withdraws the capture.
        if seq.withdrawn:
            capture["withdrawn"] = True
            seq.withdrawn = False
            seq.phase = "shift"
            seq.busy = 0
            seq.q = None
            return
        seq.ack = 1
        seq.ack_cycle = a
        seq.latency = a - now.q
        seq.phase = "ack"
        capture["L"] = a - now.q

    # REGISTERS
    def _regs_cycle(self, t, pins, reg_reset, reg_events):
        regs = self.regs
        if reg_events.get("err"):
            self.pending_events.setdefault(t + 1, {})["err"] = reg_events["err"]
        due = self.pending_events.pop(t, {})
        if not self.reg_known:
            return
        if reg_reset:
            regs.reset()
            return
        masks = regs.field_masks()
        irq = int(regs.err & regs.irq_en != 0)
        clear = 0

        if pins.psel and pins.penable and pins.pwrite:
            error, _, name = self._apb(pins, reg_reset)
            if not error:
                lanes = sum(0xFF << (8 * k) for k in range(4) if pins.pstrb >> k & 1)
                if name == "ERR":
                    clear = pins.pwdata & lanes & masks["ERR"]
                else:
                    attr = REG_FIELDS[name]
                    old = getattr(regs, attr)
                    setattr(regs, attr, (old & ~lanes | pins.pwdata & lanes) & masks[name])

        # an event and a clear at the same edge leave the bit set
        regs.err = (regs.err & ~clear) | due.get("err", 0)
        if "ack" in due:
            regs.captures = (regs.captures + 1) & 0xFFFFFFFF
            regs.latency = min(due["ack"], LATENCY_MAX)
        if "last_cond" in due:
            regs.last_cond = due["last_cond"]
        regs.irq = irq

    # CLOCK OUTPUTS
    def test_mode_changes(self):
        changes = []
        for t in range(1, len(self.pins)):
            if self.pins[t].test_mode != self.pins[t - 1].test_mode:
                changes.append((clk_edge(t), self.pins[t].test_mode))
        return changes

    def gate_intervals(self, d):
        intervals = [(clk_edge(t + 1), clk_edge(t + 1) + CLK_HALF) for t in self.slow_pulses[d]]
        clock = self.clocks[d]
        for rise in self.fast_passes[d]:
            fall = clock.falling_after(rise)
            intervals.append((rise, fall if fall is not None else FOREVER))
        return sorted(intervals)

    def merged_intervals(self, d, end):
        merged = []
        for start, stop in self.gate_intervals(d):
            if merged and start <= merged[-1][1]:
                if start == merged[-1][1]:
                    raise ModelError(f"domain {d}: gate pulses meet at {start} ps")
                merged[-1][1] = max(merged[-1][1], stop)
            else:
                merged.append([start, stop])
        return merged

    def initial_skip(self, d):
        """End of the time in which the gate latches of domain d hold unknown values."""
        known = self.pulse_known_at[d]
        if known is None or self.ctl_known_cycle is None:
            raise ModelError(f"domain {d} was never reset")
        fall = self.clocks[d].falling_after(known)
        if fall is None:
            raise ModelError(f"domain {d} has no falling edge after its reset")
        return max(fall, clk_edge(self.ctl_known_cycle) + CLK_HALF) + 1

    def output_edges(self, d, end):
        """Rising edges of dom_clk_out[d] before end and the skipped windows."""
        segments = []
        level = self.pins[0].test_mode
        start = 0
        for when, value in self.test_mode_changes():
            segments.append((start, when, level))
            start, level = when, value
        segments.append((start, end, level))

        source = [time for time, value in self.clocks[d].transitions if value == 1 and time < end]
        gated = [start for start, _ in self.merged_intervals(d, end) if start < end]
        edges = []
        for lo, hi, mode in segments:
            pool = gated if mode else source
            edges += [time for time in pool if lo <= time < hi]
        skips = [(when, when + 10) for when, _ in self.test_mode_changes()]
        skips += [(time, time) for time in self.optional_passes[d] if time < end]
        if self.pins[0].test_mode:
            skips.insert(0, (0, self.initial_skip(d)))
        edges = [time for time in edges if not any(lo <= time <= hi for lo, hi in skips)]
        return edges, skips

    def phases(self, d, end):
        """High and low phase lengths of dom_clk_out[d] in test mode, from gate pulses after the
        initial reset and before end."""
        start = self.initial_skip(d)
        merged = [item for item in self.merged_intervals(d, end) if item[0] > start and item[1] < end]
        highs = [stop - begin for begin, stop in merged]
        lows = [merged[k + 1][0] - merged[k][1] for k in range(len(merged) - 1)]
        return highs, lows
