import random

import pytest

from orcmodel import chunks
from orcmodel.deflate import faulty_body, zeros_then_fault
from orcmodel.desc import Codec, Descriptor, Err, Mode, Op, Record, Status, Width, WriteId
from orcmodel.model import aborted, bus_error, run_job
from orcmodel.rlev2 import MASK64, Encoder, patched_base_run

STREAM = 0x10_0000_0000
BITMAP_IN = 0x20_0000_0000
OUTPUT = 0x30_0000_0000
BITMAP_OUT = 0x40_0000_0000
RECORD = 0x50_0000_0000


class Memory:
    def __init__(self):
        self.regions = {}

    def put(self, address, data):
        self.regions[address] = bytes(data)

    def read(self, address, length):
        for base, data in self.regions.items():
            if base <= address and address + length <= base + len(data):
                return data[address - base:address - base + length]
        raise AssertionError(f"model read {length} bytes at {address:#x} outside memory")


def job(stream, count, width=Width.W64, signed=False, codec=Codec.NONE, chunk_limit=0, out_cap=None, **fields):
    memory = Memory()
    memory.put(STREAM, stream)
    bits = 8 << width
    desc = Descriptor(stream_addr=STREAM, codec=codec, width=width, signed=signed, stream_len=len(stream),
                      chunk_limit=chunk_limit, count=count,
                      out_cap=count * bits // 8 if out_cap is None else out_cap, out_addr=OUTPUT,
                      bmi_addr=BITMAP_IN, bmo_addr=BITMAP_OUT, record_addr=RECORD, **fields)
    return desc, memory


def run(desc, memory, inf_enable=False, flt_enable=True, **options):
    return run_job(desc, memory.read, inf_enable=inf_enable, flt_enable=flt_enable, **options)


def error(expected):
    return (expected.status, expected.code, expected.stream_offset, expected.decoded_offset)


def le(values, size):
    return b"".join((value & (1 << 8 * size) - 1).to_bytes(size, "little") for value in values)


def test_done_matches_encoder_originals():
    rng = random.Random(6)
    for signed in (False, True):
        encoder = Encoder(signed)
        encoder.auto([rng.randint(-(1 << 40), 1 << 40) if signed else rng.randrange(1 << 40) for _ in range(900)])
        encoder.short_repeat(-3 if signed else 3, 7)
        encoder.delta([9, 19, 29, 39])
        desc, memory = job(bytes(encoder.data), len(encoder.values), signed=signed)
        expected = run(desc, memory)
        assert expected.status == Status.DONE
        assert expected.output == le(encoder.values, 8)
        assert (expected.values, expected.rows, expected.out_bytes, expected.bmo_bytes) == \
            (len(encoder.values), len(encoder.values), 8 * len(encoder.values), 0)
        assert expected.bitmap is None
        assert expected.matches(expected.record.pack(3))
        assert expected.windows == [(WriteId.OUTPUT, OUTPUT, desc.out_cap), (WriteId.RECORD, RECORD, 64)]


@pytest.mark.parametrize("width", list(Width))
@pytest.mark.parametrize("signed", [False, True])
def test_value_width_bounds(width, signed):
    bits = 8 << width
    low, high = (-(1 << bits - 1), (1 << bits - 1) - 1) if signed else (0, (1 << bits) - 1)
    encoder = Encoder(signed)
    encoder.direct([low, high, 0])
    fine = bytes(encoder.data)
    desc, memory = job(fine, 3, width=width, signed=signed)
    expected = run(desc, memory)
    assert expected.status == Status.DONE and expected.output == le([low, high, 0], bits // 8)
    if bits == 64:
        return
    for outside in (low - 1, high + 1):
        if not signed and outside < 0:
            continue
        encoder = Encoder(signed)
        encoder.short_repeat(1, 5)
        encoder.direct([low, outside, high])
        desc, memory = job(bytes(encoder.data), 8, width=width, signed=signed)
        expected = run(desc, memory)
        assert error(expected) == (Status.ERROR, Err.DEC_WIDTH, 2, 2)
        assert (expected.values, expected.rows, expected.out_bytes) == (0, 0, 0)
        assert expected.output == le([1] * 5 + [low], bits // 8)


def test_count_over_and_short():
    encoder = Encoder(False)
    encoder.short_repeat(1, 10)
    encoder.direct(list(range(20)))
    stream = bytes(encoder.data)
    expected = run(*job(stream, 10))
    assert error(expected) == (Status.ERROR, Err.DEC_COUNT_OVER, 2, 2)
    assert expected.output == le([1] * 10, 8)
    expected = run(*job(stream, 9))
    assert error(expected) == (Status.ERROR, Err.DEC_COUNT_OVER, 0, 0)
    expected = run(*job(stream, 31))
    assert error(expected) == (Status.ERROR, Err.DEC_COUNT_SHORT, len(stream), len(stream))
    assert run(*job(stream, 30)).status == Status.DONE


def test_empty_streams():
    for codec in (Codec.NONE, Codec.ZLIB):
        expected = run(*job(b"", 0, codec=codec, chunk_limit=100))
        assert expected.status == Status.DONE and expected.output == b""
        expected = run(*job(b"", 4, codec=codec, chunk_limit=100))
        assert error(expected) == (Status.ERROR, Err.DEC_COUNT_SHORT, 0, 0)
    stream = chunks.frame_stored(b"", [0, 0])
    expected = run(*job(stream, 0, codec=Codec.ZLIB, chunk_limit=100))
    assert expected.status == Status.DONE
    expected = run(*job(stream, 1, codec=Codec.ZLIB, chunk_limit=100))
    assert error(expected) == (Status.ERROR, Err.DEC_COUNT_SHORT, 6, 0)


def test_output_capacity():
    encoder = Encoder(True)
    encoder.direct(list(range(-20, 20)))
    stream = bytes(encoder.data)
    expected = run(*job(stream, 40, width=Width.W16, out_cap=80))
    assert expected.status == Status.DONE and expected.out_bytes == 80
    expected = run(*job(stream, 40, width=Width.W16, signed=True, out_cap=79))
    assert error(expected) == (Status.ERROR, Err.OUT_OVERFLOW, 0, 0)
    assert len(expected.output) == 79
    expected = run(*job(stream, 41, width=Width.W16, signed=True, out_cap=0))
    assert [outcome.record.code for outcome in expected.outcomes] == [Err.OUT_OVERFLOW, Err.DEC_COUNT_SHORT]


def test_descriptor_check_order():
    checks = [
        (dict(codec=3, chunk_limit=0, mode=7, op_a=7, stream_addr=(1 << 40) - 1), Err.DESC_CODEC),
        (dict(codec=Codec.ZLIB, chunk_limit=0, mode=7), Err.DESC_CHUNK_LIMIT),
        (dict(codec=Codec.ZLIB, chunk_limit=0x80_0000), Err.DESC_CHUNK_LIMIT),
        (dict(codec=Codec.NONE, chunk_limit=0, mode=4, op_a=7), Err.DESC_MODE),
        (dict(mode=Mode.PRED, op_b=6, out_addr=(1 << 40) - 64, out_cap=65), Err.DESC_OPERATOR),
        (dict(mode=Mode.PRED_BITMAP, op_a=6), Err.DESC_OPERATOR),
        (dict(mode=Mode.BITMAP, op_a=7, out_addr=(1 << 40) - 64, out_cap=65), Err.DESC_WINDOW),
        (dict(stream_addr=(1 << 40) - 8, stream_len=9), Err.DESC_WINDOW),
        (dict(mode=Mode.BITMAP, bmi_addr=(1 << 40) - 64 + 63, count=8 * 65), Err.DESC_WINDOW),
        (dict(mode=Mode.PRED, bmo_enable=True, bmo_addr=(1 << 40) - 64, count=8 * 65), Err.DESC_WINDOW),
    ]
    for fields, code in checks:
        desc = Descriptor(**{"record_addr": RECORD + 5, "out_cap": 0, **fields})
        expected = run_job(desc, None, inf_enable=False, flt_enable=True, filter_built=True)
        assert error(expected) == (Status.ERROR, code, 0, 0), fields
        assert expected.rejected and expected.windows == [(WriteId.RECORD, RECORD, 64)]
        assert expected.output == b""

    fine = [dict(stream_addr=(1 << 40) - 8, stream_len=8),
            dict(mode=Mode.BITMAP, bmo_addr=(1 << 40) - 64, count=8 * 65),
            dict(mode=Mode.PRED, bmo_addr=(1 << 40) - 64, count=8 * 65),
            dict(codec=Codec.ZLIB, chunk_limit=0x7F_FFFF)]
    for fields in fine:
        desc = Descriptor(**{"out_cap": 0, **fields})
        assert not run_job(desc, lambda address, length: bytes(length), inf_enable=False, flt_enable=True,
                           filter_built=True).rejected, fields


def test_filter_modes_refused_until_built():
    desc, memory = job(Encoder(False).short_repeat(2, 3), 3, mode=Mode.PRED)
    assert run(desc, memory).code == Err.DESC_MODE
    assert run(desc, memory, flt_enable=False, filter_built=True).code == Err.DESC_MODE
    assert run(desc, memory, filter_built=True).status == Status.DONE


def test_zlib_offsets_follow_chunk_headers():
    encoder = Encoder(False)
    encoder.direct(list(range(100)))
    encoder.delta([5, 6, 7, 8, 9])
    encoder.direct([300, 1, 2])
    data = bytes(encoder.data)
    bad_run = encoder.runs[2].offset
    assert bad_run == 94
    plan = [(60, "stored"), (30, "zlib"), (5, "stored"), (len(data) - 95, "zlib")]
    stream = chunks.frame(data, plan)
    desc, memory = job(stream, 108, width=Width.W8, codec=Codec.ZLIB, chunk_limit=1000)
    expected = run(desc, memory, inf_enable=True)
    third_header = 3 + 60 + 3 + len(chunks.deflate(data[60:90]))
    assert error(expected) == (Status.ERROR, Err.DEC_WIDTH, third_header, bad_run)

    desc.width = Width.W16
    desc.out_cap = 216
    expected = run(desc, memory, inf_enable=True)
    assert expected.status == Status.DONE and expected.output == le(encoder.values, 2)
    assert run(desc, memory, inf_enable=False).code == Err.CHUNK_NO_INFLATE
    assert run(desc, memory, inf_enable=False).stream_offset == 63


def test_chunk_errors_through_model():
    encoder = Encoder(False)
    encoder.direct(list(range(50)))
    data = bytes(encoder.data)
    good = chunks.frame_stored(data, [30, len(data) - 30])
    for tail, code in ((b"\x01\x00", Err.CHUNK_PAST_END), (chunks.header(101, True), Err.CHUNK_OVER_LIMIT),
                       (chunks.header(20, True) + b"\x00", Err.CHUNK_PAST_END)):
        expected = run(*job(good + tail, 50, codec=Codec.ZLIB, chunk_limit=100))
        assert error(expected) == (Status.ERROR, code, len(good), 0)
        assert len(expected.outcomes) == 1


def test_late_chunk_error_against_early_decode_error():
    encoder = Encoder(False)
    encoder.short_repeat(7, 5)
    encoder.direct([1 << 20, 1, 2])
    encoder.direct(list(range(200)))
    data = bytes(encoder.data)
    stream = chunks.frame_stored(data, [len(data)]) + chunks.header(5, True)
    desc, memory = job(stream, 208, width=Width.W8, codec=Codec.ZLIB, chunk_limit=1000)
    expected = run(desc, memory)
    assert error(expected) == (Status.ERROR, Err.DEC_WIDTH, 0, 2)
    assert [(outcome.record.code, outcome.record.stream_offset) for outcome in expected.outcomes] == \
        [(Err.DEC_WIDTH, 0), (Err.CHUNK_PAST_END, len(stream) - 3)]
    chunk_record = Record(Status.ERROR, Err.CHUNK_PAST_END, len(stream) - 3, 0)
    assert expected.matches(chunk_record.pack(4))
    assert not expected.matches(Record(Status.ERROR, Err.CHUNK_PAST_END, 0, 0).pack(4))


def test_decode_error_against_later_header_error():
    encoder = Encoder(False)
    encoder.direct([1000, 1, 2])
    encoder.short_repeat(3, 3)
    stream = bytes(encoder.data) + bytes((0xC0, 0x01)) + b"\x80" * 10
    expected = run(*job(stream, 20, width=Width.W8))
    assert [(outcome.record.code, outcome.record.decoded_offset) for outcome in expected.outcomes] == \
        [(Err.DEC_WIDTH, 0), (Err.HDR_VARINT, len(encoder.data))]
    expected = run(*job(stream, 2, width=Width.W16))
    assert [outcome.record.code for outcome in expected.outcomes] == [Err.DEC_COUNT_OVER, Err.HDR_VARINT]
    expected = run(*job(stream, 20, width=Width.W16))
    assert [outcome.record.code for outcome in expected.outcomes] == [Err.HDR_VARINT]


def test_header_errors_through_model():
    prefix = Encoder(False).short_repeat(9, 4)
    patched = Encoder(False).patched_base([3, 4, 5] * 7 + [1 << 40], width=4)
    expected = run(*job(prefix + patched, 26))
    assert error(expected) == (Status.ERROR, Err.HDR_PB_UNBUILT, 2, 2)
    assert run(*job(prefix + patched, 26), pb_built=True).status == Status.DONE
    assert error(run(*job(prefix + patched[:-1], 26), pb_built=True)) == (Status.ERROR, Err.HDR_TRUNCATED, 2, 2)
    bad = patched_base_run(8, 0, [1] * 8, 8, 2, [1 << 8 | 1, 1])
    assert run(*job(prefix + bad, 12), pb_built=True).code == Err.HDR_PB_INDEX
    wide = patched_base_run(8, 0, [1] * 8, 64, 2, [])
    assert run(*job(prefix + wide, 12), pb_built=True).code == Err.HDR_PB_WIDTH


def test_inflate_faults_through_model():
    encoder = Encoder(False)
    encoder.direct(list(range(40)))
    data = bytes(encoder.data)
    body = faulty_body(Err.INF_DIST_FAR)
    stream = chunks.frame(data, [(len(data), "zlib")]) + chunks.header(len(body), False) + body
    desc, memory = job(stream, 40, codec=Codec.ZLIB, chunk_limit=1000)
    expected = run(desc, memory, inf_enable=True)
    head = len(stream) - len(body) - 3
    assert expected.code == Err.INF_DIST_FAR and expected.decoded_offset == 0
    assert expected.stream_offset == head + 3 + 1
    assert expected.output == le(range(40), 8)
    assert run(desc, memory, inf_enable=False).code == Err.CHUNK_NO_INFLATE

    repeats = Encoder(False)
    for _ in range(50):
        repeats.short_repeat(5, 10)
    data = bytes(repeats.data)
    big = chunks.frame(data, [(len(data), "zlib")])
    desc, memory = job(big, 500, codec=Codec.ZLIB, chunk_limit=len(data) - 1)
    assert run(desc, memory, inf_enable=True).code == Err.INF_OVER_LIMIT
    desc.chunk_limit = len(data)
    assert run(desc, memory, inf_enable=True).status == Status.DONE
    desc.chunk_limit = len(data) - 1
    desc.count = 501
    assert [outcome.record.code for outcome in run(desc, memory, inf_enable=True).outcomes] == \
        [Err.INF_OVER_LIMIT]


def test_limit_and_fault_on_one_byte_through_model():
    lead = chunks.frame(bytes(30), [(30, "zlib")])
    for code in (Err.INF_DIST_FAR, Err.INF_DIST_SYMBOL):
        body = zeros_then_fault(35, code)
        stream = lead + chunks.header(len(body), False) + body
        desc, memory = job(stream, 200, width=Width.W8, codec=Codec.ZLIB, chunk_limit=34)
        expected = run(desc, memory, inf_enable=True)
        assert [outcome.codes for outcome in expected.outcomes] == [{code, Err.INF_OVER_LIMIT}]
        assert error(expected)[2:] == (len(lead) + 3 + 17, 0)
        accepted = [Record(Status.ERROR, seen, len(lead) + 3 + 17) for seen in (code, Err.INF_OVER_LIMIT)]
        assert all(expected.matches(record) for record in accepted)
        assert not expected.matches(Record(Status.ERROR, Err.INF_LITLEN_SYMBOL, len(lead) + 3 + 17))
        assert not expected.matches(Record(Status.ERROR, code, len(lead) + 3 + 16))


def test_filter_modes():
    rng = random.Random(7)
    values = [rng.randint(-300, 300) for _ in range(83)]
    encoder = Encoder(True)
    encoder.auto(values)
    bitmap_in = bytes(rng.randrange(256) for _ in range(11))
    marked = [bool(bitmap_in[row >> 3] >> (row & 7) & 1) for row in range(83)]
    predicate = [-100 <= value < 120 for value in values]
    cases = [
        (Mode.PRED, False, predicate, None),
        (Mode.PRED, True, predicate, predicate),
        (Mode.BITMAP, True, marked, None),
        (Mode.PRED_BITMAP, False, [a and b for a, b in zip(predicate, marked)],
         [a and b for a, b in zip(predicate, marked)]),
    ]
    for mode, bmo_enable, chosen, bitmap_out in cases:
        desc, memory = job(bytes(encoder.data), 83, width=Width.W16, signed=True, mode=mode, op_a=Op.GE,
                           op_b=Op.LT, bound_a=-100, bound_b=120, bmo_enable=bmo_enable)
        memory.put(BITMAP_IN, bitmap_in)
        expected = run(desc, memory, filter_built=True)
        picked = [value for value, keep in zip(values, chosen) if keep]
        assert expected.status == Status.DONE
        assert expected.output == le(picked, 2) and expected.rows == len(picked)
        if bitmap_out is None:
            assert expected.bitmap is None and expected.bmo_bytes == 0
            assert expected.window(WriteId.BITMAP) is None
        else:
            bits = sum(1 << row for row, keep in enumerate(bitmap_out) if keep)
            assert expected.bitmap == bits.to_bytes(11, "little") and expected.bmo_bytes == 11
            assert expected.window(WriteId.BITMAP) == (BITMAP_OUT, 11)


def test_ended_job_bitmap_rows():
    rng = random.Random(8)
    values = [rng.randrange(1000) for _ in range(13)]
    encoder = Encoder(False)
    encoder.direct(values)
    chosen = sum(1 << row for row, value in enumerate(values) if value < 500)

    # the stream ends after 13 of 20 rows, so byte 1 holds five decided rows and byte 2 only padding
    desc, memory = job(bytes(encoder.data), 20, width=Width.W16, mode=Mode.PRED, op_a=Op.LT, bound_a=500,
                       op_b=Op.NE, bound_b=MASK64, bmo_enable=True)
    expected = run(desc, memory, filter_built=True)
    assert expected.code == Err.DEC_COUNT_SHORT
    assert expected.bitmap == chosen.to_bytes(2, "little") and expected.bitmap_rows == 13
    assert [expected.bitmap_mask(offset) for offset in range(3)] == [0xFF, 0x1F, 0xF0]
    assert expected.bitmap_byte(2) == 0

    # a count near 2^32 reads only the bitmap-in bytes of the decoded rows
    desc, memory = job(bytes(encoder.data), 0xFFFF_FFFF, width=Width.W16, mode=Mode.BITMAP, out_cap=64)
    memory.put(BITMAP_IN, b"\x55\x01")
    expected = run(desc, memory, filter_built=True)
    assert expected.code == Err.DEC_COUNT_SHORT and expected.output == le(values[0:9:2], 2)


def test_unsigned_predicate_compares_unsigned():
    encoder = Encoder(False)
    encoder.direct([1, MASK64, 1 << 63, 5])
    desc, memory = job(bytes(encoder.data), 4, mode=Mode.PRED, op_a=Op.GT, op_b=Op.NE, bound_a=4, bound_b=5)
    expected = run(desc, memory, filter_built=True)
    assert expected.output == le([MASK64, 1 << 63], 8)


def test_injected_outcomes():
    assert aborted().matches(Record(Status.ABORTED).pack(2))
    assert bus_error(Err.BUS_READ).matches(Record(Status.ERROR, Err.BUS_READ).pack(2))
    assert not aborted().matches(Record(Status.ABORTED, values=1).pack(2))
