from bisect import bisect_right
from dataclasses import dataclass, field

from . import chunks as chunking
from .desc import (ADDR_LIMIT, CHUNK_LIMIT_MAX, Codec, Err, Mode, Op, ReadId, Record, Status, WriteId,
                   words_of)
from .rlev2 import MASK64, decode, to_signed

# reporting units in pipeline order, upstream first
CHK, INF, STG, HDR, DEC, FLT, OUT = range(7)
UNIT_NAMES = ("hw_chk", "hw_inf", "hw_stg", "hw_hdr", "hw_dec", "hw_flt", "hw_job")

_LAST = float("inf")


@dataclass
class Outcome:
    record: Record
    codes: frozenset = None
    unit: str = ""
    rule: str = ""

    def __post_init__(self):
        if self.codes is None:
            self.codes = frozenset((self.record.code,))

    def matches(self, seen):
        seen = _as_record(seen)
        want = self.record
        return (seen.valid and not seen.extra_bits and seen.status == want.status
                and seen.code in self.codes and seen.stream_offset == want.stream_offset
                and seen.decoded_offset == want.decoded_offset
                and (seen.values, seen.rows, seen.out_bytes, seen.bmo_bytes)
                == (want.values, want.rows, want.out_bytes, want.bmo_bytes))

    def __str__(self):
        text = str(self.record)
        if len(self.codes) > 1:
            text += " codes " + "/".join(Err(code).name for code in sorted(self.codes))
        text += f" ({self.unit})" if self.unit else ""
        return text + (f" [{self.rule}]" if self.rule else "")


def aborted():
    return Outcome(Record(Status.ABORTED), unit="abort")


def bus_error(code):
    return Outcome(Record(Status.ERROR, code), unit="hw_job")


def _as_record(seen):
    if isinstance(seen, Record):
        return seen
    return Record.unpack(words_of(seen))


@dataclass
class Expected:
    outcomes: list
    output: bytes = b""
    bitmap: bytes = None
    windows: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    decoded: bytes = b""
    rejected: bool = False
    bitmap_rows: int = 0
    count: int = 0

    @property
    def record(self):
        return self.outcomes[0].record

    @property
    def records(self):
        return [outcome.record for outcome in self.outcomes]

    @property
    def status(self):
        return self.record.status

    @property
    def code(self):
        return self.record.code

    @property
    def stream_offset(self):
        return self.record.stream_offset

    @property
    def decoded_offset(self):
        return self.record.decoded_offset

    @property
    def values(self):
        return self.record.values

    @property
    def rows(self):
        return self.record.rows

    @property
    def out_bytes(self):
        return self.record.out_bytes

    @property
    def bmo_bytes(self):
        return self.record.bmo_bytes

    def bitmap_mask(self, offset):
        # bits of bitmap byte offset that the result decides: rows it reached and the padding past the count
        mask = 0
        for bit in range(8):
            row = 8 * offset + bit
            if row < self.bitmap_rows or row >= self.count:
                mask |= 1 << bit
        return mask

    def bitmap_byte(self, offset):
        return self.bitmap[offset] if self.bitmap is not None and offset < len(self.bitmap) else 0

    def window(self, write_id):
        for ident, address, length in self.windows:
            if ident == write_id:
                return address, length
        return None

    def match(self, seen):
        for outcome in self.outcomes:
            if outcome.matches(seen):
                return outcome
        return None

    def matches(self, seen):
        return self.match(seen) is not None

    def explain(self, seen):
        lines = [f"seen     {_as_record(seen)}"]
        lines += [f"accepted {outcome}" for outcome in self.outcomes]
        return "\n".join(lines)


def check_descriptor(desc, filter_available):
    if desc.codec not in (Codec.NONE, Codec.ZLIB):
        return Err.DESC_CODEC
    if desc.codec == Codec.ZLIB and not 0 < desc.chunk_limit <= CHUNK_LIMIT_MAX:
        return Err.DESC_CHUNK_LIMIT
    if desc.mode > Mode.PRED_BITMAP or (desc.mode != Mode.NONE and not filter_available):
        return Err.DESC_MODE
    if desc.mode in (Mode.PRED, Mode.PRED_BITMAP) and max(desc.op_a, desc.op_b) > Op.NE:
        return Err.DESC_OPERATOR
    windows = [(desc.stream_addr, desc.stream_len), (desc.out_addr & ~0x3F, desc.out_cap)]
    if desc.bmi_read:
        windows.append((desc.bmi_addr & ~0x3F, desc.bitmap_len))
    if desc.bmo_written:
        windows.append((desc.bmo_addr & ~0x3F, desc.bitmap_len))
    if any(address + length > ADDR_LIMIT for address, length in windows):
        return Err.DESC_WINDOW
    return Err.NONE


def _compare(op, value, bound):
    if op == Op.LT:
        return value < bound
    if op == Op.LE:
        return value <= bound
    if op == Op.GT:
        return value > bound
    if op == Op.GE:
        return value >= bound
    if op == Op.EQ:
        return value == bound
    return value != bound


def _selector(desc, bitmap_in):
    view = to_signed if desc.signed else (lambda word: word & MASK64)
    bound_a = view(desc.bound_a)
    bound_b = view(desc.bound_b)

    def predicate(word):
        value = view(word)
        return _compare(desc.op_a, value, bound_a) and _compare(desc.op_b, value, bound_b)

    def marked(row):
        return bool(bitmap_in[row >> 3] >> (row & 7) & 1)

    if desc.mode == Mode.PRED:
        return lambda row, word: predicate(word)
    if desc.mode == Mode.BITMAP:
        return lambda row, word: marked(row)
    if desc.mode == Mode.PRED_BITMAP:
        return lambda row, word: marked(row) and predicate(word)
    return lambda row, word: True


def _fits(signed, bits):
    if bits == 64:
        return lambda word: True
    if signed:
        low = -(1 << (bits - 1))
        high = (1 << (bits - 1)) - 1
        return lambda word: low <= to_signed(word) <= high
    return lambda word: word < 1 << bits


def _bitmap(flags):
    out = bytearray((len(flags) + 7) // 8)
    for row, flag in enumerate(flags):
        if flag:
            out[row >> 3] |= 1 << (row & 7)
    return bytes(out)


@dataclass
class _Candidate:
    where: tuple
    unit: int
    outcome: Outcome


class _Stream:
    def __init__(self, desc, stream, inf_enable):
        self.codec = desc.codec
        self.stream_length = len(stream)
        self.chunk_fault = None
        self.inflate_faults = []
        if desc.codec == Codec.NONE:
            self.data = stream
            self.complete = True
            self.total = len(stream)
            self.starts = []
            return

        walked = chunking.walk(stream, desc.chunk_limit, inf_enable)
        self.chunk_fault = walked.fault
        self.total = walked.decoded_length
        self.inflate_faults = [(chunk.decoded_start + chunk.decoded_length, chunk.fault)
                               for chunk in walked.chunks if chunk.fault]
        pieces = []
        self.starts = []
        self.complete = walked.fault is None
        for chunk in walked.chunks:
            if chunk.data:
                self.starts.append((chunk.decoded_start, chunk.header_offset))
            pieces.append(chunk.data)
            if chunk.fault:
                # staging never gets past a chunk whose engine failed
                self.complete = False
                break
        self.data = b"".join(pieces)
        self.keys = [start for start, _ in self.starts]

    def stream_offset(self, decoded_offset):
        if self.codec == Codec.NONE:
            return decoded_offset
        return self.starts[bisect_right(self.keys, decoded_offset) - 1][1]


def _error(code, stream_offset=0, decoded_offset=0, **extra):
    return Outcome(Record(Status.ERROR, code, stream_offset, decoded_offset), **extra)


def run_job(desc, read_mem, *, inf_enable, flt_enable, filter_built=False, pb_built=False):
    # filter_built and pb_built tell whether this release carries the filter and the patched-base decoder
    bits = desc.width_bits
    value_bytes = bits // 8
    record_window = (WriteId.RECORD, desc.record_addr & ~0x3F, 64)

    # descriptor check
    code = check_descriptor(desc, bool(flt_enable) and filter_built)
    if code:
        return Expected([_error(code, unit="hw_job")], windows=[record_window], rejected=True)

    # windows and reads
    windows = [(WriteId.OUTPUT, desc.out_addr & ~0x3F, desc.out_cap)]
    if desc.bmo_written:
        windows.append((WriteId.BITMAP, desc.bmo_addr & ~0x3F, desc.bitmap_len))
    windows.append(record_window)
    reads = [(ReadId.STREAM, desc.stream_addr, desc.stream_len)]
    stream = bytes(read_mem(desc.stream_addr, desc.stream_len)) if desc.stream_len else b""

    # decode
    decoded = _Stream(desc, stream, inf_enable)
    result = decode(decoded.data, desc.signed, final=decoded.complete, pb_built=pb_built)

    # only the bitmap-in bytes of rows that were decoded are read, so a window of a count near 2^32
    # costs no more than its stream
    bitmap_in = b""
    if desc.bmi_read:
        reads.append((ReadId.BITMAP, desc.bmi_addr & ~0x3F, desc.bitmap_len))
        needed = (min(desc.count, len(result.words)) + 7) // 8
        if needed:
            bitmap_in = bytes(read_mem(desc.bmi_addr & ~0x3F, needed))
    run_firsts = [run.first for run in result.runs]

    def run_of(index):
        return result.runs[bisect_right(run_firsts, index) - 1]

    candidates = []

    def at_run(code, run, where, unit, **extra):
        candidates.append(_Candidate(where, unit, _error(code, decoded.stream_offset(run.offset), run.offset,
                                                         unit=UNIT_NAMES[unit], **extra)))

    # framing and inflate
    if decoded.chunk_fault:
        fault = decoded.chunk_fault
        candidates.append(_Candidate((decoded.total, _LAST), CHK, _error(fault.code, fault.offset, unit="hw_chk")))
    for end, fault in decoded.inflate_faults:
        candidates.append(_Candidate((end, _LAST), INF, _error(fault.code, fault.offset, codes=fault.codes,
                                                               unit="hw_inf", rule=fault.rule)))

    # run headers
    if result.error:
        fault = result.error
        candidates.append(_Candidate((fault.end, -1), HDR, _error(
            fault.code, decoded.stream_offset(fault.offset), fault.offset, codes=fault.codes, unit="hw_hdr")))

    # values
    fits = _fits(desc.signed, bits)
    good = 0
    for index, word in enumerate(result.words):
        if index == desc.count:
            run = run_of(index)
            at_run(Err.DEC_COUNT_OVER, run, (run.end, index), DEC)
            break
        if not fits(word):
            run = run_of(index)
            at_run(Err.DEC_WIDTH, run, (run.end, index), DEC)
            break
        good += 1

    # selection and capacity
    select = _selector(desc, bitmap_in)
    flags = [select(row, result.words[row]) for row in range(good)]
    chosen = [row for row in range(good) if flags[row]]
    room = desc.out_cap // value_bytes
    if len(chosen) > room:
        row = chosen[room]
        candidates.append(_Candidate((run_of(row).end, row), OUT, _error(Err.OUT_OVERFLOW, unit="hw_job")))

    # end of job
    finished = decoded.complete and result.error is None and good == len(result.words)
    if finished and good < desc.count:
        candidates.append(_Candidate((_LAST, _LAST), DEC, _error(
            Err.DEC_COUNT_SHORT, decoded.stream_length, len(decoded.data), unit="hw_dec")))

    # results
    mask = (1 << bits) - 1
    output = b"".join((result.words[row] & mask).to_bytes(value_bytes, "little") for row in chosen)
    if not candidates:
        bitmap = _bitmap(flags) if desc.bmo_written else None
        done = Record(Status.DONE, values=desc.count, rows=len(chosen), out_bytes=len(output),
                      bmo_bytes=len(bitmap) if bitmap is not None else 0)
        return Expected([Outcome(done)], output, bitmap, windows, reads, decoded.data,
                        bitmap_rows=desc.count, count=desc.count)

    # accepted outcomes
    candidates.sort(key=lambda candidate: (candidate.where, candidate.unit))
    first = candidates[0]
    outcomes = [first.outcome]
    units = {first.unit}
    for candidate in candidates[1:]:
        # a unit upstream of the first fault may report a later fault of its own first, and an
        # engine whose chunk adds no bytes ahead of a chunk-header fault may report first
        engine_first = candidate.unit == INF and (first.unit >= INF or candidate.where == first.where)
        if engine_first or candidate.unit < first.unit and candidate.unit not in units:
            outcomes.append(candidate.outcome)
            units.add(candidate.unit)
    # an ended job's bitmap holds the rows that reached the filter, and the partial last byte keeps
    # the bits of later rows undecided
    bitmap = _bitmap(flags) if desc.bmo_written else None
    return Expected(outcomes, output[:desc.out_cap], bitmap, windows, reads, decoded.data,
                    bitmap_rows=good, count=desc.count)
