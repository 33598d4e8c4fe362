import glob
import json
import os

import pytest

from model import stream_check
from model.gd_gen import generate

CASES = sorted(glob.glob(os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases", "*.json")))


def load(path):
    with open(path) as handle:
        case = json.load(handle)
    case.setdefault("name", os.path.splitext(os.path.basename(path))[0])
    return case


def vectors(path, folder):
    case = load(path)
    generate(case, str(folder))
    return case["m"]


@pytest.mark.parametrize("path", CASES, ids=[os.path.splitext(os.path.basename(path))[0] for path in CASES])
def test_every_case_reads_back(path, tmp_path):
    m = vectors(path, tmp_path)
    result = stream_check.check(str(tmp_path), m)
    assert result.opens and result.decodes and result.issues


# READER SELF-CHECKS
def rewrite(folder, name, change):
    path = os.path.join(folder, name)
    with open(path) as handle:
        lines = handle.read().split()
    change(lines)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def sampled_cycles(folder):
    with open(os.path.join(folder, "trace.hex")) as handle:
        trace = [int(line, 16) for line in handle.read().split()]
    return [t for t, line in enumerate(trace) if (line >> 16) & 3 == 3]


@pytest.fixture(scope="module")
def literal_vectors(tmp_path_factory):
    folder = tmp_path_factory.mktemp("literal")
    m = vectors(os.path.join(os.path.dirname(CASES[0]), "literal_n32.json"), folder)
    return str(folder), m


def corrupted(source, tmp_path, name, change):
    folder = str(tmp_path / "copy")
    os.makedirs(folder)
    for file in os.listdir(source):
        with open(os.path.join(source, file)) as handle, open(os.path.join(folder, file), "w") as out:
            out.write(handle.read())
    rewrite(folder, name, change)
    return folder


@pytest.mark.parametrize("which", [0, 5, -2])
def test_flipped_stream_bit_is_found(literal_vectors, tmp_path, which):
    source, m = literal_vectors
    cycle = sampled_cycles(source)[which]

    def flip(lines):
        lines[cycle] = "%016x" % (int(lines[cycle], 16) ^ 1)

    with pytest.raises(stream_check.Mismatch):
        stream_check.check(corrupted(source, tmp_path, "trace.hex", flip), m)


def test_changed_slice_is_found(literal_vectors, tmp_path):
    source, m = literal_vectors

    def change(lines):
        lines[3] = "%0*x" % (len(lines[3]), int(lines[3], 16) ^ 1)

    with pytest.raises(stream_check.Mismatch):
        stream_check.check(corrupted(source, tmp_path, "scan_in.hex", change), m)


def test_extra_bits_after_end_are_found(literal_vectors, tmp_path):
    source, m = literal_vectors
    cycle = sampled_cycles(source)[-1]

    def pad(lines):
        lines[cycle] = "%016x" % (int(lines[cycle], 16) | 0x8000)

    with pytest.raises(stream_check.Mismatch, match="after the end of stream"):
        stream_check.check(corrupted(source, tmp_path, "trace.hex", pad), m)
