import zlib

from .desc import Err

CL_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)


class BitWriter:
    # fields go in from the least significant bit and huffman codes are reversed
    def __init__(self):
        self.value = 0
        self.count = 0

    def put(self, value, width):
        self.value |= value << self.count
        self.count += width
        return self

    def code(self, code, length):
        return self.put(int(format(code, f"0{length}b")[::-1], 2), length)

    def bytes(self):
        return self.value.to_bytes((self.count + 7) // 8, "little")


def canonical(lengths):
    codes = {}
    code = 0
    for length in range(1, max(lengths.values()) + 1):
        for symbol in sorted(symbol for symbol, size in lengths.items() if size == length):
            codes[symbol] = code
            code += 1
        code <<= 1
    return codes


def fixed_block():
    return BitWriter().put(1, 1).put(1, 2)


def fixed_literal(bits, literal):
    if literal < 144:
        return bits.code(0x30 + literal, 8)
    return bits.code(0x190 + literal - 144, 9)


def dynamic_header(literals, distances, cl_lengths):
    bits = BitWriter().put(1, 1).put(2, 2).put(literals - 257, 5).put(distances - 1, 5)
    order = [cl_lengths.get(symbol, 0) for symbol in CL_ORDER]
    used = 19
    while used > 4 and not order[used - 1]:
        used -= 1
    bits.put(used - 4, 4)
    for length in order[:used]:
        bits.put(length, 3)
    return bits


def _zeros(bits, codes, lengths, count):
    while count:
        run = min(count, 138)
        bits.code(codes[18], lengths[18]).put(run - 11, 7)
        count -= run


def _lengths_then(header_literals, header_distances, body):
    lengths = {1: 1, 18: 2, 0: 2}
    codes = canonical(lengths)
    bits = dynamic_header(header_literals, header_distances, lengths)
    body(bits, codes, lengths)
    return bits.bytes() + b"\0\0"


def faulty_body(code):
    if code == Err.INF_BLOCK_TYPE:
        return bytes((0x07,))
    if code == Err.INF_STORED_LEN:
        return bytes((0x01, 0x05, 0x00, 0x00, 0x00))
    if code == Err.INF_SYMBOL_COUNT:
        return BitWriter().put(1, 1).put(2, 2).put(30, 5).put(0, 5).put(0, 4).bytes()
    if code == Err.INF_CLEN_CODE:
        return dynamic_header(257, 1, {16: 1, 17: 1, 18: 1, 0: 1}).bytes()
    if code in (Err.INF_REPEAT_FIRST, Err.INF_REPEAT_PAST):
        lengths = {16: 1, 1: 1}
        codes = canonical(lengths)
        bits = dynamic_header(257, 1, lengths)
        if code == Err.INF_REPEAT_PAST:
            bits.code(codes[1], 1)
            for _ in range(50):
                bits.code(codes[16], 1).put(3, 2)
        else:
            bits.code(codes[16], 1).put(0, 2)
        return bits.bytes() + b"\0\0"
    if code == Err.INF_LITLEN_CODE:
        def body(bits, codes, lengths):
            for _ in range(3):
                bits.code(codes[1], 1)
            _zeros(bits, codes, lengths, 253)
            bits.code(codes[1], 1).code(codes[1], 1)
        return _lengths_then(257, 1, body)
    if code == Err.INF_DIST_CODE:
        def body(bits, codes, lengths):
            bits.code(codes[1], 1)
            _zeros(bits, codes, lengths, 255)
            for _ in range(4):
                bits.code(codes[1], 1)
        return _lengths_then(257, 3, body)
    if code == Err.INF_NO_EOB:
        def body(bits, codes, lengths):
            _zeros(bits, codes, lengths, 257)
            bits.code(codes[1], 1)
        return _lengths_then(257, 1, body)
    if code == Err.INF_LITLEN_SYMBOL:
        return fixed_block().code(0xC6, 8).bytes() + b"\0"
    if code == Err.INF_DIST_SYMBOL:
        return fixed_literal(fixed_block(), 0x61).code(1, 7).code(30, 5).bytes() + b"\0"
    if code == Err.INF_DIST_FAR:
        return fixed_block().code(1, 7).code(0, 5).bytes() + b"\0"
    raise ValueError(f"no crafted body for {code!r}")


# zero has a one-bit code, so one byte can hold the literal that passes a chunk-size limit and a
# later faulty match; the lone distance code is 48 (code 0 and four extra bits) and code 1 is unused
LIMIT_LITERALS = {0: 1, 256: 2, 257: 2}
LIMIT_DISTANCE = 10


def zeros_then_fault(literals, fault):
    cl_lengths = {1: 2, 2: 2, 17: 2, 18: 2}
    cl_codes = canonical(cl_lengths)
    bits = dynamic_header(258, LIMIT_DISTANCE + 1, cl_lengths)

    def length(symbol, *extra):
        bits.code(cl_codes[symbol], cl_lengths[symbol])
        if extra:
            bits.put(*extra)

    # code lengths
    length(1)
    length(18, 138 - 11, 7)
    length(18, 117 - 11, 7)
    length(2)
    length(2)
    length(17, LIMIT_DISTANCE - 3, 3)
    length(1)

    # zeros and the faulty match of length 3
    codes = canonical(LIMIT_LITERALS)
    for _ in range(literals):
        bits.code(codes[0], 1)
    bits.code(codes[257], 2)
    if fault == Err.INF_DIST_FAR:
        bits.code(0, 1).put(15, 4)
    elif fault == Err.INF_DIST_SYMBOL:
        bits.code(1, 1)
    else:
        raise ValueError(f"no zero run ends in {fault!r}")
    return bits.bytes()


def bytewise(body, limit):
    # plain reference for the tests: zlib fed one byte at a time from the start
    engine = zlib.decompressobj(-15)
    size = 0
    for offset in range(len(body)):
        try:
            size += len(engine.decompress(body[offset:offset + 1]))
        except zlib.error as error:
            return str(error), offset
        if size > limit:
            return Err.INF_OVER_LIMIT, offset
        if engine.eof and engine.unused_data:
            return Err.INF_TRAILING, offset
    return (None, None) if engine.eof else (Err.INF_TRUNCATED, len(body))
