import glob
import json
import os
import random

import pytest

from model import occ, occ_gen

CASES = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases", "occ")
SLOWEST = 10000


def clock(period, first):
    return {"period_ps": period, "first_edge_ps": first}


def run(steps, clocks, ndom=None, **extra):
    case = {"name": "unit", "ndom": ndom or len(clocks), "seed": extra.pop("seed", 1), "clocks": clocks,
            "steps": steps}
    case.update(extra)
    return occ_gen.build(case)


def read(writer, reg):
    writer.step_read({"reg": reg})
    pins, out = writer.rows[-1]
    assert out.mask & occ.MASK_READ
    return out.pslverr, out.prdata


def write(writer, reg, data, strb=15):
    writer.step_write({"reg": reg, "data": data, "strb": strb})
    pins, out = writer.rows[-1]
    assert out.mask & occ.MASK_WRITE
    return out.pslverr


def acks(writer):
    return [data for _, data in writer.model.notes_of("ack")]


def lost(writer):
    return writer.model.notes_of("lost")


def released(writer):
    """First cycle t0 out of the last control reset."""
    low = max(t for t, (pins, _) in enumerate(writer.rows) if not pins.rst_n)
    return low + 4


def acks_out(writer, first, last):
    return [writer.rows[t][1].ack for t in range(first, last + 1)]


# LATENCY BOUNDS
def test_bounds_of_the_latency_section():
    slowest = [(0, SLOWEST)] * 4
    assert occ.latency_bounds(4, 4, slowest, staggered=False) == (37, 40, 45)
    assert occ.latency_bounds(4, 4, slowest, staggered=True) == (121, 133, 153)
    assert occ.return_end_bounds(4, SLOWEST)[1:] == (8, 13)
    assert occ.latency_bounds(4, 4, [], staggered=True) == (9, 9, 9)
    assert occ.latency_bounds(2, 3, [(1, 1000), (1, 5000)], staggered=True) == (14, 14, 14)


@pytest.mark.parametrize("period", [1000, 2760, 2800, 3600, 7780, 10000])
def test_burst_bounds_follow_the_ratio(period):
    ratio = period / occ.CLK_PERIOD
    low, high, silicon = occ.burst_bounds(period)
    assert (low, high, silicon) == (int(7 * ratio) + 2, int(8 * ratio) + 2, int(9 * ratio) + 3)
    low, high, silicon = occ.return_bounds(period)
    assert (low, high, silicon) == (int(2 * ratio) + 2, int(3 * ratio) + 2, int(4 * ratio) + 3)


def test_together_latency_spans_the_bound_at_100_mhz():
    seen = set()
    for first in range(5, SLOWEST, 130):
        writer = run([{"op": "idle", "cycles": 40}, {"op": "capture"}], [clock(SLOWEST, first)] * 4, start_reset=20)
        seen.update(latency for _, latency in acks(writer))
    assert seen == {37, 38, 39, 40}


def test_staggered_latency_stays_in_the_bound_at_100_mhz():
    rng = random.Random(5)
    lengths = set()
    for _ in range(30):
        clocks = [clock(SLOWEST, rng.randrange(5, SLOWEST, 10)) for _ in range(4)]
        writer = run([{"op": "idle", "cycles": 40}, {"op": "write", "reg": "CTRL", "data": 1}, {"op": "capture"}],
                     clocks)
        [(_, latency)] = acks(writer)
        assert 121 <= latency <= 133
        for start, end in writer.model.captures[-1]["bursts"].values():
            lengths.add(end - start)
    assert lengths == {27, 28, 29, 30}


@pytest.mark.parametrize("draw", ["fast", "near", "slow", "any"])
def test_bursts_and_returns_within_bounds(draw):
    for seed in range(6):
        case_clocks = [{"draw": draw}] * 4
        writer = run([{"op": "idle", "cycles": 40}, {"op": "capture", "drop_after_ack": 20},
                      {"op": "write", "reg": "CTRL", "data": 1}, {"op": "capture", "drop_after_ack": 20}],
                     case_clocks, seed=seed)
        model = writer.model
        lows = model.notes_of("low")
        for capture in model.captures:
            for d, (start, end) in capture["bursts"].items():
                period = model.clocks[d].period
                low, high, _ = occ.burst_bounds(period)
                assert low <= end - start <= high
                returns = [cycle for cycle, domain in lows if domain == d and cycle > end]
                low, high, _ = occ.return_bounds(period)
                assert low <= returns[0] - (end + 1) <= high
            bounds = occ.latency_bounds(capture["pre"], capture["post"],
                                        [(0, model.clocks[d].period) for d in capture["part"]],
                                        capture["staggered"])
            assert bounds[0] <= capture["L"] <= bounds[1]


def test_back_to_back_wait_counts_in_latency():
    steps = [{"op": "idle", "cycles": 40}]
    steps += [{"op": "capture", "drop_after_ack": 5}, {"op": "shift", "count": 1}] * 6
    writer = run(steps, [clock(SLOWEST, 5 + 1230 * d) for d in range(4)])
    model = writer.model
    assert len(model.captures) == 6
    for previous, capture in zip(model.captures, model.captures[1:]):
        wait = capture["r"] - capture["q"]
        assert wait <= max(0, previous["A"] + 8 - capture["q"])
        assert 37 <= capture["L"] <= 40 + wait
        assert capture["L"] + 7 <= 40 + 8 + 7


# WATCHDOG
def test_watchdog_minimum_at_100_mhz():
    assert occ.watchdog_minimum(SLOWEST) == 35
    assert occ.watchdog_minimum(1000) == 6


def test_watchdog_minimum_loses_no_running_clock():
    limit = occ.watchdog_minimum(SLOWEST)
    for first in range(5, SLOWEST, 370):
        steps = [{"op": "idle", "cycles": 40}, {"op": "write", "reg": "LIMIT", "data": limit},
                 {"op": "capture"}, {"op": "capture", "drop_after_ack": 3}]
        writer = run(steps, [clock(SLOWEST, first), clock(SLOWEST, (first + 4990) % SLOWEST)])
        assert not lost(writer)
        assert len(acks(writer)) == 2


def test_lost_in_burst_at_the_limit():
    steps = [{"op": "idle", "cycles": 40}, {"op": "write", "reg": "LIMIT", "data": 20},
             {"op": "stop_clock", "domain": 2, "at": "burst", "slot": 1, "level": 1, "for_ps": "forever"},
             {"op": "capture"}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105), clock(5000, 1005), clock(1500, 35)])
    model = writer.model
    capture = model.captures[0]
    [(cycle, domain)] = lost(writer)
    assert domain == 2
    start, end = capture["bursts"][2]
    assert cycle == start + 20 == end
    assert all(domain in capture["part"] for domain in range(4))

    # the bit reads from t + 2 and the scan enable stays 0
    assert read(writer, "ERR") == (0, 1 << 2)
    error, status = read(writer, "STATUS")
    assert status >> 4 & 0xF == 0b0100
    assert status >> 12 & 0xF == 0b1011

    # later captures run without the domain
    writer.step_capture({})
    assert 2 not in model.captures[-1]["part"]
    assert model.captures[-1]["L"] <= occ.latency_bounds(4, 4, [(0, 5000)] * 3, False)[1]


def test_condition_in_the_last_cycle_wins():
    def capture(limit):
        steps = [{"op": "idle", "cycles": 40}, {"op": "write", "reg": "DOMAIN", "data": 0x1},
                 {"op": "write", "reg": "LIMIT", "data": limit}, {"op": "capture"}]
        return run(steps, [clock(4000, 15), clock(4000, 15)])

    probe = capture(255)
    start, end = probe.model.captures[0]["bursts"][0]
    exact = end - start
    assert not lost(capture(exact))
    writer = capture(exact - 1)
    [(cycle, domain)] = lost(writer)
    assert domain == 0 and cycle == start + exact - 1


def test_lost_while_joining_after_reset_with_stopped_clock():
    steps = [{"op": "idle", "cycles": 40},
             {"op": "stop_clock", "domain": 1, "at": "burst", "slot": 0, "level": 0, "for_ps": "forever"},
             {"op": "capture"}, {"op": "reset", "pin": "rst_n", "cycles": 6}, {"op": "idle", "cycles": 2}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    writer.step_idle({"cycles": 300})
    released = max(t for t, (pins, _) in enumerate(writer.rows) if not pins.rst_n) + 1
    assert [domain for _, domain in lost(writer)] == [1, 1]
    assert lost(writer)[1][0] == released + 3 + 255


# MODES
def test_mission_mode_acknowledges_at_once():
    steps = [{"op": "idle", "cycles": 40}, {"op": "capture", "drop_after_ack": 2}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)], test_mode=0)
    model = writer.model
    [(ack_cycle, latency)] = acks(writer)
    [(request, _)] = model.notes_of("mission")
    assert latency == 1 and ack_cycle == request + 1
    assert all(out.scan == 0 for _, out in writer.rows)
    assert read(writer, "ERR") == (0, 1 << occ.ERR_MISSION)
    assert read(writer, "CAPTURES") == (0, 1)
    assert read(writer, "LATENCY") == (0, 1)
    end = occ.clk_edge(len(writer.rows))
    for d in range(2):
        edges, skips = model.output_edges(d, end)
        source = [time for time, level in model.clocks[d].transitions if level == 1 and time < end]
        assert edges == source and not skips


def test_mission_mode_domains_stay_joining():
    steps = [{"op": "idle", "cycles": 40}, {"op": "shift", "count": 3}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)], ndom=2, test_mode=0)
    error, status = read(writer, "STATUS")
    assert status == 0b11 << 8
    assert read(writer, "ERR")[1] == 1 << occ.ERR_SHIFT
    assert not any(writer.model.slow_pulses)


@pytest.mark.parametrize("offset, mode", [(0, 0), (1, 1)])
def test_mode_is_the_pin_before_t0_minus_2(offset, mode):
    # offset 0 changes the pin in the first cycle with rst_n high, t0 - 3
    steps = [{"op": "idle", "cycles": 30}, {"op": "reset", "pin": "rst_n", "cycles": 6}]
    steps += [{"op": "idle", "cycles": offset}, {"op": "test_mode", "value": 0}, {"op": "idle", "cycles": 8}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    t0 = released(writer)
    changed = max(t for t, (pins, _) in enumerate(writer.rows) if pins.test_mode) + 1
    assert changed == t0 - 3 + offset
    assert read(writer, "STATUS")[1] & 1 == mode
    mismatch = [cycle for cycle, bit in writer.model.notes_of("error") if bit == occ.ERR_MODE]
    assert (mismatch[:1] == [t0]) == (mode == 1)


def test_mode_follows_the_pin_at_reset_release():
    steps = [{"op": "idle", "cycles": 30}, {"op": "reset", "pin": "rst_n", "cycles": 6, "test_mode": 0},
             {"op": "idle", "cycles": 10}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    assert read(writer, "STATUS")[1] & 1 == 0
    writer.step_test_mode({"value": 1})
    writer.step_idle({"cycles": 4})
    assert read(writer, "ERR")[1] == 1 << occ.ERR_MODE


def test_shift_while_joining_passes_nothing():
    steps = [{"op": "idle", "cycles": 40}, {"op": "reset", "pin": "rst_n", "cycles": 16, "shift": 1, "si": "1"},
             {"op": "shift", "count": 20, "si": "1"}]
    writer = run(steps, [clock(SLOWEST, 15), clock(2000, 105)], tail=0)
    model = writer.model
    t0 = released(writer)
    joined = max(cycle for cycle, _ in model.notes_of("join"))
    assert joined > t0 + 5
    shift_errors = [cycle for cycle, bit in model.notes_of("error") if bit == occ.ERR_SHIFT]
    assert shift_errors == list(range(t0, joined + 1))
    for d in range(2):
        assert not [t for t in model.slow_pulses[d] if t0 - 3 <= t <= joined]
        assert [t for t in model.slow_pulses[d] if t > joined] == list(range(joined + 1, len(writer.rows)))
    # the chain takes exactly the shifts after the last join
    shifts = len(writer.rows) - joined - 1
    assert 0 < shifts < 8
    assert model.seq.chain == ((1 << shifts) - 1) << (8 - shifts)


def test_request_lost_while_the_capture_waits():
    steps = [{"op": "idle", "cycles": 40}, {"op": "capture"}, {"op": "capture", "withdraw_after": 2},
             {"op": "capture"}]
    writer = run(steps, [clock(SLOWEST, 15), clock(SLOWEST, 5005)])
    model = writer.model
    first, second = model.captures
    [(lost_at, _)] = model.notes_of("lost_request")
    assert first["A"] + 2 < lost_at < second["r"]
    assert writer.rows[lost_at][0].req == 0 and writer.rows[lost_at - 1][0].req == 1
    assert second["q"] == lost_at + 1
    assert acks(writer)[-1] == (second["A"], second["A"] - lost_at - 1)
    assert read(writer, "ERR")[1] == 1 << occ.ERR_REQUEST
    assert read(writer, "CAPTURES")[1] == 2


def test_withdrawn_request_and_stray_shift():
    steps = [{"op": "idle", "cycles": 40}, {"op": "capture", "withdraw_after": 3, "shift_at": [1]},
             {"op": "idle", "cycles": 80}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    capture = writer.model.captures[0]
    assert capture.get("withdrawn") and not acks(writer)
    assert read(writer, "ERR")[1] == 1 << occ.ERR_REQUEST | 1 << occ.ERR_SHIFT
    assert read(writer, "CAPTURES")[1] == 0


# WITHDRAWAL UP TO THE ACKNOWLEDGE
# Domain 0 alone and slow with bits 0001, so r = q, the pulse is at the end of b = r + P + 1
# and A = r + P + 4 + Q + 1.
def slow_domain_zero(pre, post, ndom=2):
    clocks = [clock(3000, 15), clock(5000, 2505), clock(1200, 605), clock(2400, 1995)][:ndom]
    settings = {"IRQ_EN": 1 << occ.ERR_REQUEST, "DOMAIN": 0x101, "COND": 0x1, "SETTLE": (post - 1) << 8 | (pre - 1)}
    steps = [{"op": "idle", "cycles": 40}]
    steps += [{"op": "write", "reg": name, "data": value} for name, value in settings.items()]
    return run(steps, clocks, ndom=ndom)


def request(writer, high, low):
    """Request high for the next high cycles, then low for low cycles. Returns its first cycle q."""
    q = writer.t
    for _ in range(high):
        writer.drive(req=1)
    for _ in range(low):
        writer.drive()
    return q


def outputs(writer, name, first, last):
    return [getattr(writer.rows[t][1], name) & 1 for t in range(first, last + 1)]


def slow_pulses_from(writer, first):
    return [t for t in writer.model.slow_pulses[0] if t >= first]


def counters(writer):
    return [read(writer, reg)[1] for reg in ("ERR", "CAPTURES", "LATENCY")]


def held_capture(writer, pre, post):
    """A request held to its A and low from A + 1, with the acknowledge checked. Returns A."""
    span = pre + post + 5
    q = request(writer, span + 1, 2)
    a = q + span
    assert outputs(writer, "ack", q, a + 2) == [0] * span + [1, 1, 0]
    assert slow_pulses_from(writer, q) == [q + pre + 1]
    return a


@pytest.mark.parametrize("pre, post", [(1, 1), (4, 4), (3, 7), (16, 2)])
def test_withdrawal_in_every_cycle_before_the_acknowledge(pre, post):
    span = pre + post + 5
    for high in range(1, span):
        writer = slow_domain_zero(pre, post)
        q = request(writer, high, span + 4)
        r, w, a = q, q + high, q + span
        assert outputs(writer, "ack", q, writer.t - 1) == [0] * (writer.t - q)
        assert slow_pulses_from(writer, q) == [r + pre + 1]
        assert outputs(writer, "scan", r, a + 1) == [1] + [0] * (span - 1) + [1, 1]
        assert outputs(writer, "irq", q, writer.t - 1) == [0] * (w + 3 - q) + [1] * (writer.t - w - 3)
        assert counters(writer) == [0x20, 0, 0]

        # the next capture is one capture with one pulse
        write(writer, "ERR", 0x20)
        held_capture(writer, pre, post)
        assert counters(writer) == [0, 1, span]


@pytest.mark.parametrize("pre, post", [(1, 1), (4, 4), (2, 9)])
def test_request_low_first_in_a_is_acknowledged(pre, post):
    span = pre + post + 5
    writer = slow_domain_zero(pre, post)
    q = request(writer, span, 4)
    assert outputs(writer, "ack", q, q + span + 3) == [0] * span + [1, 0, 0, 0]
    assert slow_pulses_from(writer, q) == [q + pre + 1]
    assert counters(writer) == [0, 1, span]


@pytest.mark.parametrize("ndom", [4, 2])
@pytest.mark.parametrize("clear", [False, True])
def test_two_withdrawals_in_a_minus_1(ndom, clear):
    pre, post = 2, 3
    span = pre + post + 5
    writer = slow_domain_zero(pre, post, ndom)
    request(writer, span - 1, 4)
    assert counters(writer) == [0x20, 0, 0]
    if clear:
        write(writer, "ERR", 0x20)
        assert counters(writer) == [0, 0, 0]
        assert writer.rows[-1][1].irq == 0
    q = request(writer, span - 1, 4)
    w = q + span - 1
    assert outputs(writer, "ack", q, writer.t - 1) == [0] * (writer.t - q)
    assert slow_pulses_from(writer, q) == [q + pre + 1]
    if clear:
        assert outputs(writer, "irq", q, w + 3) == [0] * (w + 3 - q) + [1]
    assert counters(writer) == [0x20, 0, 0]

    write(writer, "ERR", 0x20)
    held_capture(writer, pre, post)
    assert counters(writer) == [0, 1, span]


@pytest.mark.parametrize("ndom", [4, 2])
def test_request_rising_again_in_a_starts_there(ndom):
    # Low first in A - 1 and high again in A, so q = A and the next capture starts in A.
    pre, post = 3, 2
    span = pre + post + 5
    writer = slow_domain_zero(pre, post, ndom)
    q = request(writer, span - 1, 1)
    a = q + span
    second = held_capture(writer, pre, post)
    assert second == a + span
    assert counters(writer) == [0x20, 1, span]


@pytest.mark.parametrize("ndom", [4, 2])
def test_request_low_first_in_its_own_a_after_a_withdrawal(ndom):
    pre, post = 4, 4
    span = pre + post + 5
    writer = slow_domain_zero(pre, post, ndom)
    q = request(writer, span - 1, 1)
    a = q + span
    request(writer, span, 4)
    assert outputs(writer, "ack", q, a + span + 3) == [0] * (2 * span) + [1, 0, 0, 0]
    assert slow_pulses_from(writer, q) == [q + pre + 1, a + pre + 1]
    assert counters(writer) == [0x20, 1, span]


def test_withdraw_at_aims_at_the_acknowledge():
    clocks = [clock(3000, 15), clock(5000, 2505), clock(1200, 605), clock(2400, 1995)]
    steps = [{"op": "idle", "cycles": 40}, {"op": "write", "reg": "CTRL", "data": 1},
             {"op": "write", "reg": "DOMAIN", "data": 0x20F}, {"op": "write", "reg": "COND", "data": 0x3531}]
    held = run(steps + [{"op": "capture"}], clocks)
    [(a, latency)] = acks(held)
    r = held.model.captures[0]["r"]
    for relative in range(r + 1 - a, 1):
        writer = run(steps + [{"op": "capture", "withdraw_at": relative}], clocks, tail=a - r + 8)
        q = writer.model.captures[0]["q"]
        assert (q, a - latency) == (r, r)
        assert [writer.rows[t][0].req for t in range(q, a + relative + 1)] == [1] * (a + relative - q) + [0]
        assert writer.model.captures[0]["A"] == a
        assert read(writer, "CAPTURES")[1] == int(relative == 0)
        assert read(writer, "ERR")[1] == (0 if relative == 0 else 0x20)
    with pytest.raises(occ_gen.CaseError):
        run(steps + [{"op": "capture", "withdraw_at": r - a}], clocks)
    with pytest.raises(occ_gen.CaseError):
        run(steps + [{"op": "capture", "withdraw_at": 1}], clocks)


@pytest.mark.parametrize("offset, passes", [(0, True), (1, True), (2, False)])
def test_last_slow_pulse_before_a_control_reset(offset, passes):
    steps = [{"op": "idle", "cycles": 40}, {"op": "shift", "count": 4},
             {"op": "reset", "pin": "rst_n", "cycles": 8, "shift_at": [offset]}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    model = writer.model
    fall = min(t for t, (pins, _) in enumerate(writer.rows) if t > 40 and not pins.rst_n)
    for d in range(2):
        assert (fall + offset in model.slow_pulses[d]) == passes
        assert max(model.slow_pulses[d]) == (fall + offset if passes else fall - 1)
    writer.step_idle({"cycles": 30})
    assert read(writer, "ERR")[1] == 0


def test_event_of_the_last_cycle_before_a_control_reset_is_recorded():
    steps = [{"op": "idle", "cycles": 40},
             {"op": "reset", "pin": "rst_n", "cycles": 8, "shift_at": [2], "req": 1}, {"op": "idle", "cycles": 30}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    fall = min(t for t, (pins, _) in enumerate(writer.rows) if t > 40 and not pins.rst_n)
    assert (fall + 2, occ.ERR_SHIFT) in writer.model.notes_of("error")
    assert read(writer, "ERR")[1] >> occ.ERR_SHIFT & 1


def test_request_cut_by_a_control_reset():
    steps = [{"op": "idle", "cycles": 40}, {"op": "capture"}, {"op": "reset", "pin": "rst_n", "cycles": 8},
             {"op": "idle", "cycles": 2},
             {"op": "capture", "drop_after_ack": 3, "apb": [{"at": 0, "reg": "ERR"}, {"at": 2, "reg": "ERR"}]}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    model = writer.model
    t0 = released(writer)
    assert writer.rows[t0 - 1][0].req == 1
    assert acks(writer)[-1] == (t0 + 1, 1)
    assert acks_out(writer, t0 - 1, t0 + 6) == [0, 0, 1, 1, 1, 1, 1, 0]
    assert (writer.rows[t0][1].prdata, writer.rows[t0 + 2][1].prdata) == (0, 1 << occ.ERR_REQUEST)
    assert len(model.captures) == 1
    assert read(writer, "CAPTURES")[1] == 2
    assert read(writer, "LATENCY")[1] == 1

    # the next request is captured once every domain has joined
    writer.step_capture({})
    assert len(model.captures) == 2
    assert model.captures[-1]["r"] > max(cycle for cycle, _ in model.notes_of("join"))


def test_request_rising_in_t0_is_captured():
    steps = [{"op": "idle", "cycles": 40}, {"op": "reset", "pin": "rst_n", "cycles": 8},
             {"op": "idle", "cycles": 3}, {"op": "capture"}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    t0 = released(writer)
    [capture] = writer.model.captures
    assert capture["q"] == t0 and capture["L"] > 1
    assert not writer.model.notes_of("cut_request")
    assert read(writer, "ERR")[1] == 0


def test_mission_request_held_through_a_reset():
    steps = [{"op": "idle", "cycles": 40}, {"op": "reset", "pin": "rst_n", "cycles": 8},
             {"op": "idle", "cycles": 2}, {"op": "capture"}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)], test_mode=0)
    t0 = released(writer)
    assert acks(writer) == [(t0 + 1, 1)]
    assert read(writer, "ERR")[1] == 1 << occ.ERR_MISSION


# PULSE GENERATOR
def test_generator_reset_by_its_first_edges_after_a_restart():
    steps = [{"op": "idle", "cycles": 30},
             {"op": "stop_clock", "domain": 1, "at": "reset", "level": 1, "for_ps": 80000},
             {"op": "reset", "pin": "rst_n", "cycles": 6}, {"op": "idle", "cycles": 8}, {"op": "capture"}]
    writer = run(steps, [clock(1800, 605), clock(4200, 2105)])
    model = writer.model
    [(stop, _)] = model.notes_of("stop")
    assert writer.rows[stop][0].rst_n == 0 and writer.rows[stop - 1][0].rst_n == 1
    restart = occ.clk_edge(stop) + 80000
    rises = [time for time, level in model.clocks[1].transitions if level and time > restart]

    # closed stays low while stopped, and rises at edge k + 3 with k the first edge after the restart
    joins = [cycle for cycle, domain in model.notes_of("join") if domain == 1]
    assert occ.clk_edge(joins[-2]) < occ.clk_edge(stop)
    assert joins[-1] == cycle_of(rises[3]) + 2
    [burst] = [burst for burst in model.bursts if burst.domain == 1 and burst.edges[0] > restart]
    assert len(burst.edges) == 6 and not lost(writer)
    assert not model.notes_of("clean")


def cycle_of(time):
    return (time - occ.CLK_START) // occ.CLK_PERIOD


def closed_levels(writer, d, cycles, **levels):
    """Drive cycles with the given pins and return the closed report of domain d after each."""
    seen = []
    for _ in range(cycles):
        writer.drive(**levels)
        seen.append(writer.model.pulse[d].closed)
    return seen


def test_reset_missed_by_a_stopped_clock_needs_two_clean_edges():
    # domain 1 makes no edge from cycle 47 to past the end of the reset at cycle 55
    stops = [[occ.clk_edge(47), occ.clk_edge(80) + 5]]
    clocks = [clock(1800, 605), dict(clock(4200, 2105), stops=stops)]
    writer = run([{"op": "idle", "cycles": 30}], clocks, start_reset=20, tail=0)
    model = writer.model
    assert writer.t == 50 and model.pulse[1].closed == 1
    assert closed_levels(writer, 1, 6, rst_n=0) == [0] * 6
    levels = closed_levels(writer, 1, 60)

    # no reset of the generator, so edges 1 and 2 after the restart are clean and closed rises at edge 3
    rises = [time for time, level in model.clocks[1].transitions if level and time >= stops[0][1]]
    rise = 56 + levels.index(1)
    assert rise == cycle_of(rises[2])
    assert levels[rise - 56:] == [1] * (116 - rise)
    joins = [cycle for cycle, domain in model.notes_of("join") if domain == 1]
    assert joins[-1] == rise + 2
    assert [cycle for cycle, _ in model.notes_of("clean")] == [cycle_of(rises[1])]


def test_fire_in_the_synchronizer_keeps_closed_low_through_its_burst():
    # domain 1 stops one edge after fire rises, with fire in the first flop of its synchronizer
    steps = [{"op": "idle", "cycles": 30},
             {"op": "stop_clock", "domain": 1, "at": "fire", "edges": 1, "level": 1, "for_ps": 60000},
             {"op": "reset_at", "pin": "rst_n", "cycles": 6, "domain": 0, "slot": 0, "phase": 2},
             {"op": "idle", "cycles": 80}]
    writer = run(steps, [clock(1800, 605), clock(4200, 2105)])
    model = writer.model
    [(stop, _)] = model.notes_of("stop")
    fall = min(t for t, (pins, _) in enumerate(writer.rows) if t > 30 and not pins.rst_n)
    assert stop < fall and model.pulse[1].sync == [1, 1, 1]
    restart = occ.clk_edge(stop) + 60000
    rises = [time for time, level in model.clocks[1].transitions if level and time > restart]

    # the stale burst starts at the second edge and runs with the reset condition bits
    [burst] = [burst for burst in model.bursts if burst.domain == 1]
    assert burst.edges == rises[1:7] and burst.cond == 0 and burst.passes == []

    # clean at edges 3 and 4, closed at the end of the burst, and done never rises
    assert [cycle for cycle, _ in model.notes_of("clean")] == [cycle_of(rises[3])]
    joins = [cycle for cycle, domain in model.notes_of("join") if domain == 1]
    assert joins[-1] == cycle_of(rises[6]) + 2
    assert model.pulse[1].done == 0 and not lost(writer)


@pytest.mark.parametrize("name", ["fire_kept_by_stopped_clock", "fire_kept_by_stopped_clock_reduced"])
def test_fire_kept_by_stopped_clock_case(name):
    with open(os.path.join(CASES, name + ".json")) as handle:
        writer = occ_gen.build(json.load(handle))
    model = writer.model
    falls = [t for t in range(1, len(writer.rows)) if writer.rows[t - 1][0].rst_n and not writer.rows[t][0].rst_n]
    stops = [cycle for cycle, _ in model.notes_of("stop")]
    stale = [burst for burst in model.bursts if burst.domain == 1 and burst.cond == 0]
    assert len(stops) == len(falls) == len(stale)

    for stop, fall, burst in zip(stops, falls, stale):
        # stopped before the pin falls, with fire taken and no burst started
        transitions = [time for time, _ in model.clocks[1].transitions]
        before = max(time for time in transitions if time < occ.clk_edge(fall))
        after = min(time for time in transitions if time > occ.clk_edge(fall))
        assert cycle_of(before) <= stop + 1 < fall and after > occ.clk_edge(fall + 6)
        assert burst.edges[0] > after and burst.passes == [] and len(burst.edges) == 6

        # the domain comes back two cycles after closed rises at the end of the stale burst
        back = [cycle for cycle, domain in model.notes_of("join") + model.notes_of("return")
                if domain == 1 and cycle > fall]
        assert min(back) == cycle_of(burst.edges[5]) + 2

    # the first stop outlasts the joining limit of the reset capture registers
    t0 = falls[0] + 6 + 3
    assert lost(writer) == [(t0 + 255, 1)]
    assert not [bit for _, bit in model.notes_of("error") if bit == occ.ERR_SHIFT]
    last = model.captures[-1]
    assert last["part"] == list(range(model.ndom)) and "L" in last


# REGISTERS
@pytest.mark.parametrize("ndom", [2, 4])
def test_register_reset_values(ndom):
    writer = run([{"op": "idle", "cycles": 2}], [clock(3000, 15)] * ndom)
    full = (1 << ndom) - 1
    expected = {
        "ID": 0x10 | ndom << 8, "CTRL": 0, "DOMAIN": full, "COND": int("0011" * ndom, 2), "SETTLE": 0x303,
        "LIMIT": 255, "ERR": 0, "IRQ_EN": 0, "IRQ_STATUS": 0, "CAPTURES": 0, "LATENCY": 0, "LAST_COND": 0,
    }
    for name, value in expected.items():
        assert read(writer, name) == (0, value), name


def test_latency_saturates():
    writer = run([{"op": "idle", "cycles": 40}], [clock(3000, 15), clock(2000, 105)])
    model = writer.model
    model.pending_events[model.t] = {"ack": 70000}
    writer.step_idle({"cycles": 1})
    assert read(writer, "LATENCY") == (0, 0xFFFF)


def test_irq_enable_bits_in_the_reduced_build():
    writer = run([{"op": "idle", "cycles": 10}], [clock(3000, 15), clock(2000, 105)])
    assert write(writer, "IRQ_EN", 0xFFFF) == 0
    assert read(writer, "IRQ_EN") == (0, 0xFF)


def test_register_access_rules():
    writer = run([{"op": "idle", "cycles": 40}], [clock(3000, 15), clock(2000, 105)])
    assert read(writer, 0x034) == (1, 0)
    assert read(writer, 0xFFC) == (1, 0)
    assert write(writer, "ID", 0) == 1
    assert write(writer, "CAPTURES", 5) == 1
    assert write(writer, 0x040, 5) == 1
    assert write(writer, "DOMAIN", 0xFFFF_FFFF) == 0
    assert read(writer, "DOMAIN") == (0, 0x303)
    assert write(writer, "COND", 0x1234_5678, strb=0b0010) == 0
    assert read(writer, "COND") == (0, 0x33)
    assert write(writer, "COND", 0x1234_5678, strb=0b0001) == 0
    assert read(writer, 0x00F) == (0, 0x78)
    assert write(writer, "SETTLE", 0xFFFF) == 0
    assert read(writer, "SETTLE") == (0, 0xF0F)


def test_register_reset_refuses_access_and_clears():
    writer = run([{"op": "idle", "cycles": 40}, {"op": "write", "reg": "LIMIT", "data": 9}],
                 [clock(3000, 15), clock(2000, 105)])
    writer.step_reset({"pin": "presetn", "cycles": 5, "apb": [{"at": 3, "reg": "LIMIT"}]})
    pins, out = writer.rows[-1]
    assert (out.pslverr, out.prdata) == (1, 0)
    writer.step_idle({"cycles": 1})
    assert read(writer, "LIMIT") == (1, 0)
    assert read(writer, "LIMIT") == (0, 255)


@pytest.mark.parametrize("setup", [1, 2])
def test_error_and_clear_at_one_edge_keep_the_bit(setup):
    # The event of cycle q + 2 lands at the end of q + 3. A clear with access phase q + 2 or q + 3 leaves
    # the bit set.
    steps = [{"op": "idle", "cycles": 40}, {"op": "write", "reg": "IRQ_EN", "data": 0xFF},
             {"op": "capture", "shift_at": [2], "apb": [{"at": setup, "reg": "ERR", "data": 0xFF}]}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    assert read(writer, "ERR") == (0, 1 << occ.ERR_SHIFT)
    pins, out = writer.rows[-1]
    assert out.irq == 1
    write(writer, "ERR", 0xFF)
    writer.step_idle({"cycles": 2})
    assert read(writer, "ERR") == (0, 0)
    pins, out = writer.rows[-1]
    assert out.irq == 0


# CLOCK OUTPUTS
def random_case(seed):
    rng = random.Random(seed)
    ndom = rng.choice([2, 4])
    clocks = [{"draw": rng.choice(["fast", "slow", "near", "any"])} for _ in range(ndom)]
    return run([{"op": "idle", "cycles": 40}, {"op": "random", "count": 25}], clocks, ndom=ndom, seed=seed)


@pytest.mark.parametrize("seed", range(8))
def test_pulses_only_in_slots_with_bit_one(seed):
    writer = random_case(seed)
    model = writer.model
    end = occ.clk_edge(len(writer.rows))
    for burst in model.bursts:
        if len(burst.edges) < 6:
            continue
        slots = burst.edges[1:5]
        wanted = [slots[i] for i in range(4) if burst.cond >> i & 1]
        assert burst.passes == wanted
        edges, _ = model.output_edges(burst.domain, end)
        inside = [time for time in edges if burst.edges[0] < time <= burst.edges[5]]
        assert inside == wanted


@pytest.mark.parametrize("seed", range(8))
def test_no_short_phase(seed):
    writer = random_case(seed)
    model = writer.model
    end = occ.clk_edge(len(writer.rows))
    for d in range(model.ndom):
        shortest = min(occ.CLK_HALF, model.clocks[d].half)
        highs, lows = model.phases(d, end)
        assert all(length >= shortest for length in highs + lows)


def test_stuck_high_then_control_reset():
    steps = [{"op": "idle", "cycles": 40},
             {"op": "stop_clock", "domain": 1, "at": "burst", "slot": 1, "level": 1, "for_ps": 1500000},
             {"op": "capture", "drop_after_ack": 0}, {"op": "idle", "cycles": 10},
             {"op": "reset", "pin": "rst_n", "cycles": 6}, {"op": "idle", "cycles": 2},
             {"op": "shift", "count": 40}, {"op": "idle", "cycles": 400}, {"op": "shift", "count": 10}]
    writer = run(steps, [clock(3000, 15), clock(2000, 105)])
    model = writer.model
    assert [domain for _, domain in lost(writer)] == [1, 1]
    end = occ.clk_edge(len(writer.rows))
    highs, lows = model.phases(1, end)
    assert min(highs + lows) >= 1000
    # no shift pulse while the domain is stuck
    stop = [cycle for cycle, domain in model.notes_of("stop")][0]
    restart = (occ.clk_edge(stop) + 1500000 - occ.CLK_START) // occ.CLK_PERIOD
    assert not [t for t in model.slow_pulses[1] if stop <= t < restart]
    assert model.notes_of("return")


# CASE FILES
def case_files():
    return sorted(glob.glob(os.path.join(CASES, "*.json")))


def test_cases_are_many_and_cover_both_builds():
    files = case_files()
    assert 60 <= len(files) <= 90
    builds = {json.load(open(path))["ndom"] for path in files}
    assert builds == {2, 4}


@pytest.mark.parametrize("path", case_files(), ids=lambda path: os.path.basename(path)[:-5])
def test_case_builds(path, tmp_path):
    with open(path) as handle:
        case = json.load(handle)
    assert case["name"] == os.path.basename(path)[:-5]
    writer = occ_gen.build(case)
    writer.write(str(tmp_path / case["name"]))
    assert len(writer.rows) < 20000


def withdrawal_cases():
    return [path for path in case_files() if os.path.basename(path).startswith("withdrawal_")]


def reads_between(writer, first, last):
    names = set()
    for t in range(first, last):
        pins = writer.rows[t][0]
        if pins.psel and pins.penable and not pins.pwrite:
            names.add(occ.REG_NAMES[pins.paddr])
    return names


@pytest.mark.parametrize("path", withdrawal_cases(), ids=lambda path: os.path.basename(path)[:-5])
def test_withdrawal_case_reads_the_counters_after_each_capture(path):
    case = json.load(open(path))
    writer = occ_gen.build(case)
    captures = writer.model.captures
    withdrawals = []
    for capture, following in zip(captures, captures[1:] + [None]):
        lows = [t for t in range(capture["r"] + 1, capture["A"]) if not writer.rows[t][0].req]
        assert bool(lows) == bool(capture.get("withdrawn"))
        withdrawals += [capture["A"] - lows[0]] if lows else []
        # a request that rose in A is read after the capture it starts
        end = len(writer.rows) if following is None else following["r"]
        if following is not None and following["q"] == capture["A"]:
            end = following["A"]
        assert {"ERR", "CAPTURES", "LATENCY"} <= reads_between(writer, lows[0] if lows else capture["A"], end)
    assert 1 in withdrawals


@pytest.mark.parametrize("name", ["withdrawal_sweep", "withdrawal_sweep_reduced"])
def test_withdrawal_sweep_covers_r_plus_1_to_a(name):
    case = json.load(open(os.path.join(CASES, name + ".json")))
    writer = occ_gen.build(case)
    spans = {}
    for capture in writer.model.captures:
        r, a = capture["r"], capture["A"]
        lows = [t for t in range(r + 1, a + 1) if not writer.rows[t][0].req]
        if lows:
            spans.setdefault((a - r, tuple(capture["part"])), set()).add(lows[0] - r)
    assert len(spans) == 2
    for (span, _), offsets in spans.items():
        assert offsets == set(range(1, span + 1))
