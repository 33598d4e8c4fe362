import random

import pytest

from model import occ_capture
from model.codec import capture_response

N = 15
L = 20


def rows_of(seed, n=N, length=L):
    rng = random.Random(seed)
    return [rng.getrandbits(n) for _ in range(length)]


def single(rows, k):
    return capture_response(rows, k, N)


def test_slow_together_single_pulses_equal_one_capture():
    capture = occ_capture.Capture({"domains": [{"slow": 1, "cond": "0001"}] * 4}, N)
    rows = rows_of(1)
    after, unknown, pulses = capture.apply(rows, None, N, L)
    assert pulses == [1, 1, 1, 1]
    assert after == [single(rows, k) for k in range(L)]
    assert not any(unknown)


def test_staggered_applies_domains_in_index_order():
    capture = occ_capture.Capture({"order": "staggered", "domains": [{"cond": "0001"}] * 4}, N)
    rows = rows_of(2)
    after, unknown, _ = capture.apply(rows, None, N, L)
    expected = list(rows)
    for d in range(4):
        chains = sum(1 << j for j in range(N) if j * 4 // N == d)
        expected = [(row & ~chains) | (single(expected, k) & chains) for k, row in enumerate(expected)]
    assert after == expected
    assert not any(unknown)


def test_together_at_speed_marks_reads_across_domains():
    capture = occ_capture.Capture({"domains": [{"cond": "0001"}, {"cond": "0001"}, {"enable": 0}, {"enable": 0}]}, N)
    _, unknown, pulses = capture.apply(rows_of(3), None, N, L)
    assert pulses == [1, 1, 0, 0]
    # chains 1 to 3 read chains of domain 1, and domain 1 reads only itself and domain 2
    seen = 0
    for value in unknown:
        seen |= value
    assert [j for j in range(N) if (seen >> j) & 1] == [1, 2, 3]


def test_condition_cells_hold_and_give_the_bits():
    spec = {"source": "chain", "cond_chain": 5, "order": "staggered"}
    capture = occ_capture.Capture(spec, N)
    rows = rows_of(4)
    after, _, pulses = capture.apply(rows, None, N, L)
    for k in range(L - occ_capture.COND_CELLS, L):
        assert (after[k] >> 5) & 1 == (rows[k] >> 5) & 1
    for d in range(4):
        bits = [(rows[L - 16 + 4 * d + i] >> 5) & 1 for i in range(4)]
        assert pulses[d] == sum(bits)


def test_latency_bounds_of_the_specification_example():
    together = occ_capture.Capture({}, N)
    staggered = occ_capture.Capture({"order": "staggered"}, N)
    assert together.latency_bound() == 40
    assert staggered.latency_bound() == 133
    assert together.return_wait(0) == 8


def test_short_chain_is_refused():
    capture = occ_capture.Capture({"cond_chain": 2}, N)
    with pytest.raises(occ_capture.CaptureError):
        capture.apply(rows_of(5, length=16), None, N, 16)


def test_lost_clock_freezes_the_domain_from_its_capture_on():
    spec = {"order": "staggered", "limit": 40, "domains": [{"cond": "0011"}] * 4,
            "lost": {"domain": 3, "pattern": 1, "pulses": 1}}
    capture = occ_capture.Capture(spec, N)
    frozen = sum(1 << j for j in range(N) if j * 4 // N == 3)
    _, unknown, pulses = capture.apply(rows_of(6), None, N, L, 0)
    assert pulses == [2, 2, 2, 2] and not any(unknown)
    _, unknown, pulses = capture.apply(rows_of(6), None, N, L, 1)
    assert pulses == [2, 2, 2, 1] and all(x == frozen for x in unknown)
    _, unknown, pulses = capture.apply(rows_of(6), None, N, L, 2)
    assert pulses == [2, 2, 2, 0] and all(x & frozen == frozen for x in unknown)
    # the lost burst runs until the watchdog, N + 1 cycles
    assert capture.latency_bound(1) - capture.latency_bound(0) == 41 - capture.burst(3)
    assert capture.latency_bound(2) == capture.latency_bound(0) - capture.burst(3)
