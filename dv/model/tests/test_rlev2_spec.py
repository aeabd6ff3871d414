# Byte strings entered by hand from the RLEv2 layout of the ORC specification, with the values worked
# out by hand. None of them comes from the project's encoder, so the decoder is checked on its own.
import pytest

from orcmodel.rlev2 import RunType, decode

TOP64 = (1 << 64) - 1
LOW63 = -(1 << 63)
HIGH63 = (1 << 63) - 1
FF8 = "ff" * 8


def values_of(text, signed):
    result = decode(bytes.fromhex(text.replace(" ", "")), signed)
    assert result.error is None, result.error
    return result.values


# short repeat: 00, value bytes - 1, count - 3
@pytest.mark.parametrize("text, signed, values", [
    ("00 00", False, [0] * 3),
    ("00 01", True, [-1] * 3),
    ("07 ff", False, [255] * 10),
    ("14 010203", False, [0x010203] * 7),
    ("21 8000000001", False, [0x8000000001] * 4),
    ("21 8000000001", True, [-0x4000000001] * 4),
    ("3f " + FF8, False, [TOP64] * 10),
    ("3f " + FF8, True, [LOW63] * 10),
    ("38 ffffffffffffff fe", True, [HIGH63] * 3),
    ("38 8000000000000000", False, [1 << 63] * 3),
])
def test_short_repeat_bytes(text, signed, values):
    assert values_of(text, signed) == values


# direct: 01, width code, count - 1; values packed most significant bit first
@pytest.mark.parametrize("text, signed, values", [
    ("4008 b280", False, [1, 0, 1, 1, 0, 0, 1, 0, 1]),
    ("4407 29cbb8", False, [1, 2, 3, 4, 5, 6, 7, 0]),
    ("4802 f822", False, [31, 0, 17]),
    ("4802 f822", True, [-16, 0, -9]),
    ("6e02 000001 000002 ffffff", True, [-1, 1, -(1 << 23)]),
    ("7000 ffffffc0", False, [(1 << 26) - 1]),
    ("7201 8000001ffffffe", False, [0x8000001, 0xFFFFFFE]),
    ("7400 80000004", False, [0x20000001]),
    ("7801 0102030405 ffffffffff", False, [0x0102030405, 0xFFFFFFFFFF]),
    ("7a00 123456789abc", False, [0x123456789ABC]),
    ("7c00 80000000000001", False, [0x80000000000001]),
    ("7e01 " + FF8 + "8000000000000000", False, [TOP64, 1 << 63]),
    ("7e01 ffffffffffffff fe " + FF8, True, [HIGH63, LOW63]),
])
def test_direct_bytes(text, signed, values):
    assert values_of(text, signed) == values


def test_direct_512_values_of_9_bits():
    # 0x1ff and 0 alternate, so four pairs fill nine bytes
    text = "51ff" + "ff803fe00ff803fe00" * 64
    result = decode(bytes.fromhex(text), False)
    assert result.error is None
    assert result.values == [0x1FF, 0] * 256
    assert [(run.kind, run.count, run.end) for run in result.runs] == [(RunType.DIRECT, 512, 2 + 576)]


# patched base: 10, width code, count - 1, base bytes - 1, patch width code, gap width - 1, list length
def test_patched_negative_base_zero_patch_and_filler():
    # width 4, 300 values, base 0x85 (-5), patch width 4, gap width 8, entries of 12 bits:
    # gap 3 patch 0, filler, gap 41 patch 0xf (index 299)
    text = "872b03e3 85" + "5a" * 150 + "030ff029f0"
    for signed in (False, True):
        values = decode(bytes.fromhex(text.replace(" ", "")), signed).values
        expected = [0, 5] * 150
        expected[299] = -5 + (10 | 0xF << 4)
        assert values == expected


def test_patched_eight_byte_bases():
    # width 64, two values, base -(2^63 - 1), no patches; the first sum wraps to 2^63
    text = "be01e000 " + FF8 + FF8 + "00" * 8
    assert values_of(text, False) == [1 << 63, 1 + (1 << 63)]
    assert values_of(text, True) == [LOW63, LOW63 + 1]
    # a set sign bit over a zero magnitude is a base of 0
    assert values_of("8203e000 8000000000000000 e4", False) == [3, 2, 1, 0]


def test_patched_entry_width_rounds_up():
    # gap width 3 and patch width 24 give 27 bits, stored as entries of 28 bits
    text = "82031742 00 6c 1abcdef2000001"
    assert values_of(text, False) == [1, 2 | 0xABCDEF << 2, 3, 0 | 1 << 2]


def test_patched_gap_255_with_a_patch():
    # a gap of 255 with a non-zero patch is a patch, not a filler
    text = "80ff00e1 00" + "00" * 32 + "ff80"
    values = values_of(text, False)
    assert values == [0] * 255 + [2]


def test_patched_spec_example_last_group():
    # 20 values in two lane groups, the patch at index 19 with gap width 5 and patch width 12
    data = "1e00147028323c46505a646e78828c96a0aab4be"
    entry = 19 << 12 | 0xF3A
    text = "8e132b81 07d0" + data + f"{entry << 7:06x}"
    values = values_of(text, False)
    assert values[19] == 2000 + (0xBE | 0xF3A << 8)
    assert values[3] == 2000 + 0x70


# delta: 11, width code (0 for a fixed delta), count - 1, base varint, zigzag delta base, deltas
@pytest.mark.parametrize("text, signed, values", [
    ("c004 05 03", True, [-3, -5, -7, -9, -11]),
    ("c003 64 0d", False, [100, 93, 86, 79]),
    ("c605 e807 13 1f07", False, [1000, 990, 989, 974, 974, 967]),
    ("c604 07 00 3050", False, [7, 7, 10, 10, 15]),
    ("c001 ac02 02", False, [300, 301]),
    ("c201 05 03 0009", False, [5, 3, 9, 9, 9]),
    ("c000 818001 7f", False, [16385]),
    ("c002 " + "ff" * 9 + "01 fe" + "ff" * 8 + "01", True, [LOW63, -1, HIGH63 - 1]),
    ("c002 " + "ff" * 9 + "01 02", False, [TOP64, 0, 1]),
    ("fe02 00 01 " + FF8, False, [0, TOP64, 0]),
])
def test_delta_bytes(text, signed, values):
    assert values_of(text, signed) == values
