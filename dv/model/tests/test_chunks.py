import random
import zlib

import pytest

from orcmodel import chunks
from orcmodel.deflate import bytewise, faulty_body, zeros_then_fault
from orcmodel.desc import Err


def payload(size, seed=0):
    rng = random.Random(seed)
    words = [b"alpha", b"beta", b"gamma", bytes(rng.randrange(256) for _ in range(7))]
    out = bytearray()
    while len(out) < size:
        out += rng.choice(words)
    return bytes(out[:size])


def test_document_headers():
    assert chunks.header(256_000, False) == bytes((0x00, 0xD0, 0x07))
    assert chunks.header(7, True) == bytes((0x0F, 0x00, 0x00))
    assert chunks.parse_header(bytes((0x00, 0xD0, 0x07))) == (256_000, False)
    assert chunks.parse_header(bytes((0x0F, 0x00, 0x00))) == (7, True)
    with pytest.raises(ValueError):
        chunks.header(1 << 23, True)


def test_stored_roundtrip_with_empty_chunks():
    data = payload(1000)
    sizes = [0, 1, 63, 0, 300, 636, 0]
    stream = chunks.frame_stored(data, sizes)
    result = chunks.unframe(stream, 1000)
    assert result.error is None and result.data == data
    assert [chunk.header_offset for chunk in result.chunks][:3] == [0, 3, 7]
    assert [chunk.decoded_start for chunk in result.chunks] == [0, 0, 1, 64, 64, 364, 1000]
    with pytest.raises(ValueError):
        chunks.frame_stored(data, [10])


def test_mixed_plan_roundtrip():
    data = payload(50_000, 1)
    plan = [(1000, "stored"), (20_000, "zlib"), (0, "stored"), (9000, "zlib", 1), (20_000, "zlib", 9)]
    stream = chunks.frame(data, plan)
    result = chunks.unframe(stream, 20_000)
    assert result.error is None and result.data == data
    assert [chunk.stored for chunk in result.chunks] == [True, False, True, False, False]
    compressed = result.chunks[1]
    body = stream[compressed.body_offset:compressed.body_offset + compressed.length]
    assert zlib.decompress(body, -15) == data[1000:21000]


def test_raw_compressed_items():
    data = payload(300, 2)
    body = chunks.deflate(data)
    stream = chunks.frame(body, [(len(body), "raw-compressed-bytes")])
    assert chunks.unframe(stream, 1000).data == data
    stream = chunks.frame(b"", [(body, "raw-compressed-bytes")])
    assert chunks.unframe(stream, 1000).data == data


def test_check_order():
    good = chunks.frame_stored(b"abc", [3])
    assert chunks.unframe(good + b"\x01\x00", 100).error == chunks.Fault(Err.CHUNK_PAST_END, 6)
    over = good + chunks.header(200, True) + b"x" * 3
    assert tuple(chunks.unframe(over, 100).error) == (Err.CHUNK_OVER_LIMIT, 6)
    past = good + chunks.header(50, True) + b"x" * 49
    assert tuple(chunks.unframe(past, 100).error) == (Err.CHUNK_PAST_END, 6)
    compressed = good + chunks.frame(b"hello", [(5, "zlib")])
    assert tuple(chunks.unframe(compressed, 100, inf_enable=False).error) == (Err.CHUNK_NO_INFLATE, 6)
    assert chunks.unframe(compressed, 100, inf_enable=True).data == b"abchello"
    short_and_over = good + chunks.header(200, False)
    assert chunks.unframe(short_and_over, 100, inf_enable=False).error.code == Err.CHUNK_OVER_LIMIT
    past_and_compressed = good + chunks.header(50, False)
    assert chunks.unframe(past_and_compressed, 100, inf_enable=False).error.code == Err.CHUNK_PAST_END
    result = chunks.unframe(good + b"\x00", 100)
    assert result.data == b"abc" and len(result.chunks) == 1


# body byte that holds the last bit zlib reads before it reports each crafted fault
CRAFTED_OFFSETS = {
    Err.INF_BLOCK_TYPE: 0, Err.INF_STORED_LEN: 4, Err.INF_SYMBOL_COUNT: 2, Err.INF_CLEN_CODE: 3,
    Err.INF_LITLEN_CODE: 11, Err.INF_DIST_CODE: 11, Err.INF_REPEAT_FIRST: 9, Err.INF_REPEAT_PAST: 25,
    Err.INF_NO_EOB: 11, Err.INF_LITLEN_SYMBOL: 1, Err.INF_DIST_SYMBOL: 2, Err.INF_DIST_FAR: 1,
}


@pytest.mark.parametrize("code", list(CRAFTED_OFFSETS))
def test_inflate_rejects(code):
    body = faulty_body(code)
    lead = chunks.frame_stored(b"12345", [5])
    stream = lead + chunks.header(len(body), False) + body
    fault = chunks.unframe(stream, 1000).error
    assert code in fault.codes
    assert fault.offset == len(lead) + 3 + CRAFTED_OFFSETS[code]
    assert fault.rule.endswith(f"on body byte {CRAFTED_OFFSETS[code]}, body at {len(lead) + 3}")


@pytest.mark.parametrize("code", [Err.INF_REPEAT_FIRST, Err.INF_REPEAT_PAST])
def test_repeat_faults_told_apart(code):
    # zlib has one message for both repeat faults, and the model gives only the code of the failing repeat,
    # also behind a stored block that ends on a byte boundary
    body = faulty_body(code)
    stored = bytes((0x00, 0x03, 0x00, 0xFC, 0xFF)) + b"abc"
    assert chunks.inflate(body, 1000).fault.codes == {code}
    fault = chunks.inflate(stored + body, 1000).fault
    assert fault.codes == {code} and fault.offset == len(stored) + CRAFTED_OFFSETS[code]


def test_inflate_limit_truncation_and_trailing():
    data = payload(5000, 3)
    body = chunks.deflate(data)
    stream = chunks.header(len(body), False) + body
    assert chunks.unframe(stream, 5000).error is None
    fault = chunks.unframe(stream, 4999).error
    assert fault.code == Err.INF_OVER_LIMIT and fault.offset == 3 + bytewise(body, 4999)[1]

    cut = body[:len(body) // 2]
    fault = chunks.unframe(chunks.header(len(cut), False) + cut, 5000).error
    assert tuple(fault) == (Err.INF_TRUNCATED, 3 + len(cut))
    fault = chunks.unframe(chunks.header(0, False), 5000).error
    assert tuple(fault) == (Err.INF_TRUNCATED, 3)

    extra = body + b"\x00\x11"
    fault = chunks.unframe(chunks.header(len(extra), False) + extra, 5000).error
    assert tuple(fault) == (Err.INF_TRAILING, 3 + len(body))


def test_stored_block_over_limit():
    # a stored block's data starts at body byte 5, so output byte n comes from body byte 5 + n
    data = payload(300, 5)
    body = bytes((0x01, 0x2C, 0x01, 0xD3, 0xFE)) + data
    assert chunks.inflate(body, 300).fault is None
    for limit in (1, 150, 299):
        fault = chunks.inflate(body, limit).fault
        assert tuple(fault) == (Err.INF_OVER_LIMIT, 5 + limit)


# zeros ahead of the faulty match: the same byte as the zero that passes the limit, one more, or one fewer
LIMIT_SHIFTS = ((0, 1), (1, 9), (-1, -7))


@pytest.mark.parametrize("code", (Err.INF_DIST_FAR, Err.INF_DIST_SYMBOL))
def test_limit_and_fault_on_one_byte(code):
    limit = 34
    kind, passed = bytewise(zeros_then_fault(limit + 16, code), limit)
    assert kind == Err.INF_OVER_LIMIT
    for shift, extra in LIMIT_SHIFTS:
        body = zeros_then_fault(limit + extra, code)
        message, failed = bytewise(body, 1 << 20)
        assert isinstance(message, str) and failed == passed + shift
        fault = chunks.inflate(body, limit).fault
        if shift == 0:
            assert fault.codes == {code, Err.INF_OVER_LIMIT} and fault.offset == passed
            assert chunks.inflate(body, limit).data == bytes(limit)
        elif shift == 1:
            assert fault.codes == {Err.INF_OVER_LIMIT} and fault.offset == passed
        else:
            assert fault.codes == {code} and fault.offset == failed

    # output that only reaches the limit leaves the match's own fault alone
    body = zeros_then_fault(limit + 1, code)
    assert chunks.inflate(body, limit + 1).fault.codes == {code}


def damaged(rng, body):
    body = bytearray(body)
    action = rng.choice(("flip", "flip", "cut", "insert"))
    where = rng.randrange(len(body))
    if action == "flip":
        body[where] ^= 1 << rng.randrange(8)
    elif action == "cut":
        del body[where:]
    else:
        body[where:where] = bytes((rng.randrange(256),))
    return bytes(body)


def test_offsets_match_bytewise_zlib():
    rng = random.Random(11)
    seen = set()
    for number in range(300):
        data = payload(rng.choice((200, 3000, 20_000)), number)
        body = damaged(rng, chunks.deflate(data, rng.choice((1, 6, 9))))
        limit = len(data) + rng.choice((-50, -1, 0, 5000))
        result = chunks.inflate(body, limit)
        kind, offset = bytewise(body, limit)
        if kind is None:
            assert result.fault is None
            continue
        assert result.fault is not None and result.fault.offset == offset, (number, kind, result.fault)
        if isinstance(kind, str):
            assert result.fault.rule.startswith("zlib raises") and result.fault.code in chunks._INF_REJECTS
            kind = "reject"
        else:
            assert result.fault.code == kind
        seen.add(kind)
    assert seen == {"reject", Err.INF_OVER_LIMIT, Err.INF_TRUNCATED, Err.INF_TRAILING}


def test_inflate_fault_keeps_partial_output():
    data = payload(20_000, 4)
    engine = zlib.compressobj(6, zlib.DEFLATED, -15)
    body = engine.compress(data) + engine.flush(zlib.Z_FULL_FLUSH) + faulty_body(Err.INF_BLOCK_TYPE)
    result = chunks.inflate(body, 1 << 20)
    assert result.fault.code == Err.INF_BLOCK_TYPE and result.fault.offset == len(body) - 1
    assert result.data == data


def test_walk_goes_on_after_inflate_fault():
    bad = faulty_body(Err.INF_BLOCK_TYPE)
    stream = (chunks.header(len(bad), False) + bad + chunks.frame_stored(b"xyz", [3])
              + chunks.header(len(bad), False) + bad + b"\x00")
    walked = chunks.walk(stream, 100)
    assert [fault.code for fault in walked.inflate_faults] == [Err.INF_BLOCK_TYPE] * 2
    assert walked.fault.code == Err.CHUNK_PAST_END and walked.fault.offset == len(stream) - 1
    assert chunks.unframe(stream, 100).error.code == Err.INF_BLOCK_TYPE
