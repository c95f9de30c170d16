"""Averaging cell over every pair of 8-bit angles, against the model and the cell's own rules."""

import cocotb
import numpy as np
from cocotb.triggers import Timer

from cpe_model import cell

WIDTH = 8
COUNT = 1 << WIDTH


def pack_bits(bits):
    return int("".join("1" if bit else "0" for bit in reversed(list(bits))), 2)


def unpack(word, width, count):
    mask = (1 << width) - 1
    return np.array([(word >> (index * width)) & mask for index in range(count)], dtype=np.int64)


def arc_distance(x, x_width, y, y_width, period):
    """Distance along the shorter arc, in radians for the given period."""
    turns = (x / (1 << x_width) - y / (1 << y_width)) % 1.0
    return np.minimum(turns, 1.0 - turns) * period


async def apply(dut, b, flags):
    a_reliable, a_valid, b_reliable, b_valid = flags
    dut.b.value = b
    dut.a_reliable.value = pack_bits(a_reliable)
    dut.a_valid.value = pack_bits(a_valid)
    dut.b_reliable.value = pack_bits(b_reliable)
    dut.b_valid.value = pack_bits(b_valid)
    await Timer(1, unit="ns")
    forward = (unpack(dut.forward_mean.value.to_unsigned(), WIDTH + 1, COUNT),
               unpack(dut.forward_reliable.value.to_unsigned(), 1, COUNT).astype(bool),
               unpack(dut.forward_valid.value.to_unsigned(), 1, COUNT).astype(bool))
    reverse = (unpack(dut.reverse_mean.value.to_unsigned(), WIDTH + 1, COUNT),
               unpack(dut.reverse_reliable.value.to_unsigned(), 1, COUNT).astype(bool),
               unpack(dut.reverse_valid.value.to_unsigned(), 1, COUNT).astype(bool))
    return forward, reverse


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_cell_exhaustive(dut):
    """All 65,536 angle pairs under all 16 combinations of R and V."""
    a = np.arange(COUNT)
    ones = np.ones(COUNT, dtype=bool)
    arc_checks = 0
    for b in range(COUNT):
        for combination in range(16):
            flags = tuple(ones * bool((combination >> bit) & 1) for bit in range(4))
            forward, reverse = await apply(dut, b, flags)
            want = cell(a, flags[0], flags[1], b, flags[2], flags[3], WIDTH)
            for got in (forward, reverse):
                assert np.array_equal(got[0], want[0]), f"mean, b={b}, flags {combination}"
                assert np.array_equal(got[1], want[1]), f"reliable, b={b}, flags {combination}"
                assert np.array_equal(got[2], want[2]), f"valid, b={b}, flags {combination}"
            if combination in (0b1111, 0b1010):
                # Both valid with equal R: shorter arc for both periods
                for period in (np.pi / 2, np.pi):
                    limit = period / 4 + 1e-12
                    assert (arc_distance(forward[0], WIDTH + 1, a, WIDTH, period) <= limit).all(), f"arc, b={b}"
                    assert (arc_distance(forward[0], WIDTH + 1, b, WIDTH, period) <= limit).all(), f"arc, b={b}"
                arc_checks += COUNT
                same = forward[0][b]
                assert same == 2 * b and forward[1][b], f"equal inputs {b} returned {same}"
    dut._log.info(f"shorter-arc checks on {arc_checks} pairs")


@cocotb.test(timeout_time=20, timeout_unit="us")
async def test_cell_tie_and_band(dut):
    """The tie at half a period and the edges of the R = 0 band, by hand."""
    ones = np.ones(COUNT, dtype=bool)
    forward, _ = await apply(dut, 0, (ones, ones, ones, ones))
    assert forward[0][128] == 128, "tie at half a period must take no correction"
    assert forward[0][129] == (129 + 256) % 512, "past half a period the mean moves by half a period"
    assert not forward[1][96] and not forward[1][160], "band edges 3/8 and 5/8 are unreliable"
    assert forward[1][95] and forward[1][161], "just outside the band is reliable"
    forward, _ = await apply(dut, 5, (ones, ones, ~ones, ones))
    assert (forward[0] == 2 * np.arange(COUNT)).all() and forward[1].all(), "a reliable input passes"
    forward, _ = await apply(dut, 5, (~ones, ones, ones, ~ones))
    assert (forward[0] == 2 * np.arange(COUNT)).all() and not forward[1].any(), "an invalid input is ignored"
