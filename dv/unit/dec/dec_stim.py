from dataclasses import dataclass, field

from orcmodel import chunks
from orcmodel.desc import CHUNK_LIMIT_MAX, Codec, Descriptor, Status
from orcmodel.model import run_job
from orcmodel.rlev2 import (FILLER_GAP, MASK64, WIDTHS, Encoder, RunType, closest_width, decode,
                            packed_bytes, patched_base_run, to_signed, unpack_bits, unzigzag)
from rle_runs import patch_entries

LANES = 16
NARROW_ENTRY_MAX = 40
WIDTH_BITS = (8, 16, 32, 64)

SHORT_REPEAT = 0
DIRECT = 1
PATCHED = 2
DELTA = 3


@dataclass
class Command:
    kind: int = 0
    length: int = 0
    first: int = 0
    delta: int = 0
    fixed: bool = False
    eoj: bool = False
    soff: int = 0
    doff: int = 0
    buffer: dict = None
    steps: list = None
    half: int = None
    taken: bool = False
    groups_read: int = 0

    @property
    def uses_half(self):
        return self.buffer is not None


@dataclass
class Job:
    slot: int
    width: int
    signed: bool
    count: int
    commands: list
    words: list
    error: tuple = None
    fault_row: int = None
    label: str = ""
    kill_after: tuple = None
    kill_cycle: int = None
    state: str = "waiting"
    next_row: int = 0
    sent: int = 0
    tokens: int = 0
    error_seen: tuple = None
    first_cycle: int = None
    accepts: list = field(default_factory=list)
    list_cycle: int = None


def read_varint(data, position):
    result = 0
    shift = 0
    while True:
        byte = data[position]
        result |= (byte & 0x7F) << shift
        position += 1
        shift += 7
        if not byte & 0x80:
            return result, position


def list_steps(entries, patch_width, width, entry_width):
    """Patch list steps as the parser writes them, lane by lane, fillers left out."""
    per_step = LANES if entry_width <= NARROW_ENTRY_MAX else LANES // 2
    steps = []
    index = 0
    ordinal = 0
    mask = (1 << patch_width) - 1
    for start in range(0, max(len(entries), 1), per_step):
        lanes = {}
        for lane, entry in enumerate(entries[start:start + per_step]):
            gap = entry >> patch_width
            patch = entry & mask
            index += gap
            if gap == FILLER_GAP and not patch:
                continue
            lanes[lane] = (ordinal, index, (patch << width) & MASK64)
            ordinal += 1
        steps.append(lanes)
    return steps


def run_command(data, run, signed):
    """The run command, buffer and patch list that the parser sends for one well-formed run."""
    position = run.offset
    head = data[position]
    if run.kind == RunType.SHORT_REPEAT:
        size = (head >> 3 & 7) + 1
        word = int.from_bytes(data[position + 1:position + 1 + size], "big")
        count = (head & 7) + 3
        return Command(SHORT_REPEAT, count, first=unzigzag(word) & MASK64 if signed else word)

    header = data[position] << 8 | data[position + 1]
    code = header >> 9 & 31
    count = (header & 0x1FF) + 1

    if run.kind == RunType.DIRECT:
        width = WIDTHS[code]
        fields = unpack_bits(data[position + 2:position + 2 + packed_bytes(count, width)], count, width)
        values = [unzigzag(word) & MASK64 if signed else word for word in fields]
        return Command(DIRECT, count, buffer=dict(enumerate(values)))

    if run.kind == RunType.DELTA:
        base, cursor = read_varint(data, position + 2)
        raw, cursor = read_varint(data, cursor)
        base = unzigzag(base) & MASK64 if signed else base
        slope = unzigzag(raw)
        command = Command(DELTA, count, first=base, delta=slope & MASK64)
        if code == 0 or count <= 2:
            command.fixed = True
            return command
        width = WIDTHS[code]
        packed = unpack_bits(data[cursor:cursor + packed_bytes(count - 2, width)], count - 2, width)
        command.buffer = {index + 2: (step if slope >= 0 else -step) & MASK64
                          for index, step in enumerate(packed)}
        return command

    # patched base
    width = WIDTHS[code]
    base_bytes = (data[position + 2] >> 5) + 1
    patch_width = WIDTHS[data[position + 2] & 31]
    gap_width = (data[position + 3] >> 5) + 1
    entry_count = data[position + 3] & 31
    cursor = position + 4
    raw = int.from_bytes(data[cursor:cursor + base_bytes], "big")
    sign = 1 << (8 * base_bytes - 1)
    base = -(raw & ~sign) if raw & sign else raw
    cursor += base_bytes
    length = packed_bytes(count, width)
    diffs = unpack_bits(data[cursor:cursor + length], count, width)
    cursor += length
    entry_width = closest_width(min(patch_width + gap_width, 64))
    entries = unpack_bits(data[cursor:cursor + packed_bytes(entry_count, entry_width)], entry_count,
                          entry_width)
    return Command(PATCHED, count, first=base & MASK64, buffer=dict(enumerate(diffs)),
                   steps=list_steps(entries, patch_width, width, entry_width))


def chunk_plan(rng, length, style):
    if style == "single" or length == 0:
        return [length] if length else []
    sizes = []
    left = length
    while left:
        size = min(left, rng.randint(1, 5) if style == "tiny" else rng.randint(1, 400))
        sizes.append(size)
        left -= size
    return sizes


def width_code(bits):
    return WIDTH_BITS.index(bits)


def fits(word, bits, signed):
    if bits == 64:
        return True
    if signed:
        return -(1 << (bits - 1)) <= to_signed(word) < 1 << (bits - 1)
    return word < 1 << bits


def make_job(rng, slot, bits, signed, data, count=None, style="zlib", label=""):
    """A job from RLEv2 bytes, its commands as the parser sends them and the model's outcome."""
    data = bytes(data)
    decoded = decode(data, signed)
    assert decoded.ok, f"{label}: the stimulus is not a well-formed stream"
    count = len(decoded.words) if count is None else count

    # stored chunks, so that the stream offset of a run is its chunk's header offset
    sizes = chunk_plan(rng, len(data), style)
    stream = chunks.frame_stored(data, sizes)
    headers = []
    offset = 0
    soff = 0
    for size in sizes:
        headers.append((offset, soff))
        offset += size
        soff += 3 + size

    def stream_offset(position):
        found = 0
        for start, header in headers:
            if start <= position:
                found = header
        return found

    commands = []
    for run in decoded.runs:
        command = run_command(data, run, signed)
        command.soff = stream_offset(run.offset)
        command.doff = run.offset
        commands.append(command)
    commands.append(Command(eoj=True, soff=len(stream), doff=len(data)))

    # expected outcome
    desc = Descriptor(codec=Codec.ZLIB, width=width_code(bits), signed=signed, stream_len=len(stream),
                      chunk_limit=CHUNK_LIMIT_MAX, count=count, out_cap=min(8 * count + 64, 0xFFFF_FFC0),
                      out_addr=0x1000_0000)
    expected = run_job(desc, lambda address, length: stream[address:address + length], inf_enable=True,
                       flt_enable=True, filter_built=True, pb_built=True)
    record = expected.record
    job = Job(slot, bits, signed, count, commands, decoded.words, label=label)
    if record.status != Status.DONE:
        job.error = (record.code, record.stream_offset, record.decoded_offset)
        # values from the faulting one on never reach the output
        job.fault_row = len(decoded.words)
        for index, word in enumerate(decoded.words):
            if index == count or not fits(word, bits, signed):
                job.fault_row = index
                break
    return job


def value_range(bits, signed):
    if signed:
        return -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return 0, (1 << bits) - 1


# runs whose values fit the job's output width

def span(bits, signed, field_bits):
    """Values that fit both the output width and a packed field of field_bits."""
    bits = min(bits, field_bits)
    return value_range(bits, signed)


def pick_values(rng, low, high, count):
    return [edge_value_in(rng, low, high) for _ in range(count)]


def edge_value_in(rng, low, high):
    pick = rng.random()
    if pick < 0.1:
        return low
    if pick < 0.2:
        return high
    if pick < 0.25 and low <= 0 <= high:
        return 0
    return rng.randint(low, high)


def direct_run(rng, bits, signed, code, count):
    low, high = span(bits, signed, WIDTHS[code])
    return Encoder(signed).direct(pick_values(rng, low, high, count), WIDTHS[code])


def short_repeat_run(rng, bits, signed, size, count):
    low, high = span(bits, signed, 8 * size)
    return Encoder(signed).short_repeat(edge_value_in(rng, low, high), count, size)


def delta_run(rng, bits, signed, code, count, down=None):
    """A monotone delta run packed at WIDTHS[code], or a fixed-delta run for code 0."""
    low, high = value_range(bits, signed)
    down = rng.random() < 0.5 if down is None else down
    limit = 0 if code == 0 else (1 << WIDTHS[code]) - 1
    start = edge_value_in(rng, low, high)
    room = (start - low) if down else (high - start)
    if count > 1 and room < count - 1:
        start = high if down else low
        room = high - low
    if code == 0:
        most = room // (count - 1) if count > 1 else room
        step = rng.choice([0, min(1, most), most, rng.randint(0, most)])
        steps = [step] * (count - 1)
    else:
        most = min(limit, room // (count - 1)) if count > 1 else 0
        steps = [rng.choice([0, most, rng.randint(0, most)]) for _ in range(count - 1)]
        if most == 0 and count > 1:
            for index in rng.sample(range(count - 1), min(room, count - 1)):
                steps[index] = 1
        # a falling run needs a falling delta base to pack its steps as magnitudes
        moving = [index for index, step in enumerate(steps) if step]
        if down and moving and steps[0] == 0:
            steps[0], steps[moving[0]] = steps[moving[0]], 0
    values = [start]
    for step in steps:
        values.append(values[-1] - step if down else values[-1] + step)
    return Encoder(signed).delta(values, WIDTHS[code] if code else 0)


def patched_run(rng, bits, signed, code, count, outliers=None):
    """A patched-base run at data width WIDTHS[code], with outliers where the output width leaves room."""
    width = WIDTHS[code]
    low, high = value_range(bits, signed)
    if signed and bits == 64:
        low += 1
    total = high - low
    top = min(total.bit_length(), width + 40)
    for _ in range(20):
        base = rng.randint(low, high - min(total, (1 << top) - 1))
        values = [base + rng.getrandbits(min(width, top)) for _ in range(count)]
        values[rng.randrange(count)] = base
        if top > width:
            number = rng.randint(1, 8) if outliers is None else outliers
            for _ in range(number):
                values[rng.randrange(count)] = base + rng.randint(1 << width, (1 << top) - 1)
        try:
            return Encoder(signed).patched_base(values, width)
        except ValueError:
            continue
    raise AssertionError(f"no patched run at width {width} for {bits}-bit output")


def random_run(rng, bits, signed):
    pick = rng.random()
    count = rng.choice([1, 2, 3, 15, 16, 17, 33, rng.randint(1, 100), rng.randint(1, 512), 512])
    if pick < 0.3:
        return short_repeat_run(rng, bits, signed, rng.randint(1, 8), rng.randint(3, 10))
    if pick < 0.55:
        return direct_run(rng, bits, signed, rng.randrange(32), count)
    if pick < 0.8:
        return delta_run(rng, bits, signed, rng.choice([0, rng.randint(1, 31)]), count)
    return patched_run(rng, bits, signed, rng.randrange(28), max(count, 4))


# patched-base runs with the patches placed by hand

def placed_patched_run(rng, width, base, count, patch_width, gap_width, indices, base_bytes=None,
                       patch=None):
    diffs = [rng.getrandbits(width) for _ in range(count)]
    patches = [(index, rng.getrandbits(patch_width) if patch is None else patch) for index in sorted(indices)]
    entries = patch_entries(patches, patch_width, gap_width)
    return patched_base_run(width, base, diffs, patch_width, gap_width, entries, base_bytes=base_bytes)
