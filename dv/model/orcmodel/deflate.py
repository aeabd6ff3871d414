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


LENGTH_EXTRA = (0,) * 8 + (1,) * 4 + (2,) * 4 + (3,) * 4 + (4,) * 4 + (5,) * 4 + (0,)
DISTANCE_EXTRA = (0, 0) + tuple(index // 2 - 1 for index in range(2, 30))


class BitReader:
    def __init__(self, data):
        self.data = data
        self.position = 0

    def bits(self, count):
        # least significant bit first; an IndexError past the end
        value = 0
        for shift in range(count):
            value |= (self.data[self.position >> 3] >> (self.position & 7) & 1) << shift
            self.position += 1
        return value

    def symbol(self, table):
        code = 0
        for length in range(1, 16):
            code = code << 1 | self.bits(1)
            if (length, code) in table:
                return table[(length, code)]
        raise ValueError("no Huffman code matches")


def huffman(lengths):
    table = {}
    code = 0
    for length in range(1, 16):
        for symbol, size in enumerate(lengths):
            if size == length:
                table[(length, code)] = symbol
                code += 1
        code <<= 1
    return table


FIXED_TABLES = (huffman([8] * 144 + [9] * 112 + [7] * 24 + [8] * 8), huffman([5] * 30))


def _code_lengths(reader):
    # the lengths of one dynamic block, or the fault of a repeat zlib rejects as "invalid bit length repeat"
    literal_count = reader.bits(5) + 257
    total = literal_count + reader.bits(5) + 1
    order = [0] * 19
    for index in range(reader.bits(4) + 4):
        order[CL_ORDER[index]] = reader.bits(3)
    table = huffman(order)
    lengths = []
    while len(lengths) < total:
        symbol = reader.symbol(table)
        if symbol < 16:
            lengths.append(symbol)
            continue
        if symbol == 16 and not lengths:
            return Err.INF_REPEAT_FIRST
        if symbol == 16:
            copy, size = 3 + reader.bits(2), lengths[-1]
        elif symbol == 17:
            copy, size = 3 + reader.bits(3), 0
        else:
            copy, size = 11 + reader.bits(7), 0
        if len(lengths) + copy > total:
            return Err.INF_REPEAT_PAST
        lengths += [size] * copy
    return huffman(lengths[:literal_count]), huffman(lengths[literal_count:])


def repeat_fault(body):
    # zlib gives one message for a repeat before the first length and one past the last, so the blocks
    # are walked again up to the failing repeat to tell INF_REPEAT_FIRST from INF_REPEAT_PAST
    reader = BitReader(bytes(body))
    final = 0
    while not final:
        final = reader.bits(1)
        kind = reader.bits(2)
        if kind == 0:
            reader.position = (reader.position + 7) & ~7
            reader.position += 32 + 8 * reader.bits(16)
            continue
        tables = FIXED_TABLES if kind == 1 else _code_lengths(reader)
        if not isinstance(tables, tuple):
            return tables
        literals, distances = tables
        symbol = reader.symbol(literals)
        while symbol != 256:
            if symbol > 256:
                reader.bits(LENGTH_EXTRA[symbol - 257])
                reader.bits(DISTANCE_EXTRA[reader.symbol(distances)])
            symbol = reader.symbol(literals)
    raise ValueError("the body holds no faulty code-length repeat")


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
