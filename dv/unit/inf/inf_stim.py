import zlib

from orcmodel.deflate import CL_ORDER, BitWriter, canonical
from orcmodel.rlev2 import Encoder

WBITS = -15
STRATEGIES = {
    "default": zlib.Z_DEFAULT_STRATEGY,
    "filtered": zlib.Z_FILTERED,
    "huffman": zlib.Z_HUFFMAN_ONLY,
    "rle": zlib.Z_RLE,
    "fixed": zlib.Z_FIXED,
}

LENGTH_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83, 99, 115, 131,
               163, 195, 227, 258)
LENGTH_EXTRA = (0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 2, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 5, 5, 0)
DIST_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025, 1537, 2049,
             3073, 4097, 6145, 8193, 12289, 16385, 24577)
DIST_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 12, 12, 13, 13)


# source data

def column(rng, kind, count):
    if kind == "time":
        value = rng.randrange(1_600_000_000, 1_700_000_000)
        steps = (1, 1, 1, 60, 60, 3600, rng.randrange(0, 4000))
        values = []
        for _ in range(count):
            value += rng.choice(steps)
            values.append(value)
        return False, values
    if kind == "category":
        values = []
        while len(values) < count:
            values += [rng.randrange(0, 12)] * rng.choice((1, 1, 2, 3, 5, 9, 40))
        return False, values[:count]
    if kind == "id":
        return False, [rng.getrandbits(rng.choice((8, 17, 20))) if rng.random() > 0.03 else rng.getrandbits(48)
                       for _ in range(count)]
    if kind == "counter":
        start = rng.randrange(0, 1 << 30)
        step = rng.choice((1, 4, 100, -3))
        return True, [start + step * index for index in range(count)]
    return True, [rng.randrange(-3000, 3000) for _ in range(count)]


def rle_stream(rng, size):
    out = bytearray()
    while len(out) < size:
        kind = rng.choice(("time", "time", "category", "id", "counter", "signed"))
        # about two bytes a value, so short streams do not encode thousands of values
        wanted = max(40, min(3000, (size - len(out)) // 2))
        signed, values = column(rng, kind, rng.randrange(wanted // 2, wanted + 1))
        out += Encoder(signed).auto(values)
    return bytes(out[:size])


def random_data(rng, size):
    return rng.randbytes(size)


def repetitive_data(rng, size):
    words = [rng.randbytes(rng.randrange(1, 40)) for _ in range(24)]
    out = bytearray()
    while len(out) < size:
        pick = rng.random()
        if pick < 0.15:
            out += bytes((rng.getrandbits(8),)) * rng.randrange(3, 700)
        elif pick < 0.25:
            out += rng.randbytes(rng.randrange(1, 50))
        else:
            out += rng.choice(words)
    return bytes(out[:size])


SOURCES = {"rle": rle_stream, "random": random_data, "repetitive": repetitive_data}


def compress(data, level=6, strategy="default", flushes=()):
    # flushes holds (position, mode) pairs, which cut blocks and insert empty stored blocks
    engine = zlib.compressobj(level, zlib.DEFLATED, WBITS, 8, STRATEGIES[strategy])
    out = bytearray()
    position = 0
    for cut, mode in sorted(flushes):
        out += engine.compress(data[position:cut]) + engine.flush(mode)
        position = cut
    out += engine.compress(data[position:]) + engine.flush()
    return bytes(out)


# hand-built blocks

class FixedBlock:
    def __init__(self, final=True, bits=None):
        self.bits = bits or BitWriter()
        self.bits.put(int(final), 1).put(1, 2)

    def symbol(self, symbol):
        if symbol < 144:
            self.bits.code(0x30 + symbol, 8)
        elif symbol < 256:
            self.bits.code(0x190 + symbol - 144, 9)
        elif symbol < 280:
            self.bits.code(symbol - 256, 7)
        else:
            self.bits.code(0xC0 + symbol - 280, 8)
        return self

    def literals(self, data):
        for byte in data:
            self.symbol(byte)
        return self

    def match(self, length, distance):
        code = max(index for index, base in enumerate(LENGTH_BASE) if base <= length)
        if length == 258:
            code = 28
        self.symbol(257 + code)
        self.bits.put(length - LENGTH_BASE[code], LENGTH_EXTRA[code])
        code = max(index for index, base in enumerate(DIST_BASE) if base <= distance)
        self.bits.code(code, 5)
        self.bits.put(distance - DIST_BASE[code], DIST_EXTRA[code])
        return self

    def end(self):
        self.symbol(256)
        return self

    def bytes(self):
        return self.bits.bytes()


def stored_block(data, final=True):
    return bytes((int(final),)) + len(data).to_bytes(2, "little") + (len(data) ^ 0xFFFF).to_bytes(2, "little") + data


def stored_after(bits, data, final=True):
    # the stored header continues the bit stream of the block before it and LEN starts on the next byte
    bits.put(int(final), 1).put(0, 2)
    return bits.bytes() + len(data).to_bytes(2, "little") + (len(data) ^ 0xFFFF).to_bytes(2, "little") + data


def expand(operations):
    # reference bytes of a literal and match list, written independently of zlib as a cross-check
    out = bytearray()
    for operation in operations:
        if operation[0] == "literal":
            out += operation[1]
        else:
            _, length, distance = operation
            for _ in range(length):
                out.append(out[-distance])
    return bytes(out)


def fixed_stream(operations, final=True):
    block = FixedBlock(final)
    for operation in operations:
        if operation[0] == "literal":
            block.literals(operation[1])
        else:
            block.match(operation[1], operation[2])
    return block.end().bytes()


def bad_type_after_stored(data):
    # a good stored block, then a block of type 3 whose header is the first byte after it
    return stored_block(data, final=False) + bytes((0x07,)), len(data) + 5


# fuzzing

def flip(rng, body, count):
    body = bytearray(body)
    for _ in range(count):
        position = rng.randrange(len(body) * 8)
        body[position // 8] ^= 1 << (position % 8)
    return bytes(body)


def dynamic_block(literal_lengths, distance_lengths, symbols, final=True, bits=None):
    # every code length is sent with a 4-bit code for 0 to 15, which is a complete code-length code
    bits = bits or BitWriter()
    literals = max(literal_lengths) + 1 if literal_lengths else 257
    literals = max(literals, 257)
    distances = max(distance_lengths) + 1 if distance_lengths else 1
    bits.put(int(final), 1).put(2, 2).put(literals - 257, 5).put(distances - 1, 5).put(19 - 4, 4)
    cl_lengths = {symbol: 4 for symbol in range(16)}
    for symbol in CL_ORDER:
        bits.put(cl_lengths.get(symbol, 0), 3)
    cl_codes = canonical(cl_lengths)
    for count, lengths in ((literals, literal_lengths), (distances, distance_lengths)):
        for symbol in range(count):
            length = lengths.get(symbol, 0)
            bits.code(cl_codes[length], 4)
    literal_codes = canonical(literal_lengths)
    distance_codes = canonical(distance_lengths) if distance_lengths else {}
    for item in symbols:
        if item[0] == "literal":
            for byte in item[1]:
                bits.code(literal_codes[byte], literal_lengths[byte])
        else:
            _, length, distance = item
            code = 28 if length == 258 else max(i for i, base in enumerate(LENGTH_BASE) if base <= length)
            bits.code(literal_codes[257 + code], literal_lengths[257 + code])
            bits.put(length - LENGTH_BASE[code], LENGTH_EXTRA[code])
            code = max(i for i, base in enumerate(DIST_BASE) if base <= distance)
            bits.code(distance_codes[code], distance_lengths[code])
            bits.put(distance - DIST_BASE[code], DIST_EXTRA[code])
    bits.code(literal_codes[256], literal_lengths[256])
    return bits


def first_block_code_lengths(body):
    # longest literal/length and distance code of the first block when it is dynamic, for coverage only
    value = int.from_bytes(body, "little")
    position = 0

    def take(width):
        nonlocal position
        field = (value >> position) & ((1 << width) - 1)
        position += width
        return field

    if len(body) < 3 or (value >> 1) & 3 != 2:
        return None
    take(3)
    literals, distances, cl_count = take(5) + 257, take(5) + 1, take(4) + 4
    cl_lengths = {CL_ORDER[index]: take(3) for index in range(cl_count)}
    cl_lengths = {symbol: length for symbol, length in cl_lengths.items() if length}
    if not cl_lengths:
        return None
    decode = {(length, code): symbol for symbol, code in canonical(cl_lengths).items()
              for length in (cl_lengths[symbol],)}
    lengths = []
    while len(lengths) < literals + distances and position < len(body) * 8:
        code = length = 0
        while (length, code) not in decode and length < 8:
            code = code << 1 | take(1)
            length += 1
        symbol = decode.get((length, code))
        if symbol is None:
            return None
        if symbol < 16:
            lengths.append(symbol)
        elif symbol == 16:
            lengths += [lengths[-1] if lengths else 0] * (3 + take(2))
        elif symbol == 17:
            lengths += [0] * (3 + take(3))
        else:
            lengths += [0] * (11 + take(7))
    return max(lengths[:literals], default=0), max(lengths[literals:], default=0)


def skewed_data(rng, size):
    # Fibonacci symbol counts give deep Huffman trees, which zlib often has to clamp at 15 bits
    symbols = rng.sample(range(256), 22)
    counts = [1, 1]
    while len(counts) < len(symbols):
        counts.append(counts[-1] + counts[-2])
    data = [symbol for symbol, count in zip(symbols, counts) for _ in range(count)]
    rng.shuffle(data)
    return bytes(data[:size]) if size <= len(data) else bytes(data) + skewed_data(rng, size - len(data))


SOURCES["skewed"] = skewed_data
