import pytest

from cvy_frames import can_beats, can_priority, dlc_to_length, length_to_dlc, valid_length

FD_LENGTHS = [0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64]


@pytest.mark.parametrize("dlc", range(16))
def test_dlc_lengths(dlc):
    assert dlc_to_length(dlc, 1) == FD_LENGTHS[dlc]
    assert dlc_to_length(dlc, 0) == min(dlc, 8)


def test_smallest_code():
    for length in FD_LENGTHS:
        dlc = length_to_dlc(length)
        assert dlc_to_length(dlc, 1) == length
        assert all(dlc_to_length(code, 1) != length for code in range(dlc))
    assert length_to_dlc(8) == 8


def test_valid_lengths():
    assert [n for n in range(70) if valid_length(n, 1)] == FD_LENGTHS
    assert [n for n in range(70) if valid_length(n, 0)] == list(range(9))


def test_beats():
    assert [can_beats(n) for n in (0, 1, 8, 9, 12, 16, 64)] == [1, 1, 1, 2, 2, 2, 8]


def test_priority_is_arbitration_order():
    # standard 0x123 beats every extended frame with the same base identifier
    standard = can_priority(0x123, 0)
    extended = can_priority(0x123 << 18 | 5, 1)
    assert standard < extended
    assert can_priority(0x122 << 18 | 0x3FFFF, 1) < standard
    assert can_priority(0x7FF, 0) == 0x7FF << 19
    assert can_priority(0x1FFFFFFF, 1) == (1 << 30) - 1
