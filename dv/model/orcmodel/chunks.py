import zlib
from dataclasses import dataclass

from .deflate import repeat_fault
from .desc import CHUNK_LIMIT_MAX, Err, Fault

HEADER_BYTES = 3
DEFAULT_LEVEL = 6
WBITS = -15

STORED = "stored"
ZLIB = "zlib"
RAW = "raw-compressed-bytes"

# zlib's inflate messages against the block's codes, most specific first
_INF_MESSAGES = (
    ("invalid block type", (Err.INF_BLOCK_TYPE,)),
    ("invalid stored block lengths", (Err.INF_STORED_LEN,)),
    ("too many length or distance symbols", (Err.INF_SYMBOL_COUNT,)),
    ("invalid code lengths set", (Err.INF_CLEN_CODE,)),
    ("invalid bit length repeat", None),
    ("invalid literal/lengths set", (Err.INF_LITLEN_CODE,)),
    ("invalid distances set", (Err.INF_DIST_CODE,)),
    ("missing end-of-block", (Err.INF_NO_EOB,)),
    ("invalid literal/length code", (Err.INF_LITLEN_SYMBOL,)),
    ("invalid distance code", (Err.INF_DIST_SYMBOL,)),
    ("invalid distance too far back", (Err.INF_DIST_FAR,)),
)
_INF_REJECTS = tuple(code for code in Err if Err.INF_BLOCK_TYPE <= code <= Err.INF_DIST_FAR)


def header(length, original):
    if not 0 <= length <= CHUNK_LIMIT_MAX:
        raise ValueError(f"chunk length {length} does not fit 23 bits")
    return (2 * length + (1 if original else 0)).to_bytes(HEADER_BYTES, "little")


def parse_header(raw):
    value = int.from_bytes(raw[:HEADER_BYTES], "little")
    return value >> 1, bool(value & 1)


def deflate(data, level=DEFAULT_LEVEL):
    engine = zlib.compressobj(level, zlib.DEFLATED, WBITS)
    return engine.compress(bytes(data)) + engine.flush()


def frame_stored(data, chunk_sizes):
    data = bytes(data)
    if sum(chunk_sizes) != len(data):
        raise ValueError(f"chunk sizes add up to {sum(chunk_sizes)}, data holds {len(data)} bytes")
    out = bytearray()
    position = 0
    for size in chunk_sizes:
        out += header(size, True) + data[position:position + size]
        position += size
    return bytes(out)


def frame(data, plan, level=DEFAULT_LEVEL):
    # a raw-compressed-bytes item whose first element is bytes is framed as given and uses no data
    data = bytes(data)
    out = bytearray()
    position = 0
    for item in plan:
        amount, kind = item[0], item[1]
        item_level = item[2] if len(item) > 2 else level
        if kind == RAW and isinstance(amount, (bytes, bytearray)):
            out += header(len(amount), False) + bytes(amount)
            continue
        if position + amount > len(data):
            raise ValueError(f"plan asks for {amount} bytes at {position}, data holds {len(data)}")
        piece = data[position:position + amount]
        position += amount
        if kind == STORED:
            out += header(len(piece), True) + piece
        elif kind in (ZLIB, RAW):
            body = deflate(piece, item_level) if kind == ZLIB else piece
            out += header(len(body), False) + body
        else:
            raise ValueError(f"unknown chunk kind {kind!r}")
    if position != len(data):
        raise ValueError(f"plan covers {position} of {len(data)} bytes")
    return bytes(out)


@dataclass
class Inflated:
    data: bytes
    fault: Fault = None


def _reject(error, body, position):
    message = str(error)
    rule = f"zlib raises '{message.split(': ', 1)[-1]}' on body byte {position}"
    for text, codes in _INF_MESSAGES:
        if text in message:
            codes = codes or (repeat_fault(body[:position + 1]),)
            return Fault(codes[0], position, codes=frozenset(codes), rule=rule)
    return Fault(_INF_REJECTS[0], position, codes=frozenset(_INF_REJECTS), rule=rule)


def inflate(body, limit):
    # the fault offset is the body byte on which zlib, fed one byte at a time, reports the fault,
    # the body end when the body ends before the final block, or the first byte after the final block
    body = bytes(body)
    engine = zlib.decompressobj(WBITS)
    try:
        out = engine.decompress(body, limit + 1)
    except zlib.error:
        return _inflate_stepwise(body, limit)
    if len(out) > limit:
        return _inflate_stepwise(body, limit)
    if not engine.eof:
        return Inflated(out, Fault(Err.INF_TRUNCATED, len(body), rule="body ends before the final block"))
    if engine.unused_data:
        end = len(body) - len(engine.unused_data)
        return Inflated(out, Fault(Err.INF_TRAILING, end, rule=f"final block ends before body byte {end}"))
    return Inflated(out)


def _inflate_stepwise(body, limit, block=4096):
    # inside the failing block a byte is fed at a time, which keeps zlib off its fast path, so it
    # reports on the byte that holds the last bit it reads
    engine = zlib.decompressobj(WBITS)
    out = bytearray()
    position = 0
    while position < len(body):
        piece = body[position:position + block]
        saved = engine.copy()
        try:
            produced = engine.decompress(piece)
            if len(out) + len(produced) <= limit:
                out += produced
                position += len(piece)
                continue
        except zlib.error:
            pass
        engine = saved
        for offset in range(len(piece)):
            try:
                out += engine.decompress(piece[offset:offset + 1])
            except zlib.error as error:
                fault = _reject(error, body, position + offset)
                passed = _output_past_limit(body[:position + offset + 1], limit, fault.code == Err.INF_DIST_FAR)
                if passed is None:
                    return Inflated(bytes(out), fault)
                return Inflated(passed, Fault(fault.code, fault.offset, codes=fault.codes | {Err.INF_OVER_LIMIT},
                                              rule=f"{fault.rule}, where the output also passes {limit} bytes"))
            if len(out) > limit:
                return Inflated(bytes(out[:limit]), Fault(
                    Err.INF_OVER_LIMIT, position + offset,
                    rule=f"zlib output passes {limit} bytes on body byte {position + offset}"))
        position += len(piece)
    raise AssertionError("zlib accepted stepwise what it rejected whole")


def _output_past_limit(prefix, limit, far):
    # zlib keeps no output of a call that fails, so the body up to the failing byte is fed again with
    # room for the limit only, and zlib stops without the fault when a symbol before it needs more.
    # A distance too far back is checked only once there is room to copy, so that fault gets one byte
    # more, or its own match would count.
    engine = zlib.decompressobj(WBITS)
    try:
        out = engine.decompress(prefix, limit + 1 if far else limit)
    except zlib.error:
        return None
    return out[:limit]


@dataclass
class Chunk:
    header_offset: int
    length: int
    stored: bool
    decoded_start: int
    data: bytes
    fault: Fault = None

    @property
    def body_offset(self):
        return self.header_offset + HEADER_BYTES

    @property
    def decoded_length(self):
        return len(self.data)


@dataclass
class Walk:
    chunks: list
    fault: Fault
    stream_length: int

    @property
    def inflate_faults(self):
        return [chunk.fault for chunk in self.chunks if chunk.fault]

    @property
    def complete(self):
        return self.fault is None and not self.inflate_faults

    @property
    def decoded_length(self):
        return sum(chunk.decoded_length for chunk in self.chunks)


def walk(stream, chunk_limit, inf_enable=True):
    # an inflate fault stays with its chunk and the walk goes on, because the walker runs ahead of the engines
    stream = bytes(stream)
    chunks = []
    position = 0
    decoded = 0
    fault = None
    while position < len(stream):
        if len(stream) - position < HEADER_BYTES:
            fault = Fault(Err.CHUNK_PAST_END, position)
            break
        # header checks
        length, original = parse_header(stream[position:position + HEADER_BYTES])
        if length > chunk_limit:
            fault = Fault(Err.CHUNK_OVER_LIMIT, position)
            break
        if position + HEADER_BYTES + length > len(stream):
            fault = Fault(Err.CHUNK_PAST_END, position)
            break
        if not original and not inf_enable:
            fault = Fault(Err.CHUNK_NO_INFLATE, position)
            break

        # body
        body_start = position + HEADER_BYTES
        body = stream[body_start:body_start + length]
        chunk_fault = None
        if original:
            data = body
        else:
            result = inflate(body, chunk_limit)
            data = result.data
            if result.fault:
                chunk_fault = Fault(result.fault.code, body_start + result.fault.offset, codes=result.fault.codes,
                                    rule=f"{result.fault.rule}, body at {body_start}")
        chunks.append(Chunk(position, length, original, decoded, data, chunk_fault))
        decoded += len(data)
        position = body_start + length
    return Walk(chunks, fault, len(stream))


@dataclass
class Unframed:
    data: bytes
    chunks: list
    error: Fault = None


def unframe(stream, chunk_limit, inf_enable=True):
    result = walk(stream, chunk_limit, inf_enable)
    data = bytearray()
    kept = []
    for chunk in result.chunks:
        if chunk.fault:
            return Unframed(bytes(data), kept, chunk.fault)
        data += chunk.data
        kept.append(chunk)
    return Unframed(bytes(data), kept, result.fault)
