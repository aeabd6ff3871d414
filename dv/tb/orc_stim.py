import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "inf"))

from inf_stim import column
from orcmodel import chunks, deflate, rlev2

RUN_MAX = 512
# column kinds of the inflate unit's stimulus; counters and small signed values can go negative
COLUMN_KINDS = ("time", "time", "category", "id")
SIGNED_KINDS = ("counter", "signed")


def bounds(width, signed):
    if signed:
        return -(1 << (width - 1)), (1 << (width - 1)) - 1
    return 0, (1 << width) - 1


def random_value(rng, width, signed, bits=None):
    low, high = bounds(width, signed)
    if bits is None:
        bits = rng.choice((1, 3, 7, 8, 12, 16, 20, 31, 32, 40, 56, 63, 64))
    bits = min(bits, width)
    value = rng.getrandbits(bits)
    if signed:
        value -= 1 << (bits - 1) if bits > 0 else 0
    return max(low, min(high, value))


def direct_stream(rng, count, width, signed=False, bits=None):
    encoder = rlev2.Encoder(signed)
    low, high = bounds(width, signed)
    for start in range(0, count, RUN_MAX):
        size = min(RUN_MAX, count - start)
        if bits is None:
            values = [rng.randint(low, high) for _ in range(size)]
        else:
            values = [random_value(rng, width, signed, bits) for _ in range(size)]
        encoder.direct(values)
    return bytes(encoder.data), list(encoder.values)


def delta_stream(rng, count, width, signed=False):
    encoder = rlev2.Encoder(signed)
    low, high = bounds(width, signed)
    for start in range(0, count, RUN_MAX):
        size = min(RUN_MAX, count - start)
        step_bits = rng.randint(1, max(1, width - 12))
        values = [rng.randint(low // 2, high // 2)]
        rising = rng.random() < 0.5
        for _ in range(size - 1):
            step = rng.getrandbits(step_bits)
            nxt = values[-1] + step if rising else values[-1] - step
            values.append(max(low, min(high, nxt)))
        encoder.delta(values)
    return bytes(encoder.data), list(encoder.values)


def repeat_stream(rng, runs, width, signed=False, counts=(3, 10)):
    encoder = rlev2.Encoder(signed)
    for _ in range(runs):
        encoder.short_repeat(random_value(rng, width, signed), rng.randint(*counts))
    return bytes(encoder.data), list(encoder.values)


def shaped_values(rng, count, width, signed):
    # runs of repeats, steps and noise, so that the writer's cutter picks every run type
    low, high = bounds(width, signed)
    values = []
    while len(values) < count:
        shape = rng.randrange(5)
        length = rng.choice((1, 2, 3, 5, 10, 11, 40, 200, 600))
        if shape == 0:
            values += [random_value(rng, width, signed)] * length
        elif shape == 1:
            start = random_value(rng, width, signed)
            step = rng.choice((-3, -1, 1, 2, 1000))
            values += [max(low, min(high, start + step * i)) for i in range(length)]
        elif shape == 2:
            bits = rng.randint(1, width)
            values += [random_value(rng, width, signed, bits) for _ in range(length)]
        elif shape == 3:
            base = random_value(rng, width, signed, width // 2)
            values += [max(low, min(high, base + rng.getrandbits(max(1, width // 4)))) for _ in range(length)]
        else:
            values += [random_value(rng, width, signed, 4) for _ in range(length)]
    return values[:count]


class UnpatchedEncoder(rlev2.Encoder):
    # for a decoder without patched base the writer's patched-base runs go out as direct
    def _patched_base(self, values, *unused):
        return self.direct(values)


def auto_stream(rng, count, width, signed=False, patched=True):
    encoder = rlev2.Encoder(signed) if patched else UnpatchedEncoder(signed)
    if count:
        encoder.auto(shaped_values(rng, count, width, signed))
    return bytes(encoder.data), list(encoder.values)


def mixed_stream(rng, count, width, signed=False):
    encoder = rlev2.Encoder(signed)
    low, high = bounds(width, signed)
    while len(encoder.values) < count:
        left = count - len(encoder.values)
        kind = rng.randrange(3)
        if kind == 0 and left >= 3:
            encoder.short_repeat(random_value(rng, width, signed), rng.randint(3, min(10, left)))
        elif kind == 1:
            size = rng.randint(1, min(RUN_MAX, left))
            encoder.direct([random_value(rng, width, signed) for _ in range(size)])
        else:
            size = rng.randint(1, min(RUN_MAX, left))
            start = random_value(rng, width, signed)
            if rng.random() < 0.3:
                step = rng.randint(-5, 5)
                values = [start + step * i for i in range(size)]
            else:
                values = [start]
                for _ in range(size - 1):
                    values.append(values[-1] + rng.randint(-(1 << (width // 2)), 1 << (width // 2)))
            encoder.delta([max(low, min(high, value)) for value in values])
    return bytes(encoder.data), list(encoder.values)


def stored_chunks(rng, data, largest=4096, empty_chance=0.05):
    sizes = []
    left = len(data)
    while left > 0:
        if rng.random() < empty_chance:
            sizes.append(0)
            continue
        size = min(left, rng.choice((1, 2, 3, 7, 64, 100, rng.randint(1, largest))))
        sizes.append(size)
        left -= size
    return chunks.frame_stored(data, sizes), sizes


def stored_split(data, cuts):
    sizes = []
    previous = 0
    for cut in sorted(set(cuts)) + [len(data)]:
        sizes.append(cut - previous)
        previous = cut
    return chunks.frame_stored(data, sizes)



def column_stream(rng, size, signed=False):
    # table columns cut into runs as the orc writer cuts them, until the stream holds size bytes
    kinds = COLUMN_KINDS + SIGNED_KINDS if signed else COLUMN_KINDS
    encoder = rlev2.Encoder(signed)
    while len(encoder.data) < size:
        wanted = max(40, min(3000, (size - len(encoder.data)) // 2))
        _, values = column(rng, rng.choice(kinds), rng.randrange(wanted // 2, wanted + 1))
        encoder.auto(values)
    return bytes(encoder.data), list(encoder.values)


# Deflate blocks built token by token, for matches that zlib's own compressor never makes
# (distances past 32,506, a stored block between Huffman blocks)
LENGTH_BASE = (3, 4, 5, 6, 7, 8, 9, 10, 11, 13, 15, 17, 19, 23, 27, 31, 35, 43, 51, 59, 67, 83, 99, 115, 131, 163,
               195, 227, 258)
LENGTH_EXTRA = (0,) * 8 + (1,) * 4 + (2,) * 4 + (3,) * 4 + (4,) * 4 + (5,) * 4 + (0,)
DISTANCE_BASE = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385, 513, 769, 1025, 1537, 2049,
                 3073, 4097, 6145, 8193, 12289, 16385, 24577)
DISTANCE_EXTRA = (0, 0, 0, 0, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 12, 12, 13, 13)


class BitWriter:
    def __init__(self):
        self.out = bytearray()
        self.acc = 0
        self.bits = 0

    def put(self, value, count):
        # least significant bit first
        self.acc |= value << self.bits
        self.bits += count
        while self.bits >= 8:
            self.out.append(self.acc & 0xFF)
            self.acc >>= 8
            self.bits -= 8

    def code(self, value, count):
        # Huffman codes go most significant bit first
        for shift in range(count - 1, -1, -1):
            self.put(value >> shift & 1, 1)

    def align(self):
        if self.bits:
            self.put(0, 8 - self.bits)

    def data(self):
        self.align()
        return bytes(self.out)


def _fixed_symbol(writer, symbol):
    if symbol < 144:
        writer.code(0x30 + symbol, 8)
    elif symbol < 256:
        writer.code(0x190 + symbol - 144, 9)
    elif symbol < 280:
        writer.code(symbol - 256, 7)
    else:
        writer.code(0xC0 + symbol - 280, 8)


def _find(bases, value):
    code = max(index for index, base in enumerate(bases) if base <= value)
    return code, value - bases[code]


def fixed_deflate(blocks):
    # blocks of ("fixed", tokens), ("stored", bytes) or ("dynamic", (tokens, literal lengths, distance
    # lengths)); a token is a byte value or (length, distance)
    writer = BitWriter()
    for number, (kind, body) in enumerate(blocks):
        final = 1 if number == len(blocks) - 1 else 0
        if kind == "dynamic":
            _dynamic_block(writer, *body, final=final)
            continue
        if kind == "stored":
            writer.put(final, 1)
            writer.put(0, 2)
            writer.align()
            writer.put(len(body), 16)
            writer.put(len(body) ^ 0xFFFF, 16)
            for byte in body:
                writer.put(byte, 8)
            continue
        writer.put(final, 1)
        writer.put(1, 2)
        for token in body:
            if isinstance(token, int):
                _fixed_symbol(writer, token)
                continue
            length, distance = token
            code, extra = _find(LENGTH_BASE, length)
            if length == 258:
                code, extra = 28, 0
            _fixed_symbol(writer, 257 + code)
            writer.put(extra, LENGTH_EXTRA[code])
            code, extra = _find(DISTANCE_BASE, distance)
            writer.code(code, 5)
            writer.put(extra, DISTANCE_EXTRA[code])
        _fixed_symbol(writer, 256)
    return writer.data()


CODE_LENGTH_ORDER = (16, 17, 18, 0, 8, 7, 9, 6, 10, 5, 11, 4, 12, 3, 13, 2, 14, 1, 15)


def canonical_codes(lengths):
    # symbol to (code, length)
    return {symbol: (code, length) for (length, code), symbol in deflate.huffman(lengths).items()}


def balanced_lengths(count):
    # a complete prefix code of count symbols, every length within one of the others
    bits = max(1, (count - 1).bit_length())
    return [bits - 1] * ((1 << bits) - count) + [bits] * (2 * count - (1 << bits))


def length_runs(sizes):
    # code-length symbols with repeats, run over the literal and distance lengths as one sequence
    out = []
    position = 0
    while position < len(sizes):
        size = sizes[position]
        same = 1
        while position + same < len(sizes) and sizes[position + same] == size:
            same += 1
        if size == 0 and same >= 11:
            take = min(same, 138)
            out.append((18, 7, take - 11))
        elif size == 0 and same >= 3:
            take = min(same, 10)
            out.append((17, 3, take - 3))
        elif size and same >= 4:
            take = 1 + min(same - 1, 6)
            out += [(size, 0, 0), (16, 2, take - 4)]
        else:
            take = 1
            out.append((size, 0, 0))
        position += take
    return out


def dynamic_deflate(tokens, literal_lengths, distance_lengths, code_length_lengths=None):
    # one final block; without code-length lengths the lengths go out with repeat codes under a balanced
    # code-length code, otherwise every length is sent as a plain code-length symbol
    writer = BitWriter()
    _dynamic_block(writer, tokens, literal_lengths, distance_lengths, code_length_lengths)
    return writer.data()


def _dynamic_block(writer, tokens, literal_lengths, distance_lengths, code_length_lengths=None, final=1):
    sizes = list(literal_lengths) + list(distance_lengths)
    if code_length_lengths is None:
        header = length_runs(sizes)
        used = sorted({symbol for symbol, _, _ in header})
        code_length_lengths = [0] * 19
        for symbol, size in zip(used, balanced_lengths(len(used))):
            code_length_lengths[symbol] = size
    else:
        header = [(size, 0, 0) for size in sizes]
    writer.put(final, 1)
    writer.put(2, 2)
    writer.put(len(literal_lengths) - 257, 5)
    writer.put(len(distance_lengths) - 1, 5)
    writer.put(19 - 4, 4)
    for symbol in CODE_LENGTH_ORDER:
        writer.put(code_length_lengths[symbol], 3)
    header_codes = canonical_codes(code_length_lengths)
    for symbol, bits, extra in header:
        writer.code(*header_codes[symbol])
        writer.put(extra, bits)
    literal_codes = canonical_codes(literal_lengths)
    distance_codes = canonical_codes(distance_lengths)
    for token in list(tokens) + [256]:
        if isinstance(token, int):
            writer.code(*literal_codes[token])
            continue
        length, distance = token
        code, extra = (28, 0) if length == 258 else _find(LENGTH_BASE, length)
        writer.code(*literal_codes[257 + code])
        writer.put(extra, LENGTH_EXTRA[code])
        code, extra = _find(DISTANCE_BASE, distance)
        writer.code(*distance_codes[code])
        writer.put(extra, DISTANCE_EXTRA[code])
