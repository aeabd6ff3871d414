import os
import random
import zlib
from collections import Counter

import cocotb
from orcmodel import Err, Mode, Op, Record, Status, chunks, rlev2
from orcmodel.desc import bytes_of

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_stim import (CODE_LENGTH_ORDER, DISTANCE_BASE, DISTANCE_EXTRA, LENGTH_BASE, LENGTH_EXTRA, BitWriter,
                      _fixed_symbol, balanced_lengths, canonical_codes, mixed_stream)
from test_hostile import WriteGuard

CHUNK_LIMIT = 0x1_0000
# every record within this many cycles of the record before it
JOB_WATCHDOG = 10_000
# faulty jobs per batch, each between two clean jobs, so a batch fits the ring
BATCH = 5
# memory timing of the batches in turn: read and write latency and jitter, interleaved read data, stalls
TIMINGS = ((30, 50, 20, 40, False, 0.1), (4, 0, 4, 0, False, 0.0), (300, 200, 150, 150, True, 0.05),
           (20, 20, 60, 60, True, 0.4))
INFLATE = frozenset(code for code in Err if Err.INF_BLOCK_TYPE <= code <= Err.INF_TRAILING)
DECODE = frozenset(code for code in Err if Err.HDR_TRUNCATED <= code <= Err.DEC_COUNT_SHORT)


class Case:
    def __init__(self, label, stream, count, meant, **fields):
        self.label = label
        self.stream = bytes(stream)
        self.count = count
        self.meant = frozenset(meant) if isinstance(meant, (set, frozenset)) else frozenset((meant,))
        self.fields = fields


# valid runs
def good_runs(rng, values=24, signed=False):
    encoder = rlev2.Encoder(signed)
    encoder.short_repeat(rng.randrange(1, 100), rng.randint(3, 10))
    encoder.direct([rng.getrandbits(11) for _ in range(values)])
    encoder.delta([1000 + 7 * index for index in range(values)])
    return encoder


def runs_of(rng, values=24):
    encoder = good_runs(rng, values)
    return bytes(encoder.data), len(encoder.values)


# deflate pieces
def fixed_block(writer, data, final=0, end=True):
    writer.put(final, 1)
    writer.put(1, 2)
    for byte in data:
        _fixed_symbol(writer, byte)
    if end:
        _fixed_symbol(writer, 256)


def fixed_match(writer, length, distance):
    code = 28 if length == 258 else max(index for index, base in enumerate(LENGTH_BASE) if base <= length)
    _fixed_symbol(writer, 257 + code)
    writer.put(length - LENGTH_BASE[code], LENGTH_EXTRA[code])
    code = max(index for index, base in enumerate(DISTANCE_BASE) if base <= distance)
    writer.code(code, 5)
    writer.put(distance - DISTANCE_BASE[code], DISTANCE_EXTRA[code])


def stored_block(writer, data, final=0, length=None, inverse=None):
    writer.put(final, 1)
    writer.put(0, 2)
    writer.align()
    length = len(data) if length is None else length
    writer.put(length, 16)
    writer.put(length ^ 0xFFFF if inverse is None else inverse, 16)
    for byte in data:
        writer.put(byte, 8)


def table_head(writer, literals, distances, order_count, order_lengths, final=1):
    writer.put(final, 1)
    writer.put(2, 2)
    writer.put(literals - 257, 5)
    writer.put(distances - 1, 5)
    writer.put(order_count - 4, 4)
    for symbol in CODE_LENGTH_ORDER[:order_count]:
        writer.put(order_lengths[symbol], 3)


def send_lengths(writer, order_lengths, items):
    # items are code-length symbols, or (symbol, extra bits, extra value) for the repeats
    codes = canonical_codes(order_lengths)
    for item in items:
        symbol, bits, extra = item if isinstance(item, tuple) else (item, 0, 0)
        writer.code(*codes[symbol])
        writer.put(extra, bits)


def table_of(symbols, size):
    # a complete code over the given symbols, every length within one of the others
    lengths = [0] * size
    for symbol, length in zip(sorted(symbols), balanced_lengths(len(symbols))):
        lengths[symbol] = length
    return lengths


def dynamic_block(writer, data, literal_lengths, distance_lengths, final=1):
    # literals of data under the given tables, then the end-of-block code
    sizes = list(literal_lengths) + list(distance_lengths)
    order = table_of(set(sizes), 19)
    table_head(writer, len(literal_lengths), len(distance_lengths), 19, order, final)
    send_lengths(writer, order, sizes)
    literals = canonical_codes(literal_lengths)
    for byte in list(data) + [256]:
        writer.code(*literals[byte])


def header_lengths(symbols, literal_count=270, extra=()):
    # a complete literal code, then the extra lengths over it
    lengths = table_of(symbols, literal_count)
    for symbol, size in extra:
        lengths[symbol] = size
    return lengths


def deflate_cases(rng):
    cases = []

    def add(label, body, meant, place=None, limit=CHUNK_LIMIT, lead_kind=None, values=None):
        # the faulty chunk sits first, between good chunks or last, in turn
        lead_data, lead_count = runs_of(rng, rng.choice((8, 30)))
        tail_data, tail_count = runs_of(rng, rng.choice((8, 30)))
        place = len(cases) % 3 if place is None else place
        kind = lead_kind or (chunks.ZLIB if len(cases) % 2 else chunks.STORED)
        lead = chunks.frame(lead_data, [(len(lead_data), kind)]) if place else b""
        # every other tail is four compressed chunks, so that more engines hold the job when it fails
        quarter = len(tail_data) // 4
        plan = [(len(tail_data), chunks.STORED)] if len(cases) % 4 < 2 else \
            [(quarter, chunks.ZLIB)] * 3 + [(len(tail_data) - 3 * quarter, chunks.ZLIB)]
        tail = chunks.frame(tail_data, plan) if place < 2 else b""
        # a faulty job gets room for more values than it holds, so that its fault comes first
        values = pre_count if values is None else values
        count = lead_count * bool(place) + tail_count * (place < 2) + values + (meant != Err.NONE) * 1000
        stream = lead + chunks.header(len(body), False) + body + tail
        cases.append(Case(f"deflate {label}", stream, count, meant, codec=CODEC_ZLIB, chunk_limit=limit))

    pre, pre_count = runs_of(rng, 12)

    # block headers
    writer = BitWriter()
    writer.put(1, 1)
    writer.put(3, 2)
    add("reserved block type 3 as the first block", writer.data(), Err.INF_BLOCK_TYPE)
    writer = BitWriter()
    fixed_block(writer, pre)
    writer.put(0, 1)
    writer.put(3, 2)
    add("block type 3 after a fixed block", writer.data(), Err.INF_BLOCK_TYPE)
    writer = BitWriter()
    stored_block(writer, pre)
    writer.put(1, 1)
    writer.put(3, 2)
    add("block type 3 after a stored block", writer.data() + b"\x00", Err.INF_BLOCK_TYPE)

    # stored blocks
    writer = BitWriter()
    stored_block(writer, pre, final=1, inverse=(len(pre) ^ 0xFFFF) ^ 0x0100)
    add("stored NLEN differs from LEN in one bit", writer.data(), Err.INF_STORED_LEN)
    writer = BitWriter()
    fixed_block(writer, pre)
    stored_block(writer, b"", final=1, inverse=0)
    add("stored LEN 0 and NLEN 0 after a fixed block", writer.data(), Err.INF_STORED_LEN)
    writer = BitWriter()
    stored_block(writer, pre, final=1, length=len(pre) + 5)
    add("stored LEN five bytes past the body", writer.data(), Err.INF_TRUNCATED)
    writer = BitWriter()
    stored_block(writer, pre)
    add("stored block not final at the body end", writer.data(), Err.INF_TRUNCATED)

    # table sizes
    for literals, distances in ((287, 1), (288, 1), (257, 31), (257, 32), (288, 32)):
        writer = BitWriter()
        if literals == 288 and distances == 1:
            fixed_block(writer, pre)
        table_head(writer, literals, distances, 19, table_of({0, 1, 8, 9}, 19))
        add(f"HLIT {literals - 257} HDIST {distances - 1}", writer.data() + bytes(8), Err.INF_SYMBOL_COUNT)

    # the largest legal tables, literals only
    symbols = set(pre) | {256, 285}
    writer = BitWriter()
    dynamic_block(writer, pre, table_of(symbols, 286), table_of(range(30), 30))
    add("HLIT 29 HDIST 29, the largest tables", writer.data(), Err.NONE)

    # code-length codes
    writer = BitWriter()
    order = [0] * 19
    order[18] = order[0] = 1
    table_head(writer, 257, 1, 4, order)
    send_lengths(writer, order, [(18, 7, 127), (18, 7, 108), 0])
    add("HCLEN 0, every length zero", writer.data() + b"\x00", Err.INF_NO_EOB)
    order = [0] * 19
    order[1] = order[8] = order[0] = 1
    writer = BitWriter()
    table_head(writer, 257, 1, 19, order)
    add("code-length code over-subscribed", writer.data() + bytes(8), Err.INF_CLEN_CODE)
    order = [0] * 19
    order[8] = 2
    writer = BitWriter()
    table_head(writer, 257, 1, 19, order)
    add("code-length code of one 2-bit code", writer.data() + bytes(8), Err.INF_CLEN_CODE)
    order = [0] * 19
    order[15] = 1
    writer = BitWriter()
    table_head(writer, 257, 1, 19, order)
    add("code-length code of one 1-bit code", writer.data() + bytes(8), Err.INF_CLEN_CODE)
    # zlib builds an all-zero code-length code and reads every length from it as a 0 of one bit
    writer = BitWriter()
    table_head(writer, 270, 3, 19, [0] * 19)
    add("code-length code all zero", writer.data() + bytes(40), Err.INF_NO_EOB)

    # code-length repeats
    order = table_of({0, 8, 16, 17, 18}, 19)
    writer = BitWriter()
    table_head(writer, 257, 1, 19, order)
    send_lengths(writer, order, [(16, 2, 1)])
    add("repeat 16 before the first length", writer.data() + bytes(4), Err.INF_REPEAT_FIRST)
    for symbol, bits, extra in ((16, 2, 3), (17, 3, 7), (18, 7, 127)):
        writer = BitWriter()
        table_head(writer, 257, 2, 19, order)
        send_lengths(writer, order, [8] + [(18, 7, 127), (18, 7, 106)] + [(symbol, bits, extra)])
        add(f"repeat {symbol} past the last length", writer.data() + bytes(4), Err.INF_REPEAT_PAST)

    # literal/length and distance tables
    symbols = sorted(set(pre) | {256, 257})
    distance_tail = table_of(range(12), 20)
    steep = list(range(1, 15)) + [15, 15]
    for label, lengths, distances, meant in (
            ("literal code over-subscribed", header_lengths(symbols, extra=[(258, 1)]), distance_tail,
             Err.INF_LITLEN_CODE),
            ("literal code incomplete", header_lengths(symbols[:-1] + [258, 259, 260], extra=[(260, 0)]),
             distance_tail, Err.INF_LITLEN_CODE),
            ("distance code over-subscribed", header_lengths(symbols), table_of(range(6), 20)[:19] + [1],
             Err.INF_DIST_CODE),
            ("distance code incomplete", header_lengths(symbols), [1, 2] + [0] * 18, Err.INF_DIST_CODE),
            ("no end-of-block code", header_lengths(sorted(set(pre) | {257, 258})), distance_tail,
             Err.INF_NO_EOB),
            # codes one code of the longest length over or short of complete
            ("literal code one 15-bit code over", header_lengths([], extra=zip([256] + list(range(16)), steep + [15])),
             [1, 1], Err.INF_LITLEN_CODE),
            ("literal code one 15-bit code short", header_lengths([], extra=zip([256] + list(range(14)), steep[:-1])),
             [1, 1], Err.INF_LITLEN_CODE),
            ("distance code one 15-bit code over", header_lengths(symbols), steep + [15], Err.INF_DIST_CODE),
            ("distance code one 15-bit code short", header_lengths(symbols), steep[:-1], Err.INF_DIST_CODE)):
        writer = BitWriter()
        sizes = list(lengths) + list(distances)
        order = table_of(set(sizes), 19)
        table_head(writer, len(lengths), len(distances), 19, order)
        send_lengths(writer, order, sizes)
        add(label, writer.data() + bytes(4), meant)
    for label, extra in (("code-length code one 7-bit code over", [(7, 7)]), ("code-length code one 7-bit code short",
                                                                          [(6, 0)])):
        order = [0] * 19
        for symbol, size in [(0, 1), (8, 2), (1, 3), (2, 4), (3, 5), (4, 6), (5, 7), (6, 7)] + extra:
            order[symbol] = size
        writer = BitWriter()
        table_head(writer, 257, 1, 19, order)
        add(label, writer.data() + bytes(8), Err.INF_CLEN_CODE)

    # codes that the tables leave unused
    lengths = [0] * 257
    lengths[256] = 1
    writer = BitWriter()
    table_head(writer, 257, 1, 19, table_of({0, 1}, 19))
    send_lengths(writer, table_of({0, 1}, 19), lengths + [0])
    writer.put(1, 1)
    add("unused code of a one-code literal table", writer.data(), Err.INF_LITLEN_SYMBOL)
    for distances, label in (([1], "unused code of a one-code distance table"), ([0], "a match with no distance code")):
        literals = table_of(set(pre) | {256, 257}, 258)
        body = BitWriter()
        sizes = literals + distances
        order = table_of(set(sizes), 19)
        table_head(body, 258, 1, 19, order)
        send_lengths(body, order, sizes)
        codes = canonical_codes(literals)
        for byte in pre:
            body.code(*codes[byte])
        body.code(*codes[257])
        body.put(1, 1)
        add(label, body.data() + b"\x00", Err.INF_DIST_SYMBOL)

    # fixed-code symbols that no table holds
    for symbol in (286, 287):
        writer = BitWriter()
        fixed_block(writer, pre, final=1, end=False)
        _fixed_symbol(writer, symbol)
        add(f"length symbol {symbol}", writer.data() + b"\x00", Err.INF_LITLEN_SYMBOL)
    for code in (30, 31):
        writer = BitWriter()
        fixed_block(writer, pre, final=1, end=False)
        _fixed_symbol(writer, 257)
        writer.code(code, 5)
        add(f"distance symbol {code}", writer.data() + b"\x00", Err.INF_DIST_SYMBOL)

    # distances beyond the history
    writer = BitWriter()
    fixed_block(writer, pre, final=1, end=False)
    fixed_match(writer, 3, len(pre) + 1)
    add("distance one past the output", writer.data() + b"\x00", Err.INF_DIST_FAR)
    writer = BitWriter()
    fixed_block(writer, pre[:5])
    fixed_block(writer, pre[5:], final=1, end=False)
    fixed_match(writer, 10, len(pre) + 1)
    add("distance one past the output of two blocks", writer.data() + b"\x00", Err.INF_DIST_FAR)
    writer = BitWriter()
    fixed_block(writer, pre, final=1, end=False)
    fixed_match(writer, 258, 32768)
    add("distance 32768 after a short output", writer.data() + b"\x00", Err.INF_DIST_FAR)
    writer = BitWriter()
    stored_block(writer, pre)
    fixed_block(writer, b"", final=1, end=False)
    fixed_match(writer, 4, len(pre) + 1)
    add("distance one past a stored block", writer.data() + b"\x00", Err.INF_DIST_FAR, place=1,
        lead_kind=chunks.ZLIB)

    # bodies that end early or go on
    writer = BitWriter()
    fixed_block(writer, pre, final=1)
    padding = 0xFF << writer.bits & 0xFF if writer.bits else 0
    whole = writer.data()
    add("body cut in the middle of a fixed block", whole[:len(whole) // 2], Err.INF_TRUNCATED)
    writer = BitWriter()
    table_head(writer, 257, 1, 19, table_of({0, 1, 8}, 19))
    add("body cut in the code-length code", writer.data()[:5], Err.INF_TRUNCATED)
    writer = BitWriter()
    fixed_block(writer, pre)
    add("body ends after a block that is not final", writer.data(), Err.INF_TRUNCATED)
    add("compressed chunk of length 0", b"", Err.INF_TRUNCATED)
    add("one byte after the final block", whole + b"\x00", Err.INF_TRAILING)
    add("a whole block after the final block", whole + whole, Err.INF_TRAILING)
    writer = BitWriter()
    stored_block(writer, pre, final=1)
    add("a byte after a final stored block", writer.data() + b"\xff", Err.INF_TRAILING)
    # short repeats of the value 0x90, each one bit over a byte in the fixed code, until the block ends on
    # a byte boundary
    for runs in range(8):
        writer = BitWriter()
        fixed_block(writer, pre + bytes((0x00, 0x90)) * runs, final=1)
        if not writer.bits:
            break
    add("a byte after a final block that ends on a byte boundary", writer.data() + b"\x00", Err.INF_TRAILING,
        values=pre_count + 3 * runs)

    writer = BitWriter()
    fixed_block(writer, pre, final=1, end=False)
    fixed_match(writer, len(pre), len(pre))
    _fixed_symbol(writer, 256)
    add("a match of the whole output at its full distance", writer.data(), Err.NONE, values=2 * pre_count)
    if padding:
        add("padding bits after the final block set", whole[:-1] + bytes((whole[-1] | padding,)), Err.NONE)

    writer = BitWriter()
    stored_block(writer, pre, final=1, length=0xFFFF)
    add("stored LEN 65535 in a short body", writer.data(), Err.INF_TRUNCATED)
    repeat = rlev2.Encoder(False)
    repeat.short_repeat(0x1234, 7)
    writer = BitWriter()
    fixed_block(writer, repeat.data, final=1, end=False)
    _fixed_symbol(writer, 284)
    writer.put(31, 5)
    writer.code(2, 5)
    _fixed_symbol(writer, 256)
    add("length code 284 with extra bits 31, a length of 258", writer.data(), Err.NONE, values=7 * 87)

    # faults behind 2 KiB of output, which staging holds when the job is killed
    copies = 2048 // len(pre)
    for label, meant in (("distance past the output", Err.INF_DIST_FAR), ("block type 3", Err.INF_BLOCK_TYPE),
                         ("body cut", Err.INF_TRUNCATED)):
        writer = BitWriter()
        fixed_block(writer, pre, final=int(meant == Err.INF_DIST_FAR), end=False)
        left = copies * len(pre)
        while left:
            length = min(left, 258 - 258 % len(pre))
            fixed_match(writer, length, len(pre))
            left -= length
        if meant == Err.INF_DIST_FAR:
            fixed_match(writer, 3, (copies + 1) * len(pre) + 1)
        else:
            _fixed_symbol(writer, 256)
        if meant == Err.INF_BLOCK_TYPE:
            writer.put(1, 1)
            writer.put(3, 2)
        body = writer.data() + b"\x00"
        add(f"{label} behind {copies + 1} copies of the first runs", body[:-3] if meant == Err.INF_TRUNCATED else body,
            meant, values=(copies + 1) * pre_count)

    # a fault behind six compressed chunks and ahead of eight more, so that staging holds many pages of the job
    # and every engine is busy when it is killed; the predicate selects almost no row
    big, big_values = mixed_stream(rng, 7000, 64)
    parts = [(len(big) // 14, chunks.ZLIB)] * 13 + [(len(big) - 13 * (len(big) // 14), chunks.ZLIB)]
    framed = chunks.frame(big, parts)
    cut = chunks.walk(framed, CHUNK_LIMIT).chunks[6].header_offset
    writer = BitWriter()
    fixed_block(writer, pre, final=1, end=False)
    fixed_match(writer, 3, len(pre) + 1)
    body = writer.data() + b"\x00"
    stream = framed[:cut] + chunks.header(len(body), False) + body + framed[cut:]
    cases.append(Case(f"deflate distance past the output between fourteen chunks of {len(big)} bytes", stream,
                      len(big_values) + pre_count + 1000, Err.INF_DIST_FAR, codec=CODEC_ZLIB, chunk_limit=CHUNK_LIMIT,
                      mode=Mode.PRED, bmo_enable=True, op_a=Op.EQ, bound_a=big_values[0], op_b=Op.EQ,
                      bound_b=big_values[0]))

    # output over the chunk-size limit
    writer = BitWriter()
    fixed_block(writer, pre, end=False)
    fixed_match(writer, 258, len(pre))
    _fixed_symbol(writer, 256)
    stored_block(writer, pre, final=1)
    add("stored data over the limit", writer.data(), Err.INF_OVER_LIMIT, limit=len(pre) + 258 + len(pre) // 2)
    writer = BitWriter()
    fixed_block(writer, pre, final=1, end=False)
    fixed_match(writer, 258, 1)
    _fixed_symbol(writer, 256)
    add("match over the limit", writer.data(), Err.INF_OVER_LIMIT, limit=len(pre) + 100)
    return cases


def chunk_cases(rng):
    cases = []
    data, count = runs_of(rng, 40)
    cut = len(data) // 3
    plans = ((chunks.STORED, chunks.STORED), (chunks.ZLIB, chunks.STORED), (chunks.STORED, chunks.ZLIB))

    def add(label, stream, meant, limit=CHUNK_LIMIT, values=count, **fields):
        cases.append(Case(f"chunk {label}", stream, values, meant, codec=CODEC_ZLIB, chunk_limit=limit, **fields))

    for first, second in plans:
        stream = chunks.frame(data, [(cut, first), (len(data) - cut, second)])
        walked = chunks.walk(stream, CHUNK_LIMIT).chunks
        second_offset = walked[1].header_offset
        longest = max(chunk.length for chunk in walked)
        kinds = f"{first} then {second}"

        # lengths against the limit and the stream end
        add(f"{kinds}, limit one below the longest chunk", stream, Err.CHUNK_OVER_LIMIT, limit=longest - 1)
        add(f"{kinds}, limit equal to the longest chunk", stream, Err.NONE, limit=longest)
        body = bytearray(stream)
        body[second_offset:second_offset + 3] = chunks.header(walked[1].length + 1, walked[1].stored)
        add(f"{kinds}, last chunk one byte past the end", body, Err.CHUNK_PAST_END)
        add(f"{kinds}, stream length cuts the last body", stream, Err.CHUNK_PAST_END, stream_len=len(stream) - 1)
        add(f"{kinds}, stream length cuts the second header", stream, Err.CHUNK_PAST_END,
            stream_len=second_offset + 2)

        # the original flag turned over
        body = bytearray(stream)
        body[0] ^= 1
        add(f"{kinds}, first original flag turned over", body, INFLATE | DECODE)

    stream = chunks.frame(data, [(cut, chunks.STORED), (len(data) - cut, chunks.ZLIB)])
    for left in (1, 2):
        add(f"{left} byte{'s' * (left > 1)} of a header at the end", stream + bytes(left), Err.CHUNK_PAST_END)
    add("empty stored chunks around the data", chunks.header(0, True) + stream + chunks.header(0, True) * 2,
        Err.NONE)
    add("empty compressed chunk between the data", stream[:cut + 3] + chunks.header(0, False) + stream[cut + 3:],
        Err.INF_TRUNCATED)
    add("length 0x7FFFFF at the largest limit", stream + chunks.header(0x7F_FFFF, True) + bytes(20),
        Err.CHUNK_PAST_END, limit=0x7F_FFFF)
    add("chunk over a limit of 1", chunks.frame_stored(data, [1] * 3 + [len(data) - 3]), Err.CHUNK_OVER_LIMIT,
        limit=1)
    # a framing fault behind large compressed chunks, found while the engines still hold them
    big, big_values = mixed_stream(rng, 2400, 32)
    sixth = len(big) // 6
    framed = chunks.frame(big, [(sixth, chunks.ZLIB)] * 5 + [(len(big) - 5 * sixth, chunks.ZLIB)])
    add("six large compressed chunks, then a header past the end", framed + chunks.header(9, True) + bytes(8),
        Err.CHUNK_PAST_END, values=len(big_values) + 10, width=32)
    add("six large compressed chunks, then a header over the limit", framed + chunks.header(CHUNK_LIMIT + 1, True),
        Err.CHUNK_OVER_LIMIT, values=len(big_values) + 10, width=32)

    # a decode fault ahead of a framing or inflate fault further on
    add("values too wide for 8 bits, then a chunk past the end", stream + chunks.header(50, True) + bytes(10),
        {Err.DEC_WIDTH, Err.CHUNK_PAST_END}, width=8)
    varint = delta_header(0, 4) + bytes([0x81] * 11) + b"\x01"
    varint = chunks.frame_stored(varint, [len(varint)])
    add("a varint over ten bytes, then a compressed chunk of block type 3", stream + varint
        + chunks.header(2, False) + b"\xff\xff", {Err.HDR_VARINT, Err.INF_BLOCK_TYPE})
    small, small_count = runs_of(rng, 3)
    add("one-byte chunks at a limit of 1, count one short", chunks.frame_stored(small, [1] * len(small)),
        Err.DEC_COUNT_SHORT, limit=1, values=small_count + 1)
    return cases


# run headers
def direct_header(code, count):
    return (1 << 14 | code << 9 | (count - 1)).to_bytes(2, "big")


def delta_header(code, count):
    return (3 << 14 | code << 9 | (count - 1)).to_bytes(2, "big")


def width_code_cases(rng):
    # a run of each type at every width code, cut one byte short at the stream end; the delta runs are split
    # between two stored chunks
    cases = []
    for code, width in enumerate(rlev2.WIDTHS):
        for kind in ("direct", "delta"):
            if kind == "delta" and code == 0:
                continue
            lead, lead_count = runs_of(rng, 5)
            count = 1 + (code * 13 + (kind == "delta") * 7) % 40 + 2 * (kind == "delta")
            words = [rng.getrandbits(width) for _ in range(count)]
            words[-1] |= 1 << (width - 1)
            if kind == "direct":
                run = direct_header(code, count) + rlev2.pack_bits(words, width)
                cases.append(Case(f"direct at width code {code} ({width} bits), {count} values, cut one byte short",
                                  lead + run[:-1], lead_count + count, Err.HDR_TRUNCATED))
                continue
            run = delta_header(code, count) + rlev2.varint(5) + rlev2.varint(2) + rlev2.pack_bits(words[2:], width)
            data = lead + run[:-1]
            split = len(lead) + len(run) // 2
            cases.append(Case(f"delta at width code {code} ({width} bits), {count} values, cut one byte short",
                              chunks.frame_stored(data, [split, len(data) - split]), lead_count + count,
                              Err.HDR_TRUNCATED, codec=CODEC_ZLIB, chunk_limit=CHUNK_LIMIT))
    return cases


def patched(rng, width, count, patch_width, gap_width, entries, base=77, **extra):
    data = [rng.getrandbits(width) for _ in range(count)]
    return rlev2.patched_base_run(width, base, data, patch_width, gap_width, entries, **extra)


def run_cases(rng):
    cases = []

    def add(label, run, meant, run_values, signed=False, width=64, **fields):
        lead = good_runs(rng, 6, signed)
        tail = good_runs(rng, 6, signed)
        stream = bytes(lead.data) + bytes(run) + bytes(tail.data)
        count = len(lead.values) + run_values + len(tail.values)
        cases.append(Case(f"runs {label}", stream, count, meant, signed=signed, width=width, **fields))

    # short repeats
    for size in range(1, 9):
        value = rng.getrandbits(8 * size - 1) | 1 << (8 * size - 2) if size > 1 else 0x7F
        run = bytes(((size - 1) << 3 | 4,)) + value.to_bytes(size, "big")
        lead = bytes(good_runs(rng, 6).data)
        cases.append(Case(f"runs short repeat with a {size}-byte value, cut in the value", lead + run[:-1], 100,
                          Err.HDR_TRUNCATED))
    add("short repeat of 256 at 8-bit output", bytes((0x08, 0x01, 0x00)), Err.DEC_WIDTH, 3, width=8)
    add("short repeat of zigzag -32769 at 16-bit output", bytes((0x10, 0x01, 0x00, 0x01)), Err.DEC_WIDTH, 3,
        signed=True, width=16)

    # patched base widths and indices
    add("patch width 64 and gap width 1", patched(rng, 5, 20, 64, 1, [5]), Err.HDR_PB_WIDTH, 20)
    add("patch width 64 and gap width 8", patched(rng, 5, 20, 64, 8, [5]), Err.HDR_PB_WIDTH, 20)
    add("patch width 56 and gap width 8, 64-bit entries", patched(rng, 5, 20, 56, 8, [19 << 56 | 1 << 55]),
        Err.NONE, 20)
    add("patch index at the run length", patched(rng, 6, 20, 8, 5, [20 << 8 | 0xFF]), Err.HDR_PB_INDEX, 20)
    add("patch index at the last value", patched(rng, 6, 20, 8, 5, [19 << 8 | 0xFF]), Err.NONE, 20)
    add("second patch at the same index", patched(rng, 6, 20, 8, 5, [4 << 8 | 1, 0 << 8 | 2]), Err.HDR_PB_INDEX, 20)
    add("first patch at index 0", patched(rng, 6, 20, 8, 5, [0 << 8 | 1, 1 << 8 | 2]), Err.NONE, 20)
    add("patch list ending in a filler", patched(rng, 4, 300, 8, 8, [5 << 8 | 3, 255 << 8]), Err.HDR_PB_FILLER, 300)
    add("fillers that pass the run length", patched(rng, 4, 300, 8, 8, [255 << 8, 50 << 8 | 7]),
        Err.HDR_PB_INDEX, 300)
    add("31 patches in a run of 20", patched(rng, 3, 20, 4, 2, [1 << 4 | 9] * 31), Err.HDR_PB_INDEX, 20)
    add("two patches in a run of one", patched(rng, 3, 1, 4, 2, [0 << 4 | 9, 1 << 4 | 3]), Err.HDR_PB_INDEX, 1)
    run = patched(rng, 6, 40, 20, 6, [3 << 20 | 1, 9 << 20 | 5, 9 << 20 | 7])
    lead = bytes(good_runs(rng, 6).data)
    cases.append(Case("runs patch list cut short at the stream end", lead + run[:-3], 100,
                      {Err.HDR_TRUNCATED, Err.HDR_PB_INDEX}))
    cases.append(Case("runs patched base cut in its base", lead + patched(rng, 6, 40, 8, 2, [], base=-(1 << 40))[:7],
                      100, Err.HDR_TRUNCATED))
    add("patched value over 32 bits", patched(rng, 8, 30, 32, 5, [7 << 32 | 1 << 24]), Err.DEC_WIDTH, 30,
        width=32)

    add("a patch with gap 0 behind a filler", patched(rng, 4, 300, 8, 8, [255 << 8, 0 << 8 | 9]), Err.NONE, 300)
    add("a patch with gap 0 behind two fillers", patched(rng, 4, 512, 8, 8, [255 << 8, 255 << 8, 1 << 8 | 9]),
        Err.NONE, 512)

    # the longest runs, cut or wrong at their end
    words = [rng.getrandbits(64) for _ in range(512)]
    run = direct_header(31, 512) + rlev2.pack_bits(words, 64)
    for cut in (1, 2048):
        lead = bytes(good_runs(rng, 6).data)
        cases.append(Case(f"runs 512 values of 64 bits cut {cut} byte{'s' * (cut > 1)} short", lead + run[:-cut], 600,
                          Err.HDR_TRUNCATED))
    entries = [(index and 16) << 56 | rng.getrandbits(56) for index in range(30)] + [48 << 56 | 1]
    add("512 values with a last patch past the run", patched(rng, 64, 512, 56, 8, entries, base=-5, base_bytes=8),
        Err.HDR_PB_INDEX, 512)
    add("512 values with a filler at the end of the list", patched(rng, 12, 512, 24, 8, [100 << 24 | 1, 255 << 24]),
        Err.HDR_PB_FILLER, 512)

    # varints
    long_group = bytes([0x81] * 10)
    add("base varint of eleven bytes", delta_header(0, 4) + long_group + b"\x01\x02", Err.HDR_VARINT, 4)
    add("delta-base varint of eleven bytes", delta_header(0, 4) + b"\x05" + long_group + b"\x01", Err.HDR_VARINT, 4)
    lead = bytes(good_runs(rng, 6).data)
    cases.append(Case("runs ten continued varint bytes at the stream end", lead + delta_header(0, 4) + long_group,
                      100, Err.HDR_VARINT))
    cases.append(Case("runs delta-base varint cut at the stream end", lead + delta_header(3, 9) + b"\x05\x80\x80",
                      100, Err.HDR_TRUNCATED))

    # delta runs through the 64-bit and output-width wrap
    top = (1 << 64) - 2
    add("fixed delta through 2^64, unsigned", delta_header(0, 6) + rlev2.varint(top) + rlev2.varint(2), Err.NONE, 6)
    add("fixed delta through 2^32 at 32-bit output", delta_header(0, 6) + rlev2.varint((1 << 32) - 3)
        + rlev2.varint(2), Err.DEC_WIDTH, 6, width=32)
    add("delta through 2^31 at 32-bit signed output", delta_header(rlev2.code_of(4), 6)
        + rlev2.varint(rlev2.zigzag((1 << 31) - 20)) + rlev2.varint(2) + rlev2.pack_bits([15, 15, 15, 15], 4),
        Err.DEC_WIDTH, 6, signed=True, width=32)
    add("delta base of -2^63 from 2^63 - 1, signed", delta_header(0, 3) + rlev2.varint(rlev2.zigzag((1 << 63) - 1))
        + rlev2.varint(rlev2.zigzag(-(1 << 63))), Err.NONE, 3, signed=True)

    # jobs that expect no value at all
    cases.append(Case("runs count 0, a cut first run", direct_header(9, 30) + bytes(30), 0, Err.HDR_TRUNCATED))
    cases.append(Case("runs count 0, a compressed chunk of block type 3", chunks.header(1, False) + b"\x07", 0,
                      Err.INF_BLOCK_TYPE, codec=CODEC_ZLIB, chunk_limit=CHUNK_LIMIT))

    # run counts raised by one against the job's count
    encoder = good_runs(rng, 20)
    for run in encoder.runs:
        raised = bytearray(encoder.data)
        raised[run.offset + (run.kind != rlev2.RunType.SHORT_REPEAT)] += 1
        cases.append(Case(f"runs {run.kind.name.lower()} count raised by one", raised, len(encoder.values), DECODE))
    return cases


# stream windows of megabytes with the fault near their start, which the block must stop reading
def long_window_cases(rng):
    cases = []
    lead, lead_count = runs_of(rng, 30)
    varint = delta_header(0, 4) + bytes([0x81] * 11)
    big = 16 << 20
    cases.append(Case("16 MiB stream, a varint over ten bytes at its start", lead + varint, lead_count + 4,
                      Err.HDR_VARINT, stream_len=big))
    # the varint fault lies 3 KiB behind, so that the decoder or the writer finds its fault first
    more, more_count = runs_of(rng, 500)
    stream = lead + more * 4 + varint
    cases.append(Case("16 MiB stream, the count reached at its start", stream, lead_count - 5, Err.DEC_COUNT_OVER,
                      stream_len=big))
    cases.append(Case("16 MiB stream, the output full at its start", stream, lead_count + 4 * more_count + 4,
                      Err.OUT_OVERFLOW, stream_len=big, capacity=64))
    largest = chunks.CHUNK_LIMIT_MAX
    framing = dict(codec=CODEC_ZLIB, chunk_limit=largest, stream_len=largest + 3)
    cases.append(Case("stored chunk of 8 MiB, a varint over ten bytes at its start",
                      chunks.header(largest, True) + lead + varint, lead_count + 4, Err.HDR_VARINT, **framing))
    writer = BitWriter()
    fixed_block(writer, lead, final=1, end=False)
    fixed_match(writer, 3, len(lead) + 1)
    cases.append(Case("compressed chunk of 8 MiB, a distance past the output at its start",
                      chunks.header(largest, False) + writer.data(), lead_count + 4, Err.INF_DIST_FAR, **framing))
    cases.append(Case("compressed chunk of 8 MiB of block type 3", chunks.header(largest, False) + b"\x07",
                      lead_count, Err.INF_BLOCK_TYPE, **framing))
    framing["stream_len"] += len(lead) + 3
    cases.append(Case("a stored chunk, then a compressed chunk of 8 MiB of block type 3",
                      chunks.frame_stored(lead, [len(lead)]) + chunks.header(largest, False) + b"\x07",
                      lead_count + 4, Err.INF_BLOCK_TYPE, **framing))
    return cases


# output windows
def window_cases(rng):
    cases = []
    for number, width in enumerate((8, 16, 32, 64)):
        signed = bool(number % 2)
        data, values = mixed_stream(rng, 70, width, signed)
        size = width // 8
        need = len(values) * size
        cut = data + direct_header(rlev2.code_of(8), 9) + bytes(4)
        plain = dict(width=width, signed=signed)
        cases.append(Case(f"w{width} capacity one byte short", data, len(values), Err.OUT_OVERFLOW,
                          capacity=need - 1, **plain))
        cases.append(Case(f"w{width} capacity one value short, a cut run behind", cut, len(values) + 9,
                          Err.OUT_OVERFLOW, capacity=need - size, **plain))
        cases.append(Case(f"w{width} capacity exact, a cut run behind", cut, len(values) + 9, Err.HDR_TRUNCATED,
                          capacity=need, **plain))
        low, high = sorted(rng.sample(values, 2))
        chosen = sum(1 for value in values if low <= value <= high)
        select = dict(bound_a=low, bound_b=high, op_a=Op.GE, op_b=Op.LE, **plain)
        cases.append(Case(f"w{width} predicate, capacity one byte short of the rows", data, len(values),
                          Err.OUT_OVERFLOW, capacity=chosen * size - 1, mode=Mode.PRED, bmo_enable=True, **select))
        cases.append(Case(f"w{width} predicate and bitmap, a cut run behind", cut, len(values) + 9,
                          Err.HDR_TRUNCATED, mode=Mode.PRED_BITMAP, **select))
    data, values = mixed_stream(rng, 40, 32)
    cases.append(Case("bitmap rows into a capacity of 0", data, len(values), Err.OUT_OVERFLOW, width=32, capacity=0,
                      mode=Mode.BITMAP, bitmap_in=bytes([0x10]) + bytes(4)))
    cases.append(Case("no bitmap rows into a capacity of 0, a cut run behind", data + bytes([0x10]), len(values) + 3,
                      Err.HDR_TRUNCATED, width=32, capacity=0, mode=Mode.BITMAP, bitmap_in=bytes(6)))
    return cases


# chunk framing and filters on the faulty jobs, in turn
def dress(cases, rng):
    for number, case in enumerate(cases):
        if number % 3 == 1 and "codec" not in case.fields and "stream_len" not in case.fields:
            third = len(case.stream) // 3
            plan = [(third, chunks.ZLIB), (third, chunks.STORED), (len(case.stream) - 2 * third, chunks.ZLIB)]
            case.stream = chunks.frame(case.stream, plan)
            case.fields.update(codec=CODEC_ZLIB, chunk_limit=CHUNK_LIMIT)
        if "mode" in case.fields or "capacity" in case.fields:
            continue
        kind = number % 4
        if kind == 1:
            case.fields.update(mode=Mode.PRED, bmo_enable=True)
        elif kind == 2:
            case.fields.update(mode=Mode.BITMAP)
        elif kind == 3:
            case.fields.update(mode=Mode.PRED_BITMAP)
        if kind in (1, 3):
            case.fields.update(op_a=Op.GT, bound_a=rng.randrange(500), op_b=Op.NE, bound_b=rng.getrandbits(8))
    return cases


# clean jobs beside the faulty ones
def neighbour(env, number):
    rng = env.rng
    width = (16, 64, 32, 8)[number % 4]
    signed = bool(number % 3)
    data, values = mixed_stream(rng, rng.choice((30, 120)), width, signed)
    fields = dict(width=width, signed=signed, label=f"clean {number}")
    kind = number % 4
    if kind in (1, 3):
        cut = rng.randrange(len(data) + 1)
        data = chunks.frame(data, [(cut, chunks.ZLIB), (len(data) - cut, chunks.STORED)])
        fields.update(codec=CODEC_ZLIB, chunk_limit=CHUNK_LIMIT)
    if kind == 2:
        fields.update(mode=Mode.PRED, bmo_enable=True, op_a=Op.NE, bound_a=values[0], op_b=Op.GE,
                      bound_b=min(values))
    elif kind == 3:
        fields.update(mode=Mode.PRED_BITMAP, op_a=Op.LE, bound_a=max(values), op_b=Op.NE, bound_b=values[-1])
    job = env.job(data, len(values), **fields)
    job.case = None
    return job


def describe_case(env, job):
    case = job.case
    fields = {key: value for key, value in job.fields.items() if not key.endswith("_addr")}
    stream = case.stream.hex()
    stream = stream if len(stream) <= 192 else f"{stream[:192]}... ({len(case.stream)} bytes)"
    lines = [f"  case '{case.label}', seed {env.seed}, ring {job.index}",
             f"  fields {fields}",
             f"  stream {stream}"]
    if job.record is not None:
        lines.append(f"  seen {Record.unpack(bytes_of(job.record))}")
    lines += [f"  model {outcome}" for outcome in job.expected.outcomes]
    return "\n".join(lines)


def faulty_job(env, case):
    fields = dict(case.fields)
    fields.setdefault("width", 64)
    if fields.get("stream_len", 0) > len(case.stream):
        # the window past the written bytes is kept apart from every other window
        fields["stream_addr"] = env.allocate(fields["stream_len"], offset=env.rng.randrange(64))
    job = env.job(case.stream, case.count, label=case.label, **fields)
    job.case = case
    return job


async def run_batch(env, jobs, problems, tally):
    await env.submit_all(jobs)
    for job in jobs:
        await env.wait_job(job, JOB_WATCHDOG)
    for job in jobs:
        allowed = set().union(*(outcome.codes for outcome in job.expected.outcomes))
        if job.case is not None and not job.case.meant & allowed:
            problems.append(f"the model does not give the fault the case was built for\n{describe_case(env, job)}")
        try:
            outcome = env.check(job)
        except AssertionError as error:
            problems.append(str(error) + ("\n" + describe_case(env, job) if job.case else ""))
            continue
        if job.case is not None:
            tally[outcome.record.code_name if outcome.record.status == Status.ERROR else "done"] += 1


async def campaign(dut, env, region, cases):
    # each batch runs clean, faulty, clean, ..., faulty, clean, and every record must follow the one
    # before it within the watchdog
    problems = []
    tally = Counter()
    made = 0
    for start in range(0, len(cases), BATCH):
        read, read_jitter, write, write_jitter, interleave, stall = TIMINGS[start // BATCH % len(TIMINGS)]
        env.mem.set_latency(read=read, read_jitter=read_jitter, write=write, write_jitter=write_jitter)
        env.mem.read_interleave = interleave
        env.mem.set_stall(ar=stall / 2, r=stall, aw=stall / 2, w=stall, b=stall / 2)
        jobs = [neighbour(env, made)]
        made += 1
        for case in cases[start:start + BATCH]:
            jobs += [faulty_job(env, case), neighbour(env, made)]
            made += 1
        await run_batch(env, jobs, problems, tally)

    # then four faulty jobs back to back, which fail in all four job slots at once
    env.mem.set_latency(read=4, read_jitter=0, write=4, write_jitter=0)
    env.mem.set_stall(ar=0, r=0, aw=0, w=0, b=0)
    burst = [faulty_job(env, case) for case in cases[::max(1, len(cases) // 4)][:4]]
    await run_batch(env, [neighbour(env, made)] + burst + [neighbour(env, made + 1)], problems, tally)
    made += 2

    await env.finish()
    assert await env.read(orc.GLOBAL_ERR) == 0, "GLOBAL_ERR set without a record write error"
    dut._log.info("%s: %d faulty and %d clean jobs: %s", region, len(cases) + len(burst), made,
                  ", ".join(f"{name} {count}" for name, count in sorted(tally.items())))
    return problems


# CORRUPT_SEED gives other cases, neighbours and timings for extra campaigns
async def run_regions(dut, name, regions):
    campaign_seed = os.environ.get("CORRUPT_SEED")
    env = orc.OrcEnv(dut, name, seed=None if campaign_seed is None else int(campaign_seed) ^ zlib.crc32(name.encode()))
    await env.start()
    WriteGuard(env)
    assert env.inf_enable, "the fault campaign needs an INF_ENABLE = 1 build"
    await env.enable()
    problems = []
    for region, build, dressed in regions:
        cases = build(random.Random(env.seed ^ zlib.crc32(region.encode())))
        problems += await campaign(dut, env, region, dress(cases, env.rng) if dressed else cases)
    assert not problems, f"{len(problems)} jobs differ from the model\n" + "\n".join(problems)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_corrupt_streams(dut):
    await run_regions(dut, "test_corrupt_streams", (("chunk headers", chunk_cases, True),
                                                    ("deflate blocks", deflate_cases, True),
                                                    ("long windows", long_window_cases, True)))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_corrupt_values(dut):
    await run_regions(dut, "test_corrupt_values", (("run headers", run_cases, True),
                                                   ("width codes", width_code_cases, True),
                                                   ("output windows", window_cases, False)))
