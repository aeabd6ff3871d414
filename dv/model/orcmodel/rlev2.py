import enum
from bisect import bisect_right
from dataclasses import dataclass

from .desc import Err, Fault

MASK64 = (1 << 64) - 1
SIGN64 = 1 << 63
RUN_MAX = 512
SHORT_REPEAT_MIN = 3
SHORT_REPEAT_MAX = 10
PATCH_LIST_MAX = 31
FILLER_GAP = 255

WIDTHS = tuple(range(1, 25)) + (26, 28, 30, 32, 40, 48, 56, 64)
ALIGNED_WIDTHS = (1, 2, 4, 8, 16, 24, 32, 40, 48, 56, 64)
_CODES = {width: code for code, width in enumerate(WIDTHS)}


class RunType(enum.IntEnum):
    SHORT_REPEAT = 0
    DIRECT = 1
    PATCHED_BASE = 2
    DELTA = 3


@dataclass
class Run:
    offset: int
    end: int
    kind: RunType
    count: int
    first: int
    width: int = 0


def width_of(code):
    return WIDTHS[code]


def code_of(width):
    try:
        return _CODES[width]
    except KeyError:
        raise ValueError(f"{width} bits is not a legal packed width") from None


def closest_width(bits):
    for width in WIDTHS:
        if width >= bits:
            return width
    raise ValueError(f"{bits} bits is wider than 64")


def aligned_width(bits):
    for width in ALIGNED_WIDTHS:
        if width >= bits:
            return width
    raise ValueError(f"{bits} bits is wider than 64")


def to_signed(word):
    word &= MASK64
    return word - (1 << 64) if word & SIGN64 else word


def zigzag(value):
    value = to_signed(value)
    return ((value << 1) ^ (value >> 63)) & MASK64


def unzigzag(word):
    return (word >> 1) ^ -(word & 1)


def varint(word):
    word &= MASK64
    out = bytearray()
    while word > 0x7F:
        out.append(0x80 | word & 0x7F)
        word >>= 7
    out.append(word)
    return bytes(out)


def pack_bits(values, width):
    if not values:
        return b""
    limit = 1 << width
    acc = 0
    for value in values:
        if not 0 <= value < limit:
            raise ValueError(f"{value:#x} does not fit {width} bits")
        acc = acc << width | value
    bits = len(values) * width
    pad = -bits % 8
    return (acc << pad).to_bytes((bits + pad) // 8, "big")


def unpack_bits(data, count, width):
    if count == 0:
        return []
    acc = int.from_bytes(data, "big") >> (len(data) * 8 - count * width)
    mask = (1 << width) - 1
    return [acc >> width * (count - 1 - index) & mask for index in range(count)]


def packed_bytes(count, width):
    return (count * width + 7) // 8


def percentile_bits(words, fraction):
    # same histogram and float rounding as the orc writer
    histogram = [0] * 32
    for word in words:
        histogram[code_of(closest_width(word.bit_length()))] += 1
    remaining = int(len(words) * (1.0 - fraction))
    for code in range(31, -1, -1):
        remaining -= histogram[code]
        if remaining < 0:
            return WIDTHS[code]
    return 0


def patched_base_run(width, base, data, patch_width, gap_width, entries, *, base_bytes=None, count=None,
                     entry_width=None):
    count = len(data) if count is None else count
    magnitude = abs(base)
    if base_bytes is None:
        base_bytes = max(1, (magnitude.bit_length() + 8) // 8)
    if magnitude >= 1 << (8 * base_bytes - 1):
        raise ValueError(f"base {base} does not fit {base_bytes} bytes in sign-magnitude")
    raw = magnitude | (1 << (8 * base_bytes - 1) if base < 0 else 0)
    if entry_width is None:
        entry_width = closest_width(min(gap_width + patch_width, 64))
    header = bytes((
        0x80 | code_of(width) << 1 | (count - 1) >> 8,
        (count - 1) & 0xFF,
        (base_bytes - 1) << 5 | code_of(patch_width),
        (gap_width - 1) << 5 | len(entries),
    ))
    return header + raw.to_bytes(base_bytes, "big") + pack_bits(data, width) + pack_bits(entries, entry_width)


class Encoder:
    def __init__(self, signed):
        self.signed = bool(signed)
        self.values = []
        self.runs = []
        self.data = bytearray()

    def _words(self, values):
        low, high = (-SIGN64, SIGN64 - 1) if self.signed else (0, MASK64)
        words = []
        for value in values:
            if not isinstance(value, int) or not low <= value <= high:
                kind = "signed" if self.signed else "unsigned"
                raise ValueError(f"{value!r} is not a {kind} 64-bit value")
            words.append(value & MASK64)
        return words

    def _check_count(self, values, low=1, high=RUN_MAX):
        if not low <= len(values) <= high:
            raise ValueError(f"a run holds {low} to {high} values, not {len(values)}")

    def _emit(self, kind, values, run, width=0):
        start = len(self.data)
        self.data += run
        self.runs.append(Run(start, len(self.data), RunType(kind), len(values), len(self.values), width))
        self.values.extend(values)
        return bytes(run)

    def short_repeat(self, value, count, size=None):
        if not SHORT_REPEAT_MIN <= count <= SHORT_REPEAT_MAX:
            raise ValueError(f"a short repeat holds 3 to 10 values, not {count}")
        word = self._words([value])[0]
        coded = zigzag(word) if self.signed else word
        need = max(1, (coded.bit_length() + 7) // 8)
        size = need if size is None else size
        if not need <= size <= 8:
            raise ValueError(f"value {value} needs {need} bytes, {size} asked")
        run = bytes(((size - 1) << 3 | (count - SHORT_REPEAT_MIN),)) + coded.to_bytes(size, "big")
        return self._emit(RunType.SHORT_REPEAT, [value] * count, run)

    def direct(self, values, width=None):
        values = list(values)
        self._check_count(values)
        words = self._words(values)
        coded = [zigzag(word) for word in words] if self.signed else words
        need = closest_width(max(word.bit_length() for word in coded))
        width = need if width is None else width
        if width < need:
            raise ValueError(f"direct values need {need} bits, {width} asked")
        header = (1 << 14 | code_of(width) << 9 | (len(values) - 1)).to_bytes(2, "big")
        return self._emit(RunType.DIRECT, values, header + pack_bits(coded, width), width)

    def delta(self, values, width=None):
        # width 0 forces fixed delta
        values = list(values)
        self._check_count(values)
        words = self._words(values)
        delta_base = to_signed(words[1] - words[0]) if len(words) > 1 else 0
        steps = [(words[index] - words[index - 1]) & MASK64 for index in range(2, len(words))]
        fixed = all(step == delta_base & MASK64 for step in steps)
        packed = steps if delta_base >= 0 else [-step & MASK64 for step in steps]
        need = max(2, closest_width(max((step.bit_length() for step in packed), default=0)))

        if width is None:
            width = 0 if fixed else need
        elif width == 0:
            if not fixed:
                raise ValueError("values do not form a fixed-delta run")
        elif width == 1 or width < need:
            raise ValueError(f"deltas need {need} bits, {width} asked")

        base = zigzag(words[0]) if self.signed else words[0]
        header = (3 << 14 | (code_of(width) if width else 0) << 9 | (len(values) - 1)).to_bytes(2, "big")
        body = varint(base) + varint(zigzag(delta_base))
        if width:
            body += pack_bits(packed, width)
        return self._emit(RunType.DELTA, values, header + body, width)

    def patched_base(self, values, width=None, patch_width=None, gap_width=None, base_bytes=None):
        # width None takes the writer's 95th-percentile width. Short runs where that leaves nothing
        # to patch get the narrowest width that needs at most ceil(5 %) patches instead.
        return self._patched_base(values, width, patch_width, gap_width, base_bytes, width is None)

    def _patched_base(self, values, width, patch_width, gap_width, base_bytes, adjust):
        values = list(values)
        self._check_count(values)
        words = self._words(values)

        # base and differences
        order = to_signed if self.signed else (lambda word: word)
        low = min(words, key=order)
        base = to_signed(low)
        if base == -SIGN64:
            raise ValueError("a base of -2^63 has no sign-magnitude form")
        diffs = [(word - low) & MASK64 for word in words]
        top = closest_width(max(diff.bit_length() for diff in diffs))

        # data width
        if width is None:
            width = percentile_bits(diffs, 0.95)
            if width >= top:
                allowed = -(-len(diffs) // 20)
                for candidate in WIDTHS:
                    if candidate >= top:
                        break
                    if sum(1 for diff in diffs if diff >> candidate) <= allowed:
                        width = candidate
                        break
        code_of(width)

        # patches
        patched = [index for index, diff in enumerate(diffs) if diff >> width]
        if patch_width is None:
            patch_width = closest_width(top - width) if patched else 1
            if patch_width == 64:
                if not adjust:
                    raise ValueError("patches would need 64 bits")
                # the writer keeps gap and patch inside one 64-bit entry this way
                width, patch_width = 8, 56
                patched = [index for index, diff in enumerate(diffs) if diff >> width]
        code_of(patch_width)
        mask = (1 << width) - 1
        patches = [diffs[index] >> width for index in patched]
        if any(patch >> patch_width for patch in patches):
            raise ValueError(f"a patch does not fit {patch_width} bits")

        # gaps and fillers
        gaps = [index - previous for index, previous in zip(patched, [0] + patched[:-1])]
        widest = max(gaps, default=0)
        if gap_width is None:
            gap_width = 1 if patched and widest == 0 else closest_width(widest.bit_length())
            gap_width = min(gap_width, 8)
        if not 1 <= gap_width <= 8:
            raise ValueError(f"gap width {gap_width} is outside 1 to 8")
        if patch_width + gap_width > 64:
            raise ValueError(f"patch width {patch_width} and gap width {gap_width} exceed 64 bits")

        entries = []
        for gap, patch in zip(gaps, patches):
            while gap > FILLER_GAP and gap_width == 8:
                entries.append(FILLER_GAP << patch_width)
                gap -= FILLER_GAP
            if gap >> gap_width:
                raise ValueError(f"gap {gap} does not fit {gap_width} bits")
            entries.append(gap << patch_width | patch)
        if len(entries) > PATCH_LIST_MAX:
            raise ValueError(f"{len(entries)} patch entries, at most 31 fit")

        # base bytes
        magnitude = abs(base)
        if base_bytes is None:
            base_bytes = (closest_width(magnitude.bit_length()) + 8) // 8
            if base_bytes > 8:
                base_bytes = (magnitude.bit_length() + 8) // 8
        run = patched_base_run(width, base, [diff & mask for diff in diffs], patch_width, gap_width, entries,
                               base_bytes=base_bytes)
        return self._emit(RunType.PATCHED_BASE, values, run, width)

    def auto(self, values, aligned=True):
        # runs are cut and typed as the orc writer does
        values = list(values)
        words = self._words(values)
        writer = _OrcWriter([to_signed(word) for word in words], self.signed, aligned)
        for index in range(len(words)):
            writer.write(index)
        writer.flush()

        out = bytearray()
        for kind, first, last, width in writer.runs:
            chunk = values[first:last]
            if kind == RunType.SHORT_REPEAT:
                out += self.short_repeat(chunk[0], len(chunk))
            elif kind == RunType.DIRECT:
                out += self.direct(chunk, width)
            elif kind == RunType.DELTA:
                out += self.delta(chunk, width)
            else:
                try:
                    out += self._patched_base(chunk, width, None, None, None, True)
                except ValueError:
                    # unsigned values above 2^63 order differently here than in the writer
                    out += self.direct(chunk)
        return bytes(out)


def _wrap(value):
    return to_signed(value)


class _OrcWriter:
    def __init__(self, longs, signed, aligned):
        self.longs = longs
        self.signed = signed
        self.aligned = aligned
        self.literals = []
        self.fixed = 0
        self.variable = 0
        self.prev_delta = 0
        self.runs = []

    def _value(self, position):
        return self.longs[self.literals[position]]

    def _start(self, index):
        self.literals.append(index)
        self.fixed = 1
        self.variable = 1

    def write(self, index):
        value = self.longs[index]
        literals = self.literals
        if not literals:
            self._start(index)
        elif len(literals) == 1:
            self.prev_delta = _wrap(value - self._value(0))
            literals.append(index)
            if value == self._value(0):
                self.fixed, self.variable = 2, 0
            else:
                self.fixed, self.variable = 0, 2
        elif self.prev_delta == 0 and _wrap(value - self._value(-1)) == 0:
            literals.append(index)
            if self.variable > 0:
                self.fixed = 2
            self.fixed += 1
            if self.fixed >= SHORT_REPEAT_MIN and self.variable > 0:
                tail = literals[-SHORT_REPEAT_MIN:]
                del literals[-SHORT_REPEAT_MIN:]
                self.variable -= SHORT_REPEAT_MIN - 1
                self._determine()
                literals.extend(tail)
            if self.fixed == RUN_MAX:
                self._determine()
        else:
            if self.fixed >= SHORT_REPEAT_MIN:
                if self.fixed <= SHORT_REPEAT_MAX:
                    self._emit(RunType.SHORT_REPEAT)
                else:
                    self._emit(RunType.DELTA, 0, fixed=True)
            if 0 < self.fixed < SHORT_REPEAT_MIN and value != self._value(-1):
                self.variable = self.fixed
                self.fixed = 0
            if not literals:
                self._start(index)
            else:
                self.prev_delta = _wrap(value - self._value(-1))
                literals.append(index)
                self.variable += 1
                if self.variable == RUN_MAX:
                    self._determine()

    def flush(self):
        if not self.literals:
            return
        if self.variable:
            self._determine()
        elif self.fixed:
            if self.fixed < SHORT_REPEAT_MIN:
                self.variable = self.fixed
                self.fixed = 0
                self._determine()
            elif self.fixed <= SHORT_REPEAT_MAX:
                self._emit(RunType.SHORT_REPEAT)
            else:
                self._emit(RunType.DELTA, 0, fixed=True)

    def _emit(self, kind, width=None, fixed=False):
        first = self.literals[0]
        self.runs.append((kind, first, first + len(self.literals), width))
        self.literals.clear()
        self.prev_delta = 0
        if kind == RunType.SHORT_REPEAT:
            self.fixed = 0
        elif kind == RunType.DELTA and fixed and self.fixed > SHORT_REPEAT_MIN:
            self.fixed = 0
        else:
            self.variable = 0

    def _fit(self, bits):
        return aligned_width(bits) if self.aligned else bits

    def _determine(self):
        longs = [self.longs[index] for index in self.literals]
        count = len(longs)
        coded = [zigzag(value) if self.signed else value & MASK64 for value in longs]
        widest = percentile_bits(coded, 1.0)
        if count <= SHORT_REPEAT_MIN:
            return self._emit(RunType.DIRECT, self._fit(widest))

        increasing = decreasing = fixed = True
        low = high = longs[0]
        initial = _wrap(longs[1] - longs[0])
        delta_max = 0
        for index in range(1, count):
            step = _wrap(longs[index] - longs[index - 1])
            low = min(low, longs[index])
            high = max(high, longs[index])
            increasing &= longs[index - 1] <= longs[index]
            decreasing &= longs[index - 1] >= longs[index]
            fixed &= step == initial
            if index > 1:
                delta_max = max(delta_max, abs(step))

        # delta checks
        if not -SIGN64 <= high - low < SIGN64:
            return self._emit(RunType.DIRECT, self._fit(widest))
        if low == high or fixed:
            return self._emit(RunType.DELTA, 0, fixed=True)
        if initial != 0 and (increasing or decreasing):
            bits = self._fit(closest_width(delta_max.bit_length()))
            return self._emit(RunType.DELTA, max(bits, 2))

        # patched-base check
        if widest - percentile_bits(coded, 0.9) > 1:
            reduced = [value - low for value in longs]
            if percentile_bits(reduced, 1.0) != percentile_bits(reduced, 0.95):
                return self._emit(RunType.PATCHED_BASE, percentile_bits(reduced, 0.95))
        return self._emit(RunType.DIRECT, self._fit(widest))


class _Truncated(Exception):
    def __init__(self, codes=None):
        super().__init__()
        self.codes = codes


class _Malformed(Exception):
    def __init__(self, code, end):
        super().__init__()
        self.code = code
        self.end = end


@dataclass
class DecodeResult:
    values: list
    words: list
    runs: list
    error: Fault = None
    consumed: int = 0

    @property
    def ok(self):
        return self.error is None

    @property
    def run_offsets(self):
        return [run.offset for run in self.runs]

    def run_of(self, index):
        position = bisect_right([run.first for run in self.runs], index) - 1
        return self.runs[position]


def _take(data, position, length):
    if position + length > len(data):
        raise _Truncated()
    return data[position:position + length]


def _read_varint(data, position):
    result = 0
    for shift in range(10):
        if position + shift >= len(data):
            raise _Truncated()
        byte = data[position + shift]
        result |= (byte & 0x7F) << 7 * shift
        if not byte & 0x80:
            return result & MASK64, position + shift + 1
    raise _Malformed(Err.HDR_VARINT, position + 10)


def _patch_index_fault(entries, patch_width, count, complete):
    index = 0
    previous = -1
    mask = (1 << patch_width) - 1
    for number, entry in enumerate(entries):
        gap = entry >> patch_width
        index += gap
        if gap == FILLER_GAP and not entry & mask:
            if complete and number == len(entries) - 1:
                return Err.HDR_PB_FILLER
            continue
        if index >= count or index <= previous:
            return Err.HDR_PB_INDEX
        previous = index
    return None


def _parse_short_repeat(data, position, first, signed):
    size = (first >> 3 & 7) + 1
    count = (first & 7) + SHORT_REPEAT_MIN
    word = int.from_bytes(_take(data, position + 1, size), "big")
    if signed:
        word = unzigzag(word) & MASK64
    return position + 1 + size, [word] * count, 0


def _parse_direct(data, position, signed):
    header = int.from_bytes(_take(data, position, 2), "big")
    width = WIDTHS[header >> 9 & 31]
    count = (header & 0x1FF) + 1
    length = packed_bytes(count, width)
    words = unpack_bits(_take(data, position + 2, length), count, width)
    if signed:
        words = [unzigzag(word) & MASK64 for word in words]
    return position + 2 + length, words, width


def _parse_patched_base(data, position, pb_built):
    if not pb_built:
        raise _Malformed(Err.HDR_PB_UNBUILT, position + 1)
    header = _take(data, position, 4)
    width = WIDTHS[header[0] >> 1 & 31]
    count = ((header[0] & 1) << 8 | header[1]) + 1
    base_bytes = (header[2] >> 5) + 1
    patch_width = WIDTHS[header[2] & 31]
    gap_width = (header[3] >> 5) + 1
    entry_count = header[3] & 31
    cursor = position + 4
    if patch_width + gap_width > 64:
        raise _Malformed(Err.HDR_PB_WIDTH, cursor)
    entry_width = closest_width(patch_width + gap_width)

    # base
    raw = int.from_bytes(_take(data, cursor, base_bytes), "big")
    cursor += base_bytes
    sign = 1 << (8 * base_bytes - 1)
    base = -(raw & ~sign) if raw & sign else raw

    # data
    length = packed_bytes(count, width)
    diffs = unpack_bits(_take(data, cursor, length), count, width)
    cursor += length

    # patch list
    length = packed_bytes(entry_count, entry_width)
    if cursor + length > len(data):
        # entries already in hand may show a bad index before the end of the data is seen
        whole = min(entry_count, (len(data) - cursor) * 8 // entry_width)
        seen = data[cursor:cursor + packed_bytes(whole, entry_width)]
        if _patch_index_fault(unpack_bits(seen, whole, entry_width), patch_width, count, False):
            raise _Truncated(frozenset((Err.HDR_TRUNCATED, Err.HDR_PB_INDEX)))
        raise _Truncated()
    entries = unpack_bits(data[cursor:cursor + length], entry_count, entry_width)
    cursor += length

    # patches
    fault = _patch_index_fault(entries, patch_width, count, True)
    if fault:
        raise _Malformed(fault, cursor)
    index = 0
    mask = (1 << patch_width) - 1
    for entry in entries:
        gap = entry >> patch_width
        patch = entry & mask
        index += gap
        if gap == FILLER_GAP and not patch:
            continue
        diffs[index] |= patch << width
    return cursor, [(base + diff) & MASK64 for diff in diffs], width


def _parse_delta(data, position, signed):
    header = int.from_bytes(_take(data, position, 2), "big")
    code = header >> 9 & 31
    width = WIDTHS[code] if code else 0
    count = (header & 0x1FF) + 1
    base, cursor = _read_varint(data, position + 2)
    if signed:
        base = unzigzag(base) & MASK64
    raw, cursor = _read_varint(data, cursor)
    delta_base = unzigzag(raw)

    words = [base]
    if count >= 2:
        words.append((base + delta_base) & MASK64)
    if count >= 3:
        if width:
            length = packed_bytes(count - 2, width)
            packed = unpack_bits(_take(data, cursor, length), count - 2, width)
            cursor += length
            steps = packed if delta_base >= 0 else [-step for step in packed]
        else:
            steps = [delta_base] * (count - 2)
        for step in steps:
            words.append((words[-1] + step) & MASK64)
    return cursor, words, width


def decode(data, signed, *, final=True, pb_built=True):
    # with final False the data is only a prefix, so a run cut off at its end is left out rather than reported
    data = bytes(data)
    position = 0
    words = []
    runs = []
    error = None
    while position < len(data):
        first = data[position]
        kind = RunType(first >> 6)
        try:
            if kind == RunType.SHORT_REPEAT:
                end, run_words, width = _parse_short_repeat(data, position, first, signed)
            elif kind == RunType.DIRECT:
                end, run_words, width = _parse_direct(data, position, signed)
            elif kind == RunType.PATCHED_BASE:
                end, run_words, width = _parse_patched_base(data, position, pb_built)
            else:
                end, run_words, width = _parse_delta(data, position, signed)
        except _Truncated as cut:
            if final:
                error = Fault(Err.HDR_TRUNCATED, position, codes=cut.codes, end=len(data))
            break
        except _Malformed as bad:
            error = Fault(bad.code, position, end=bad.end)
            break
        runs.append(Run(position, end, kind, len(run_words), len(words), width))
        words.extend(run_words)
        position = end

    values = [to_signed(word) for word in words] if signed else list(words)
    return DecodeResult(values, words, runs, error, position)
