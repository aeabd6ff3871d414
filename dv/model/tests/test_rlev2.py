import random

import pytest

from orcmodel.desc import Err
from orcmodel.rlev2 import (MASK64, WIDTHS, Encoder, RunType, code_of, decode, pack_bits, patched_base_run,
                            to_signed, unzigzag, varint, zigzag)

# published RLEv2 examples of the ORC specification
SPEC_SHORT_REPEAT = ([10000] * 5, "0a2710")
SPEC_DIRECT = ([23713, 43806, 57005, 48879], "5e035ca1ab1edeadbeef")
SPEC_DELTA = ([2, 3, 5, 7, 11, 13, 17, 19, 23, 29], "c609020222424246")
SPEC_PATCHED = ([2030, 2000, 2020, 1000000, 2040, 2050, 2060, 2070, 2080, 2090, 2100, 2110, 2120, 2130, 2140,
                 2150, 2160, 2170, 2180, 2190],
                "8e132b2107d01e00147028323c46505a646e78828c96a0aab4befce8")


def value_range(signed, bits):
    if signed:
        return -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return 0, (1 << bits) - 1


def random_values(rng, signed, bits, count):
    low, high = value_range(signed, bits)
    return [rng.randint(low, high) for _ in range(count)]


def roundtrip(encoder):
    result = decode(bytes(encoder.data), encoder.signed)
    assert result.error is None
    assert result.values == encoder.values
    assert [(run.offset, run.end, run.kind, run.count, run.first) for run in result.runs] == \
        [(run.offset, run.end, run.kind, run.count, run.first) for run in encoder.runs]
    return result


def test_zigzag_and_varint():
    assert [zigzag(value) for value in (0, -1, 1, -2, 2)] == [0, 1, 2, 3, 4]
    assert zigzag(-(1 << 63)) == MASK64
    assert unzigzag(MASK64) == -(1 << 63)
    assert varint(0) == b"\x00"
    assert varint(300) == b"\xac\x02"
    assert len(varint(MASK64)) == 10


def test_width_codes():
    assert len(WIDTHS) == 32
    assert [WIDTHS[code] for code in (0, 23, 24, 25, 26, 27, 28, 29, 30, 31)] == \
        [1, 24, 26, 28, 30, 32, 40, 48, 56, 64]
    with pytest.raises(ValueError):
        code_of(25)


@pytest.mark.parametrize("values, expected", [SPEC_SHORT_REPEAT, SPEC_DIRECT, SPEC_DELTA, SPEC_PATCHED])
def test_spec_examples_decode_and_encode(values, expected):
    assert decode(bytes.fromhex(expected), False).values == values
    encoder = Encoder(False)
    assert encoder.auto(values).hex() == expected


def test_document_delta():
    encoder = Encoder(False)
    run = encoder.delta([500, 510, 550, 555])
    assert run[0] >> 6 == RunType.DELTA
    assert (run[0] >> 1 & 31) == code_of(6)
    assert run[2:4] == varint(500)
    assert run[4:5] == varint(zigzag(10))
    assert run[5:] == pack_bits([40, 5], 6)
    roundtrip(encoder)


def test_document_patched_base():
    encoder = Encoder(False)
    run = encoder.patched_base([2030, 2000, 2020, 1026010, 2040], width=8)
    assert run[0] >> 6 == RunType.PATCHED_BASE
    assert run[0] >> 1 & 31 == code_of(8)
    assert run[2] >> 5 == 1 and run[4:6] == (2000).to_bytes(2, "big")
    assert run[2] & 31 == code_of(12)
    assert run[3] >> 5 == 1 and run[3] & 31 == 1
    entry = int.from_bytes(run[-2:], "big") >> 2
    assert entry >> 12 == 3 and entry & 0xFFF == 4000
    assert list(run[6:11]) == [30, 0, 20, 1026010 - 2000 - (4000 << 8), 40]
    roundtrip(encoder)


def test_fixed_delta_decreasing_through_wrap():
    unsigned = Encoder(False)
    values = [(7 - 3 * index) & MASK64 for index in range(40)]
    run = unsigned.delta(values)
    assert run[0] >> 1 & 31 == 0 and len(run) == 4
    roundtrip(unsigned)

    signed = Encoder(True)
    values = [to_signed((-(1 << 63) + 10 - 4 * index) & MASK64) for index in range(30)]
    assert values[0] < 0 < values[-1]
    signed.delta(values)
    roundtrip(signed)


def test_delta_counts_one_and_two():
    for signed in (False, True):
        encoder = Encoder(signed)
        encoder.delta([5])
        encoder.delta([-3 if signed else 3, 9])
        encoder.delta([1, 2], width=4)
        roundtrip(encoder)
    assert Encoder(False).delta([5]) == bytes((0xC0, 0x00, 0x05, 0x00))


def test_delta_signs_and_forced_widths():
    encoder = Encoder(True)
    encoder.delta([100, 90, 85, 60, 59, 59, -1000])
    encoder.delta([0, 0, 3, 4, 100])
    encoder.delta([1, 3, 5, 7], width=2)
    encoder.delta([0, 1 << 62, -(1 << 63), 1 << 62])
    roundtrip(encoder)
    with pytest.raises(ValueError):
        encoder.delta([1, 2, 4], width=0)
    with pytest.raises(ValueError):
        encoder.delta([1, 2, 4], width=1)
    with pytest.raises(ValueError):
        encoder.delta([])
    with pytest.raises(ValueError):
        encoder.delta(list(range(513)))


@pytest.mark.parametrize("signed", [False, True])
def test_short_repeat_every_size(signed):
    encoder = Encoder(signed)
    for size in range(1, 9):
        low, high = value_range(signed, 8 * size)
        encoder.short_repeat(high, 3 + size % 8)
        encoder.short_repeat(low, 10)
        encoder.short_repeat(0, 3, size=size)
    result = roundtrip(encoder)
    assert {run.kind for run in result.runs} == {RunType.SHORT_REPEAT}
    with pytest.raises(ValueError):
        encoder.short_repeat(1, 11)
    with pytest.raises(ValueError):
        encoder.short_repeat(1, 2)


@pytest.mark.parametrize("signed", [False, True])
def test_direct_every_width(signed):
    rng = random.Random(1)
    encoder = Encoder(signed)
    for width in WIDTHS:
        values = random_values(rng, signed, width, rng.randint(1, 40))
        if signed:
            values = [value >> 1 for value in values]
        encoder.direct(values, width=width)
        encoder.direct(values)
    encoder.direct(random_values(rng, signed, 64, 512))
    result = roundtrip(encoder)
    assert {run.width for run in result.runs} == set(WIDTHS)


@pytest.mark.parametrize("signed", [False, True])
def test_delta_every_width(signed):
    rng = random.Random(2)
    encoder = Encoder(signed)
    for width in WIDTHS[1:]:
        step_high = (1 << min(width, 62)) - 1
        start = rng.randint(-1000, 1000) if signed else rng.randint(0, 1000)
        values = [start]
        direction = rng.choice((1, -1)) if signed else 1
        for _ in range(rng.randint(3, 60)):
            step = rng.randint(0, step_high) * direction
            if signed:
                values.append(to_signed(values[-1] + step))
            else:
                values.append((values[-1] + step) & MASK64)
        encoder.delta(values, width=max(width, 2))
    roundtrip(encoder)


def test_patched_base_fillers_and_wide_entries():
    encoder = Encoder(False)
    values = [5] * 512
    values[300] = 1 << 40
    values[511] = 1 << 41
    run = encoder.patched_base(values, width=8)
    assert run[3] >> 5 == 7
    roundtrip(encoder)

    encoder = Encoder(False)
    values = [7] * 512
    values[511] = 1 << 30
    encoder.patched_base(values, width=4)
    result = roundtrip(encoder)
    assert result.runs[0].kind == RunType.PATCHED_BASE

    encoder = Encoder(True)
    rng = random.Random(3)
    for _ in range(20):
        count = rng.randint(20, 512)
        values = [rng.randint(-500, 500) for _ in range(count)]
        for index in rng.sample(range(count), max(1, count // 25)):
            values[index] = rng.randint(1 << 33, 1 << 38) * rng.choice((1, -1))
        encoder.patched_base(values)
    result = roundtrip(encoder)
    assert {run.kind for run in result.runs} == {RunType.PATCHED_BASE}


def test_patched_base_base_sign_and_64_bit_patches():
    encoder = Encoder(True)
    encoder.patched_base([-7000, -7100] + [-7050] * 30 + [1 << 62])
    encoder.patched_base([-(1 << 63) + 1, 0, 5, 9] + [3] * 40 + [(1 << 63) - 1])
    roundtrip(encoder)
    unsigned = Encoder(False)
    unsigned.patched_base([MASK64 - 4, MASK64 - 3, MASK64 - 1] * 10 + [MASK64])
    roundtrip(unsigned)


@pytest.mark.parametrize("signed", [False, True])
def test_auto_roundtrip_random(signed):
    rng = random.Random(4 + signed)
    values = []
    for _ in range(60):
        shape = rng.randrange(6)
        count = rng.randint(1, 700)
        if shape == 0:
            values += [rng.randint(-50 if signed else 0, 50)] * rng.randint(1, 14)
        elif shape == 1:
            start, step = rng.randint(0, 1 << 20), rng.randint(-3 if signed else 0, 40)
            values += [start + step * index for index in range(count)]
        elif shape == 2:
            values += random_values(rng, signed, rng.choice((4, 9, 17, 33, 64)), count)
        elif shape == 3:
            run = [rng.randint(0, 200) for _ in range(count)]
            for index in rng.sample(range(count), max(1, count // 30)):
                run[index] = rng.randint(1 << 30, 1 << 50)
            values += run
        elif shape == 4:
            values += sorted(rng.randint(0, 1 << 24) for _ in range(count))
        else:
            values += [rng.choice((1, 1, 1, 2, 3)) for _ in range(count)]
    encoder = Encoder(signed)
    encoder.auto(values)
    result = roundtrip(encoder)
    assert {run.kind for run in result.runs} == set(RunType)


def test_auto_keeps_run_limits():
    encoder = Encoder(False)
    encoder.auto([9] * 1100 + list(range(1200)))
    result = roundtrip(encoder)
    assert max(run.count for run in result.runs) == 512


def test_encoder_rejects_out_of_range_values():
    with pytest.raises(ValueError):
        Encoder(False).direct([-1])
    with pytest.raises(ValueError):
        Encoder(True).direct([1 << 63])
    with pytest.raises(ValueError):
        Encoder(False).direct([1 << 64])


def test_truncated_runs():
    encoder = Encoder(True)
    runs = [encoder.short_repeat(-300, 4), encoder.direct([1, -2, 3]), encoder.delta([1, 5, 2, 9]),
            encoder.delta([10 ** 12, 10 ** 12 + 1]),
            encoder.patched_base([3, 4, 5] * 7 + [1 << 40], width=4)]
    offset = 0
    for run in runs:
        for cut in range(1, len(run)):
            data = bytes(encoder.data[:offset + cut])
            result = decode(data, True)
            assert result.error.code == Err.HDR_TRUNCATED
            assert result.error.offset == offset
            assert len(result.runs) == len(encoder.runs[:runs.index(run)])
            assert decode(data, True, final=False).error is None
        offset += len(run)


def test_varint_over_ten_bytes():
    good = bytes((0xC0, 0x00)) + b"\xff" * 9 + b"\x01" + b"\x00"
    assert decode(good, False).values == [MASK64]
    bad = bytes((0x40, 0x00, 0x01)) + bytes((0xC0, 0x01)) + b"\x80" * 10 + b"\x00\x00"
    result = decode(bad, False)
    assert result.error.code == Err.HDR_VARINT and result.error.offset == 3
    assert result.values == [0]
    short = bytes((0xC0, 0x01)) + b"\x80" * 5
    assert decode(short, False).error.code == Err.HDR_TRUNCATED
    delta_base = bytes((0xC0, 0x01, 0x00)) + b"\x80" * 10 + b"\x00"
    assert decode(delta_base, False).error.code == Err.HDR_VARINT


def test_patched_base_width_over_64():
    run = patched_base_run(8, 0, [1, 2], 64, 1, [])
    result = decode(run, False)
    assert result.error.code == Err.HDR_PB_WIDTH and result.error.offset == 0
    assert decode(run[:4], False).error.code == Err.HDR_PB_WIDTH
    assert decode(patched_base_run(8, 0, [1, 2], 56, 8, [1 << 56 | 3]), False).values == [1, 2 | 3 << 8]


@pytest.mark.parametrize("entries, code", [
    ([1 << 12 | 5, 0 << 12 | 6], Err.HDR_PB_INDEX),
    ([3 << 12 | 5, 255 << 12 | 0], Err.HDR_PB_FILLER),
    ([20 << 12 | 5], Err.HDR_PB_INDEX),
    ([255 << 12, 255 << 12], Err.HDR_PB_FILLER),
])
def test_patch_list_faults(entries, code):
    prefix = Encoder(False).direct([1, 2, 3])
    run = patched_base_run(8, 100, list(range(20)), 12, 8, entries)
    result = decode(prefix + run, False)
    assert result.error.code == code and result.error.offset == len(prefix)
    assert result.values == [1, 2, 3]


def test_patch_list_index_after_filler():
    data = [1] * 300
    run = patched_base_run(4, 0, data, 4, 8, [255 << 4, 0 << 4 | 1, 1 << 4 | 2])
    values = decode(run, False).values
    assert values[255] == 1 | 1 << 4 and values[256] == 1 | 2 << 4
    run = patched_base_run(4, 0, data, 4, 8, [2 << 4 | 1, 255 << 4, 0 << 4 | 2])
    assert decode(run, False).values[257] == 1 | 2 << 4


def test_truncated_patch_list_with_bad_index():
    run = patched_base_run(8, 0, list(range(10)), 8, 8, [2 << 8 | 1, 0 << 8 | 1, 1 << 8 | 1])
    result = decode(run[:-1], False)
    assert result.error.code == Err.HDR_TRUNCATED
    assert result.error.codes == {Err.HDR_TRUNCATED, Err.HDR_PB_INDEX}


def test_patched_base_unbuilt():
    prefix = Encoder(False).short_repeat(4, 3)
    run = Encoder(False).patched_base(SPEC_PATCHED[0])
    result = decode(prefix + run, False, pb_built=False)
    assert result.error.code == Err.HDR_PB_UNBUILT and result.error.offset == len(prefix)
    assert decode(prefix + run[:1], False, pb_built=False).error.code == Err.HDR_PB_UNBUILT
