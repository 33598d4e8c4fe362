import math
import os

NDOM = 4
SLOTS = 4
COND_CELLS = NDOM * SLOTS
CLK_NS = 2.78
PERIOD_MIN_NS = 1.0
PERIOD_MAX_NS = 10.0
RESET_COND = 0b0011
RESET_SETTLE = 4
RESET_LIMIT = 255


class CaptureError(ValueError):
    """A capture description that the models cannot predict or the case does not mask."""


def domain_rule(j, chains):
    return j * NDOM // chains


def rotate_down(value, amount, n):
    # bit j takes bit (j + amount) mod n
    amount %= n
    full = (1 << n) - 1
    value &= full
    return ((value >> amount) | (value << (n - amount))) & full


def popcount(value):
    return bin(value).count("1")


class Capture:
    """Description of every capture of one stage, from the "capture" object of a case.

    Keys: order ("together" or "staggered"), source ("register" or "chain"), domains (up to
    four objects with enable, slow and cond, default at speed with bits 0011), settle ([P, Q]),
    limit, cond_chain (the codec chain that holds the condition chain, or null), map (the
    domain of every chain, default chain j in domain floor(4j / chains)), period_ns (the
    slowest domain clock the testbench may draw, 1 to 10) and lost (domain, pattern and pulses:
    the domain's clock stops for good after that many pulses of that capture).
    """

    def __init__(self, spec, chains):
        self.chains = chains
        self.order = spec.get("order", "together")
        if self.order not in ("together", "staggered"):
            raise CaptureError("order %s" % self.order)
        self.source = spec.get("source", "register")
        if self.source not in ("register", "chain"):
            raise CaptureError("source %s" % self.source)
        domains = spec.get("domains", [])
        if len(domains) > NDOM:
            raise CaptureError("%d domains" % len(domains))
        self.enable = []
        self.slow = []
        self.cond = []
        for d in range(NDOM):
            fields = domains[d] if d < len(domains) else {}
            bits = fields.get("cond", RESET_COND)
            if isinstance(bits, str):
                bits = int(bits, 2)
            if not 0 <= bits < 1 << SLOTS:
                raise CaptureError("domain %d condition bits" % d)
            self.enable.append(int(bool(fields.get("enable", 1))))
            self.slow.append(int(bool(fields.get("slow", 0))))
            self.cond.append(bits)
        self.pre, self.post = spec.get("settle", [RESET_SETTLE, RESET_SETTLE])
        if not (1 <= self.pre <= 16 and 1 <= self.post <= 16):
            raise CaptureError("settle counts %d, %d" % (self.pre, self.post))
        self.limit = spec.get("limit", RESET_LIMIT)
        if not 1 <= self.limit <= 255:
            raise CaptureError("limit %d" % self.limit)
        self.cond_chain = spec.get("cond_chain")
        if self.cond_chain is not None and not 0 <= self.cond_chain < chains:
            raise CaptureError("condition chain %d" % self.cond_chain)
        if self.source == "chain" and self.cond_chain is None:
            raise CaptureError("condition bits from the chain need cond_chain")
        self.map = spec.get("map") or [domain_rule(j, chains) for j in range(chains)]
        if len(self.map) != chains or any(not 0 <= d < NDOM for d in self.map):
            raise CaptureError("map must give a domain 0 to 3 for each of %d chains" % chains)
        self.period_ns = spec.get("period_ns", PERIOD_MAX_NS)
        if not PERIOD_MIN_NS <= self.period_ns <= PERIOD_MAX_NS:
            raise CaptureError("period_ns %s" % self.period_ns)
        self.lost = None
        if "lost" in spec:
            lost = spec["lost"]
            domain, pattern, pulses = lost.get("domain"), lost.get("pattern"), lost.get("pulses", 1)
            if domain not in range(NDOM) or not isinstance(pattern, int) or pattern < 0:
                raise CaptureError("lost domain %s pattern %s" % (domain, pattern))
            if not self.enable[domain] or self.slow[domain] or self.source != "register":
                raise CaptureError("a lost clock needs an enabled at-speed domain with bits from COND")
            # The testbench stops the clock at a pulse, so that pulse must come.
            if not 1 <= pulses <= popcount(self.cond[domain]):
                raise CaptureError("lost after %s of %d pulses" % (pulses, popcount(self.cond[domain])))
            self.lost = (domain, pattern, pulses)

    # SETTINGS
    def registers(self):
        domain = 0
        cond = 0
        for d in range(NDOM):
            domain |= self.enable[d] << d
            domain |= self.slow[d] << (8 + d)
            cond |= self.cond[d] << (SLOTS * d)
        return {
            "CTRL": int(self.order == "staggered") | int(self.source == "chain") << 1,
            "DOMAIN": domain,
            "COND": cond,
            "SETTLE": (self.pre - 1) | (self.post - 1) << 8,
            "LIMIT": self.limit,
        }

    def check_geometry(self, n, length):
        if self.cond_chain is None:
            return
        if self.cond_chain >= n:
            raise CaptureError("condition chain %d is not below N = %d" % (self.cond_chain, n))
        if length <= COND_CELLS:
            raise CaptureError("L = %d leaves no model cell after the %d condition cells" % (length, COND_CELLS))

    # LATENCY
    def ratio(self):
        return self.period_ns / CLK_NS

    def burst(self, d):
        # slow bursts run four slots, at-speed bursts x - s + 1 at most
        return SLOTS if self.slow[d] else math.floor(8 * self.ratio()) + 3

    def taking_part(self, number):
        """Domains of capture number, and the one lost in it."""
        domains = [d for d in range(NDOM) if self.enable[d]]
        if self.lost is None or number is None:
            return domains, None
        domain, pattern, _ = self.lost
        if number > pattern:
            return [d for d in domains if d != domain], None
        return domains, domain if number == pattern else None

    def latency_bound(self, number=None):
        """A - q in simulation for a capture that waits for no return to low.

        Without a capture number, the largest bound of the stage.
        """
        if number is None and self.lost is not None:
            return max(self.latency_bound(self.lost[1]), self.latency_bound(0))
        domains, lost = self.taking_part(number)
        # A lost burst ends when the watchdog expires, N cycles after it starts.
        bursts = [self.limit + 1 if d == lost else self.burst(d) for d in domains]
        phase = 0
        if bursts:
            phase = max(bursts) if self.order == "together" else sum(bursts)
        return self.pre + self.post + 1 + phase

    def return_wait(self, gap):
        """Cycles a request waits for the return to low, gap cycles after the previous A."""
        if not any(self.enable[d] and not self.slow[d] for d in range(NDOM)):
            return 0
        # y <= x + 1 + floor(3R) + 2 and x + 1 <= A - Q
        return max(0, math.floor(3 * self.ratio()) + 2 - self.post - gap)

    def window_bound(self, shifts):
        """Window for captures that follow each other after the given clocks of shifts."""
        return self.latency_bound() + 7 + self.return_wait(8 + shifts)

    def window_needed(self, begins):
        """Smallest window W that covers every capture begun in the listed cycles."""
        bound = self.latency_bound()
        needed = bound + 7
        previous_ack = None
        for number, begin in enumerate(begins):
            if self.lost is not None:
                bound = self.latency_bound(number)
            wait = 0 if previous_ack is None else self.return_wait(begin + 1 - previous_ack)
            needed = max(needed, bound + wait + 7)
            previous_ack = begin + 1 + bound + wait
        return needed

    # CAPTURE
    def condition_bits(self, rows, length):
        if self.source == "register":
            return list(self.cond)
        bits = []
        for d in range(NDOM):
            value = 0
            for i in range(SLOTS):
                value |= ((rows[length - COND_CELLS + SLOTS * d + i] >> self.cond_chain) & 1) << i
            bits.append(value)
        return bits

    def apply(self, rows, unknown, n, length, number=None):
        """Rows, unknown cells and the pulses of each domain after one capture.

        rows[k] holds, in bit j, the cell of chain j that leaves at unload cycle k. number is
        the capture's pattern number, needed only with a lost clock.
        """
        self.check_geometry(n, length)
        if len(rows) != length:
            raise CaptureError("capture of %d rows at L = %d" % (len(rows), length))
        if self.lost is not None and number is None:
            raise CaptureError("a lost clock needs the pattern number of each capture")
        rows = list(rows)
        unknown = list(unknown) if unknown is not None else [0] * length
        bits = self.condition_bits(rows, length)
        pulses = [popcount(bits[d]) if self.enable[d] else 0 for d in range(NDOM)]

        chains_of = [0] * NDOM
        for j in range(n):
            chains_of[self.map[j]] |= 1 << j

        # A lost domain pulses up to the stop and never again, and its chains stop shifting,
        # so their cells are unknown from that capture on.
        frozen = 0
        if self.lost is not None and number >= self.lost[1]:
            domain, pattern, stop = self.lost
            frozen = chains_of[domain]
            pulses[domain] = stop if number == pattern else 0
            if number > pattern:
                unknown = [x | frozen for x in unknown]
        seven = [0] * 7
        for r in range(7):
            for j in range(n):
                if (5 * j + 3 * r) % 7 == 0:
                    seven[r] |= 1 << j
        held = 0 if self.cond_chain is None else 1 << self.cond_chain

        # Domains whose pulses have no order against each other read each other as unknown.
        unordered = [0] * NDOM
        if self.order == "together":
            for d in range(NDOM):
                for e in range(NDOM):
                    if e != d and pulses[d] and pulses[e] and not (self.slow[d] and self.slow[e]):
                        unordered[d] |= chains_of[e]
        foreign = [(rotate_down(unordered[d], 1, n) | rotate_down(unordered[d], 3, n)) & chains_of[d]
                   for d in range(NDOM)]

        def pulse(group):
            for k in range(length):
                row = rows[k]
                x = unknown[k]
                value = row ^ rotate_down(row, 1, n) ^ rotate_down(row, 3, n) ^ seven[k % 7]
                spread = x | rotate_down(x, 1, n) | rotate_down(x, 3, n)
                keep = held if k >= length - COND_CELLS else 0
                new_row, new_x = row, x
                for d in group:
                    write = chains_of[d] & ~keep
                    new_row = (new_row & ~write) | (value & write)
                    new_x = (new_x & ~write) | ((spread | foreign[d]) & write)
                rows[k] = new_row
                unknown[k] = new_x

        if self.order == "staggered":
            for d in range(NDOM):
                for _ in range(pulses[d]):
                    pulse([d])
        else:
            # At-speed domains first, since every read across an unordered pair is unknown anyway,
            # then the slow domains slot by slot on shared clk edges.
            for d in range(NDOM):
                if not self.slow[d]:
                    for _ in range(pulses[d]):
                        pulse([d])
            for i in range(SLOTS):
                group = [d for d in range(NDOM) if self.slow[d] and self.enable[d] and (bits[d] >> i) & 1]
                if group:
                    pulse(group)
        if frozen:
            unknown = [x | frozen for x in unknown]
        return rows, unknown, pulses

    # FILES
    def write_files(self, folder, pulses, begins):
        registers = self.registers()
        lines = [registers[name] for name in ("CTRL", "DOMAIN", "COND", "SETTLE", "LIMIT")]
        lines += [
            0xFFFFFFFF if self.cond_chain is None else self.cond_chain,
            len(pulses),
            self.window_needed(begins) - 7,
            round(self.period_ns * 1000),
        ]
        write_hex(folder, "occ.hex", lines, 32)
        write_hex(folder, "domains.hex", self.map, 4)
        lines = []
        for counts in pulses:
            value = 0
            for d in range(NDOM):
                value |= counts[d] << (4 * d)
            lines.append(value)
        write_hex(folder, "pulses.hex", lines, 16)
        if self.lost is not None:
            write_hex(folder, "lost.hex", list(self.lost), 32)


def write_hex(folder, name, values, bits):
    with open(os.path.join(folder, name), "w") as handle:
        for value in values:
            handle.write("%0*x\n" % ((bits + 3) // 4, value))


def from_case(case, chains):
    spec = case.get("capture")
    return None if spec is None else Capture(spec, chains)
