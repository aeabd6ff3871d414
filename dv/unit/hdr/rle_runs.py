"""RLEv2 run encoder for the hw_hdr testbench.

Each run carries its bytes and the command and run-buffer contents that hw_hdr must
produce for it.
"""

import os
import sys
from dataclasses import dataclass, field

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from orcmodel import rlev2  # noqa: E402

MASK = (1 << 64) - 1
WIDTHS = [c + 1 for c in range(24)] + [26, 28, 30, 32, 40, 48, 56, 64]

SHORT_REPEAT = 0
DIRECT = 1
PATCHED = 2
DELTA = 3

HDR_TRUNCATED = 0x40
HDR_VARINT = 0x41
HDR_PB_WIDTH = 0x42
HDR_PB_INDEX = 0x43
HDR_PB_FILLER = 0x44
FILLER_GAP = 255


def zigzag(value):
    value = to_signed(value & MASK)
    return ((value << 1) ^ (value >> 63)) & MASK


def unzigzag(value):
    return ((value >> 1) ^ -(value & 1)) & MASK


def to_signed(value):
    return value - (1 << 64) if value >> 63 else value


def varint(value):
    out = []
    while True:
        low = value & 0x7F
        value >>= 7
        if value:
            out.append(low | 0x80)
        else:
            out.append(low)
            return out


def pack_fields(fields, width):
    acc = 0
    bits = 0
    for value in fields:
        acc = (acc << width) | value
        bits += width
    pad = (-bits) % 8
    acc <<= pad
    return list(acc.to_bytes((bits + pad) // 8, "big")) if bits else []


@dataclass
class Run:
    kind: int
    data: list
    length: int = 0
    first: int = 0
    delta: int = 0
    fixed: int = 0
    buffer: dict = field(default_factory=dict)
    patches: dict = field(default_factory=dict)

    @property
    def buffered(self):
        return bool(self.buffer) or (self.kind in (DIRECT, PATCHED))

    def command(self):
        return (self.kind, self.length, self.first, self.delta, self.fixed)


def random_field(rng, width):
    pick = rng.random()
    if pick < 0.1:
        return 0
    if pick < 0.2:
        return (1 << width) - 1
    if pick < 0.3:
        return 1 << (width - 1)
    return rng.getrandbits(width)


def short_repeat(rng, signed, size=None, count=None):
    size = size or rng.randint(1, 8)
    count = count or rng.randint(3, 10)
    raw = random_field(rng, 8 * size)
    value = unzigzag(raw) if signed else raw
    data = [((size - 1) << 3) | (count - 3)] + list(raw.to_bytes(size, "big"))
    return Run(SHORT_REPEAT, data, length=count, first=value)


def direct(rng, signed, code=None, count=None):
    code = rng.randrange(32) if code is None else code
    count = count or rng.choice([rng.randint(1, 40), rng.randint(1, 512), 512])
    width = WIDTHS[code]
    fields = [random_field(rng, width) for _ in range(count)]
    head = 0x4000 | (code << 9) | (count - 1)
    data = [head >> 8, head & 0xFF] + pack_fields(fields, width)
    values = [unzigzag(f) if signed else f for f in fields]
    return Run(DIRECT, data, length=count, buffer=dict(enumerate(values)))


def delta(rng, signed, code=None, count=None, base=None, slope=None, long_varint=None):
    code = rng.choice([0, rng.randrange(32)]) if code is None else code
    count = count or rng.choice([1, 2, 3, rng.randint(1, 40), rng.randint(1, 512), 512])
    if base is None:
        base = rng.choice([0, 1, MASK, rng.getrandbits(64), rng.getrandbits(16)])
    if slope is None:
        slope = rng.choice([0, 1, -1, rng.randint(-1000, 1000), to_signed(rng.getrandbits(64))])
    width = WIDTHS[code] if code else 0
    packed = count - 2 if (code and count > 2) else 0
    magnitudes = [random_field(rng, width) for _ in range(packed)]
    head = 0xC000 | (code << 9) | (count - 1)
    base_bytes = varint(zigzag(base) if signed else base & MASK)
    slope_bytes = varint(zigzag(slope))
    data = [head >> 8, head & 0xFF] + base_bytes + slope_bytes + pack_fields(magnitudes, width)
    buffer = {}
    for i, m in enumerate(magnitudes):
        buffer[i + 2] = (m if slope >= 0 else -m) & MASK
    run = Run(DELTA, data, length=count, first=base & MASK, delta=slope & MASK,
              fixed=int(not packed), buffer=buffer)
    return run


def bad_varint_run(which):
    """A delta run whose base or delta-base varint runs to eleven bytes."""
    long = [0x80] * 10 + [0x01]
    head = [0xC0 | (3 << 1), 9]
    if which == "base":
        return head + long + [0x02] + [0] * 8
    return head + [0x05] + long + [0] * 8



def patch_entries(patches, patch_width, gap_width):
    """Gap and patch entries for sorted (index, patch) pairs, fillers where a gap is too wide."""
    entries = []
    previous = 0
    for index, patch in patches:
        gap = index - previous
        while gap > FILLER_GAP:
            entries.append(FILLER_GAP << patch_width)
            gap -= FILLER_GAP
        assert gap < 1 << gap_width, f"gap {gap} does not fit {gap_width} bits"
        entries.append(gap << patch_width | patch)
        previous = index
    return entries


def patched_bytes(width, base, diffs, patch_width, gap_width, entries, base_bytes=None):
    return list(rlev2.patched_base_run(width, base, diffs, patch_width, gap_width, entries,
                                       base_bytes=base_bytes))


def patched_from_bytes(data):
    """Command, buffer and patch table that hw_hdr must produce for a well-formed run.

    The final values of the reference decoder are checked against base + (patch | difference).
    """
    data = list(data)
    width = WIDTHS[data[0] >> 1 & 31]
    count = ((data[0] & 1) << 8 | data[1]) + 1
    base_bytes = (data[2] >> 5) + 1
    patch_width = WIDTHS[data[2] & 31]
    entry_count = data[3] & 31
    raw = int.from_bytes(bytes(data[4:4 + base_bytes]), "big")
    sign = 1 << (8 * base_bytes - 1)
    base = -(raw & ~sign) if raw & sign else raw
    cursor = 4 + base_bytes
    length = rlev2.packed_bytes(count, width)
    diffs = rlev2.unpack_bits(bytes(data[cursor:cursor + length]), count, width)
    cursor += length
    entry_width = rlev2.closest_width(min(patch_width + (data[3] >> 5) + 1, 64))
    entries = rlev2.unpack_bits(bytes(data[cursor:]), entry_count, entry_width)
    patches = {}
    index = 0
    for entry in entries:
        index += entry >> patch_width
        patch = entry & ((1 << patch_width) - 1)
        if entry >> patch_width == FILLER_GAP and not patch:
            continue
        patches[index] = (patch << width) & MASK
    words = rlev2.decode(bytes(data), False).words
    assert len(words) == count
    for i, diff in enumerate(diffs):
        assert words[i] == (base + (patches.get(i, 0) | diff)) & MASK
    return Run(PATCHED, data, length=count, first=base & MASK, buffer=dict(enumerate(diffs)),
               patches=patches)


def patched(rng, signed, count=None, width=None, patch_width=None, gap_width=None, density=0.05,
            high=None):
    """A patched-base run from the project encoder, outliers at about the given density."""
    count = count or rng.choice([rng.randint(5, 40), rng.randint(20, 512), 512])
    width = width or rng.choice([rng.randint(1, 24), 26, 28, 30, 32])
    high = high or rng.randint(1, min(32, 64 - width - 8))
    base = rng.randint(-(1 << 40), 1 << 40) if signed else rng.randint(0, 1 << 40)
    values = [base + rng.getrandbits(width) for _ in range(count)]
    values[rng.randrange(count)] = base
    for _ in range(max(1, int(count * density))):
        values[rng.randrange(count)] = base + (rng.getrandbits(width + high) | 1 << (width + high - 1))
    data = rlev2.Encoder(signed).patched_base(values, width, patch_width, gap_width)
    return patched_from_bytes(data)


def random_run(rng, signed):
    pick = rng.random()
    if pick < 0.35:
        return short_repeat(rng, signed)
    if pick < 0.6:
        return direct(rng, signed)
    if pick < 0.8:
        return patched(rng, signed)
    return delta(rng, signed)
