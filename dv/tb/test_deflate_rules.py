import zlib

import cocotb
from orcmodel import Err, chunks, rlev2

import orc_env as orc
from orc_env import CODEC_ZLIB
from orc_stim import (DISTANCE_BASE, DISTANCE_EXTRA, LENGTH_BASE, LENGTH_EXTRA, BitWriter, _find, _fixed_symbol,
                      canonical_codes)
from test_corrupt import fixed_block, fixed_match, send_lengths, stored_block, table_head, table_of

CHUNK_LIMIT = 0x1_0000
VALUE_BYTES = 8
# 64-bit lanes of a direct run, so any inflated bytes up to this size read back as values
RUN_BYTES = 512 * VALUE_BYTES
ALPHABET = tuple(range(0x41, 0x61))
# lengths 1 to 15 over 16 symbols, a complete code whose last two codes take 15 bits
STEEP = list(range(1, 15)) + [15, 15]


class Case:
    # ahead holds clean compressed bodies that go in chunks of their own before the body
    def __init__(self, label, body, meant, ahead=()):
        self.label = label
        self.body = bytes(body)
        self.meant = meant
        self.ahead = [bytes(item) for item in ahead]


# deflate pieces
def match(length, distance, symbol=None):
    # length 258 goes out as symbol 285 unless another symbol is given
    if symbol is None:
        symbol = 285 if length == 258 else 257 + _find(LENGTH_BASE, length)[0]
    distance_code = _find(DISTANCE_BASE, distance)[0]
    return symbol, length - LENGTH_BASE[symbol - 257], distance_code, distance - DISTANCE_BASE[distance_code]


def put_symbols(writer, literal_lengths, distance_lengths, symbols, end=True):
    # a symbol is a literal or length symbol, or a match as given by match()
    literal_codes = canonical_codes(literal_lengths)
    distance_codes = canonical_codes(distance_lengths)
    for item in list(symbols) + ([256] if end else []):
        if isinstance(item, int):
            writer.code(*literal_codes[item])
            continue
        length_symbol, length_extra, distance_symbol, distance_extra = item
        writer.code(*literal_codes[length_symbol])
        writer.put(length_extra, LENGTH_EXTRA[length_symbol - 257])
        writer.code(*distance_codes[distance_symbol])
        writer.put(distance_extra, DISTANCE_EXTRA[distance_symbol])


def dynamic_block(writer, literal_lengths, distance_lengths, symbols, final=0, items=None, end=True):
    # items replace the plain code-length symbols, as symbols or (repeat symbol, extra bits, extra value)
    sizes = list(literal_lengths) + list(distance_lengths)
    items = sizes if items is None else items
    used = {item[0] if isinstance(item, tuple) else item for item in items}
    # a code-length code needs two codes to be complete
    used |= {0, 1} if len(used) < 2 else set()
    order = table_of(used, 19)
    table_head(writer, len(literal_lengths), len(distance_lengths), 19, order, final)
    send_lengths(writer, order, items)
    put_symbols(writer, literal_lengths, distance_lengths, symbols, end)


def lengths_of(sizes, count):
    lengths = [0] * count
    for symbol, size in sizes.items():
        lengths[symbol] = size
    return lengths


def steep_literals(count=286):
    # 13 literals, the end-of-block code and lengths 284 and 285, the last two on 15 bits
    symbols = list(ALPHABET[:13]) + [256, 284, 285]
    return lengths_of(dict(zip(symbols, STEEP)), count)


def balanced_literals(extra=(), count=286):
    return table_of(set(ALPHABET) | {256} | set(extra), count)


def literal_run(rng, size):
    return [rng.choice(ALPHABET) for _ in range(size)]


def padded(writer):
    return writer.data() + b"\x00"


# stored blocks
def stored_cases(rng):
    cases = []
    data = bytes(literal_run(rng, 40))

    writer = BitWriter()
    stored_block(writer, b"", final=1)
    cases.append(Case("empty final stored block as the whole body", writer.data(), Err.NONE))

    writer = BitWriter()
    stored_block(writer, b"")
    fixed_block(writer, data[:9])
    stored_block(writer, b"")
    stored_block(writer, b"")
    stored_block(writer, data[9:], final=1)
    cases.append(Case("empty stored blocks between data blocks", writer.data(), Err.NONE))

    # zlib skips the bits up to the byte boundary without looking at them
    writer = BitWriter()
    fixed_block(writer, data[:5])
    writer.put(0, 1)
    writer.put(0, 2)
    assert writer.bits, "the stored block header ends on a byte boundary"
    writer.put((1 << (8 - writer.bits)) - 1, 8 - writer.bits)
    writer.put(len(data), 16)
    writer.put(len(data) ^ 0xFFFF, 16)
    for byte in data:
        writer.put(byte, 8)
    stored_block(writer, b"", final=1)
    cases.append(Case("stored block with its alignment bits set", writer.data(), Err.NONE))

    writer = BitWriter()
    stored_block(writer, data, final=1)
    body = writer.data()
    cases.append(Case("final stored block ending on the body end", body, Err.NONE))
    writer = BitWriter()
    stored_block(writer, data, final=1, length=len(data) + 1)
    cases.append(Case("stored LEN one byte past the body end", writer.data(), Err.INF_TRUNCATED))
    cases.append(Case("body ends between stored LEN and NLEN", body[:3], Err.INF_TRUNCATED))
    cases.append(Case("body ends after the stored block type", body[:1], Err.INF_TRUNCATED))

    for length, inverse, label in ((0, 0xFFFE, "LEN 0 with NLEN bit 0 clear"),
                                   (len(data), len(data) ^ 0x7FFF, "NLEN bit 15 clear"),
                                   (len(data), len(data), "NLEN equal to LEN")):
        writer = BitWriter()
        fixed_block(writer, data[:3])
        stored_block(writer, data if length else b"", final=1, length=length, inverse=inverse)
        cases.append(Case(f"stored {label}", writer.data(), Err.INF_STORED_LEN))
    return cases


# block headers, fixed codes and body ends
def fixed_cases(rng):
    cases = []
    data = literal_run(rng, 30)

    writer = BitWriter()
    writer.put(0, 1)
    writer.put(3, 2)
    cases.append(Case("block type 3 not final as the first block", writer.data(), Err.INF_BLOCK_TYPE))
    writer = BitWriter()
    dynamic_block(writer, balanced_literals(), [0], data)
    writer.put(1, 1)
    writer.put(3, 2)
    cases.append(Case("block type 3 after a dynamic block", padded(writer), Err.INF_BLOCK_TYPE))

    for symbol in (286, 287):
        writer = BitWriter()
        fixed_block(writer, b"", final=1, end=False)
        _fixed_symbol(writer, symbol)
        cases.append(Case(f"length symbol {symbol} as the first symbol", padded(writer), Err.INF_LITLEN_SYMBOL))
    for code in (30, 31):
        writer = BitWriter()
        fixed_block(writer, data[:1], final=1, end=False)
        _fixed_symbol(writer, 285)
        writer.code(code, 5)
        cases.append(Case(f"length 258 then distance symbol {code}", padded(writer), Err.INF_DIST_SYMBOL))

    # ends of the body
    writer = BitWriter()
    writer.put(1, 1)
    writer.put(1, 2)
    cases.append(Case("body ends after the final block's three header bits", writer.data(), Err.INF_TRUNCATED))
    writer = BitWriter()
    fixed_block(writer, data, final=1, end=False)
    fixed_match(writer, 20, 20)
    whole = writer.data()
    cases.append(Case("body ends inside a distance's extra bits", whole[:-1], Err.INF_TRUNCATED))
    _fixed_symbol(writer, 256)
    body = writer.data()
    cases.append(Case("body ends one byte before the end-of-block code ends", body[:-1], Err.INF_TRUNCATED))

    # the literal 0x90 takes nine bits, so one to seven more of them bring the block end onto a byte boundary
    for extra in range(8):
        writer = BitWriter()
        fixed_block(writer, bytes(data) + b"\x90" * extra, final=1)
        if not writer.bits:
            break
    cases.append(Case("final end-of-block code in the last bit of the body", writer.data(), Err.NONE))

    # empty final blocks of each type behind data, and runs of empty blocks
    for kind in ("fixed", "stored", "dynamic"):
        writer = BitWriter()
        fixed_block(writer, data)
        if kind == "fixed":
            fixed_block(writer, b"", final=1)
        elif kind == "stored":
            stored_block(writer, b"", final=1)
        else:
            dynamic_block(writer, lengths_of({256: 1}, 257), [0], [], final=1)
        cases.append(Case(f"empty final {kind} block behind data", writer.data(), Err.NONE))
    writer = BitWriter()
    for _ in range(12):
        fixed_block(writer, b"")
        stored_block(writer, b"")
        dynamic_block(writer, lengths_of({256: 1}, 257), [0], [])
    fixed_block(writer, data, final=1)
    cases.append(Case("36 empty blocks of every type ahead of the data", writer.data(), Err.NONE))
    return cases


# code-length repeats and table sizes
def repeat_cases(rng):
    cases = []
    data = literal_run(rng, 20)
    literals = balanced_literals(extra=(257, 264), count=265)
    plain = list(literals)

    # eight distance lengths of 3: 3, 3 and a repeat of six ends on the last one
    for over, label in ((0, "ends on"), (1, "runs one past")):
        writer = BitWriter()
        items = plain + [3, 3] + [3] * over + [(16, 2, 3)]
        dynamic_block(writer, literals, [3] * 8, data + [match(10, 7)], final=1, items=items)
        cases.append(Case(f"repeat 16 of six {label} the last distance length", writer.data(),
                          Err.NONE if not over else Err.INF_REPEAT_PAST))

    # distance codes 0 and 1 of one bit, then eight zeros by code 17
    for over, label in ((0, "ends on"), (1, "runs one past")):
        writer = BitWriter()
        items = plain + [1, 1, (17, 3, 5 + over)]
        dynamic_block(writer, literals, [1, 1] + [0] * 8, data + [match(3, 2)], final=1, items=items)
        cases.append(Case(f"repeat 17 {label} the last distance length", writer.data(),
                          Err.NONE if not over else Err.INF_REPEAT_PAST))

    # literal lengths end at 256, so 29 length and 30 distance lengths of zero follow by code 18
    literals = balanced_literals()
    for over, label in ((0, "ends on"), (1, "runs one past")):
        writer = BitWriter()
        items = literals[:257] + [(18, 7, 59 - 11 + over)]
        dynamic_block(writer, literals, [0] * 30, data, final=1, items=items)
        cases.append(Case(f"repeat 18 of 59 zeros {label} the last distance length", writer.data(),
                          Err.NONE if not over else Err.INF_REPEAT_PAST))

    # the largest tables with their longest codes in use
    distances = STEEP + [0] * 14
    writer = BitWriter()
    symbols = [ALPHABET[0]] * 200 + [ALPHABET[12]] * 56
    symbols += [match(258, 256, symbol=284), match(258, 193), match(257, 256), match(227, 129)]
    dynamic_block(writer, steep_literals(), distances, symbols, final=1)
    cases.append(Case("HLIT 29 and HDIST 29 with 15-bit length and distance codes", writer.data(), Err.NONE))
    return cases


# one-code tables and the order of table faults
def code_cases(rng):
    cases = []
    data = literal_run(rng, 20)
    literals = balanced_literals(extra=(257,))

    for size in (2, 15):
        writer = BitWriter()
        dynamic_block(writer, literals, [0, 0, size], data + [match(3, 3)], final=1)
        cases.append(Case(f"one distance code of {size} bits", padded(writer), Err.INF_DIST_CODE))
    for size in (2, 15):
        writer = BitWriter()
        dynamic_block(writer, lengths_of({256: size}, 257), [0], [], final=1)
        cases.append(Case(f"end-of-block code alone on {size} bits", padded(writer), Err.INF_LITLEN_CODE))
    writer = BitWriter()
    dynamic_block(writer, lengths_of({ALPHABET[0]: 1}, 257), [0], [], final=1, end=False)
    cases.append(Case("one literal code of one bit and no end-of-block code", padded(writer), Err.INF_NO_EOB))

    # zlib checks the end-of-block length first, then the literal table, then the distance table
    over = list(literals)
    over[ALPHABET[0]] = 1
    over[ALPHABET[1]] = 1
    no_end = list(over)
    no_end[256] = 0
    short = list(literals)
    short[257] = 0
    for label, lengths, distances, meant in (
            ("no end-of-block code in an over-subscribed literal table", no_end, [1, 1], Err.INF_NO_EOB),
            ("no end-of-block code and an over-subscribed distance table", no_end, [1, 1, 1], Err.INF_NO_EOB),
            ("literal and distance tables over-subscribed", over, [1, 1, 1], Err.INF_LITLEN_CODE),
            ("literal table incomplete, distance table over-subscribed", short, [1, 1, 1], Err.INF_LITLEN_CODE)):
        writer = BitWriter()
        sizes = list(lengths) + list(distances)
        order = table_of(set(sizes), 19)
        table_head(writer, len(lengths), len(distances), 19, order)
        send_lengths(writer, order, sizes)
        cases.append(Case(label, writer.data() + bytes(4), meant))

    writer = BitWriter()
    dynamic_block(writer, balanced_literals(), [0] * 30, data, final=1)
    cases.append(Case("thirty distance lengths of zero and no match", writer.data(), Err.NONE))
    return cases


# dynamic blocks back to back
def sequence_cases(rng):
    cases = []
    data = literal_run(rng, 24)

    # tables that grow and shrink from block to block
    writer = BitWriter()
    head = [ALPHABET[0]] * 250 + [ALPHABET[5]] * 6
    dynamic_block(writer, steep_literals(), STEEP + [0] * 14, head + [match(258, 256, symbol=284),
                                                                      match(258, 193)])
    dynamic_block(writer, balanced_literals(count=257), [0], data)
    dynamic_block(writer, balanced_literals(extra=(257, 258), count=259), [1], data + [match(3, 1), match(4, 1)])
    dynamic_block(writer, lengths_of({256: 1}, 257), [0], [])
    matches = [match(length, distance) for length, distance in ((3, 5), (10, 24), (258, 300), (17, 700))]
    dynamic_block(writer, balanced_literals(extra={item[0] for item in matches}), table_of(range(20), 20),
                  data + matches)
    dynamic_block(writer, steep_literals(), [1], [ALPHABET[3], match(258, 1)], final=1)
    cases.append(Case("six dynamic blocks of changing table sizes", writer.data(), Err.NONE))

    # a code that the block before used and this block leaves unused must not decode
    two = balanced_literals(extra=(257,), count=258)
    writer = BitWriter()
    dynamic_block(writer, two, [1, 1], data + [match(3, 1), match(3, 2)])
    dynamic_block(writer, two, [1], data + [257], final=1, end=False)
    writer.code(1, 1)
    cases.append(Case("unused code of a one-code distance table after a two-code one", padded(writer),
                      Err.INF_DIST_SYMBOL))
    writer = BitWriter()
    dynamic_block(writer, two, [1, 1], data + [match(3, 1)])
    dynamic_block(writer, lengths_of({256: 1}, 257), [0], [], final=1, end=False)
    writer.code(1, 1)
    cases.append(Case("unused code of an end-of-block-only table after a full one", padded(writer),
                      Err.INF_LITLEN_SYMBOL))
    writer = BitWriter()
    dynamic_block(writer, two, [1, 1], data + [match(3, 2)])
    dynamic_block(writer, two, [0], data + [257], final=1, end=False)
    writer.code(0, 1)
    cases.append(Case("a match under a table of no distance code after one with two", padded(writer),
                      Err.INF_DIST_SYMBOL))
    writer = BitWriter()
    dynamic_block(writer, two, [1, 1], data)
    dynamic_block(writer, two, [1], [], final=1, items=[(16, 2, 0)] + two[3:] + [1])
    cases.append(Case("repeat 16 first in the second dynamic block", padded(writer), Err.INF_REPEAT_FIRST))
    writer = BitWriter()
    dynamic_block(writer, steep_literals(), [1], [ALPHABET[0]] + [match(258, 1)])
    fixed_block(writer, b"", final=1, end=False)
    _fixed_symbol(writer, 286)
    cases.append(Case("fixed length symbol 286 after a dynamic block", padded(writer), Err.INF_LITLEN_SYMBOL))

    # history within the chunk only: a distance one past the chunk's first byte behind a stored chunk
    writer = BitWriter()
    fixed_block(writer, bytes(data), final=1, end=False)
    fixed_match(writer, 3, len(data) + 1)
    far = padded(writer)
    cases.append(Case("distance one past the chunk start behind a stored chunk", far, Err.INF_DIST_FAR))

    # nine clean chunks ahead keep the eight engines busy, so the faulty chunk goes to an engine that
    # decoded one of them
    ahead = []
    for _ in range(9):
        writer = BitWriter()
        dynamic_block(writer, two, [1, 1], literal_run(rng, 20) + [match(3, 1), match(3, 2)], final=1)
        ahead.append(writer.data())
    writer = BitWriter()
    dynamic_block(writer, two, [1], data + [257], final=1, end=False)
    writer.code(1, 1)
    cases.append(Case("unused code of a one-code distance table behind chunks of two-code tables",
                      padded(writer), Err.INF_DIST_SYMBOL, ahead))
    writer = BitWriter()
    dynamic_block(writer, lengths_of({256: 1}, 257), [0], [], final=1, end=False)
    writer.code(1, 1)
    cases.append(Case("unused code of an end-of-block-only table behind chunks of full tables", padded(writer),
                      Err.INF_LITLEN_SYMBOL, ahead))
    cases.append(Case("distance one past the chunk start behind nine compressed chunks", far, Err.INF_DIST_FAR,
                      ahead))
    return cases


def zlib_accepts(body):
    # a whole raw Deflate stream: no zlib error, the final block reached and no byte left over
    engine = zlib.decompressobj(-15)
    try:
        engine.decompress(body)
    except zlib.error:
        return False
    return engine.eof and not engine.unused_data


def direct_header(count):
    return (1 << 14 | rlev2.code_of(64) << 9 | count - 1).to_bytes(2, "big")


def case_job(env, case, lead_kind, tail):
    # the inflated bytes are the lanes of one direct run of 64-bit values, whose header comes in a chunk of
    # its own ahead and whose last lane is filled with zero bytes in the stored chunk of runs behind
    bodies = case.ahead + [case.body]
    size = sum(len(chunks.inflate(body, CHUNK_LIMIT).data) for body in bodies)
    assert size <= RUN_BYTES, f"'{case.label}' inflates to {size} bytes"
    values = -(-size // VALUE_BYTES)
    pad = bytes(values * VALUE_BYTES - size)
    stream = chunks.frame(direct_header(values), [(2, lead_kind)]) if values else b""
    for body in bodies:
        stream += chunks.header(len(body), False) + body
    stream += chunks.frame_stored(pad + tail.data, [len(pad) + len(tail.data)])
    return env.job(stream, values + len(tail.values), codec=CODEC_ZLIB, chunk_limit=CHUNK_LIMIT, label=case.label)


def verdicts(cases):
    # the model must give the intended result and agree with zlib on accept and reject
    problems = []
    for case in cases:
        fault = chunks.inflate(case.body, CHUNK_LIMIT).fault
        code = Err.NONE if fault is None else fault.code
        if code != case.meant:
            problems.append(f"model gives {Err(code).name} for '{case.label}', the test meant {case.meant.name}")
        if zlib_accepts(case.body) != (fault is None):
            problems.append(f"zlib and the model differ on '{case.label}': model {Err(code).name}")
        if not all(zlib_accepts(body) and not chunks.inflate(body, CHUNK_LIMIT).fault for body in case.ahead):
            problems.append(f"a chunk ahead of '{case.label}' is not clean")
    return problems


async def run_cases(dut, name, builder):
    env = await orc.make_env(dut, name)
    assert env.inf_enable, "deflate rule tests need an INF_ENABLE = 1 build"
    env.mem.set_latency(read=40, read_jitter=40, write=20, write_jitter=20)
    rng = env.rng
    cases = builder(rng)
    problems = verdicts(cases)
    assert not problems, "\n".join(problems)

    tail = rlev2.Encoder(False)
    tail.short_repeat(0x5A5A, 5)
    tail.direct([rng.getrandbits(20) for _ in range(9)])
    jobs = []
    for number, case in enumerate(cases):
        # the run header ahead of the chunk comes from a stored chunk and a compressed one in turn
        lead_kind = chunks.STORED if number % 2 else chunks.ZLIB
        if case.meant == Err.INF_DIST_FAR and not case.ahead:
            lead_kind = chunks.STORED
        jobs.append((case, case_job(env, case, lead_kind, tail)))
    for _, job in jobs:
        await env.submit(job)

    failed = []
    for case, job in jobs:
        await env.wait_job(job)
        codes = set().union(*(outcome.codes for outcome in job.expected.outcomes))
        assert case.meant in codes, f"model gives {job.expected.outcomes} for job '{case.label}'"
        try:
            env.check(job)
        except AssertionError as error:
            failed.append(str(error))
    for text in failed:
        dut._log.error(text)
    dut._log.info("%d deflate rule cases, %d failed", len(jobs), len(failed))
    assert not failed, f"{len(failed)} of {len(jobs)} cases differ from the model, first: {failed[0]}"
    await env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_deflate_rules_stored(dut):
    await run_cases(dut, "test_deflate_rules_stored", stored_cases)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_deflate_rules_fixed(dut):
    await run_cases(dut, "test_deflate_rules_fixed", fixed_cases)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_deflate_rules_repeats(dut):
    await run_cases(dut, "test_deflate_rules_repeats", repeat_cases)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_deflate_rules_codes(dut):
    await run_cases(dut, "test_deflate_rules_codes", code_cases)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_deflate_rules_sequences(dut):
    await run_cases(dut, "test_deflate_rules_sequences", sequence_cases)
