import enum
from dataclasses import dataclass, field

ADDR_LIMIT = 1 << 40
CHUNK_LIMIT_MAX = 0x7F_FFFF
RING_SLOTS = 16
JOB_SLOTS = 4
ENGINES = 8


class Err(enum.IntEnum):
    NONE = 0x00
    DESC_CODEC = 0x01
    DESC_CHUNK_LIMIT = 0x02
    DESC_MODE = 0x03
    DESC_OPERATOR = 0x04
    DESC_WINDOW = 0x05
    CHUNK_OVER_LIMIT = 0x10
    CHUNK_PAST_END = 0x11
    CHUNK_NO_INFLATE = 0x12
    INF_BLOCK_TYPE = 0x20
    INF_STORED_LEN = 0x21
    INF_SYMBOL_COUNT = 0x22
    INF_CLEN_CODE = 0x23
    INF_LITLEN_CODE = 0x24
    INF_DIST_CODE = 0x25
    INF_REPEAT_FIRST = 0x26
    INF_REPEAT_PAST = 0x27
    INF_NO_EOB = 0x28
    INF_LITLEN_SYMBOL = 0x29
    INF_DIST_SYMBOL = 0x2A
    INF_DIST_FAR = 0x2B
    INF_OVER_LIMIT = 0x2C
    INF_TRUNCATED = 0x2D
    INF_TRAILING = 0x2E
    STG_ECC = 0x30
    HDR_TRUNCATED = 0x40
    HDR_VARINT = 0x41
    HDR_PB_WIDTH = 0x42
    HDR_PB_INDEX = 0x43
    HDR_PB_FILLER = 0x44
    HDR_PB_UNBUILT = 0x45
    DEC_WIDTH = 0x50
    DEC_COUNT_OVER = 0x51
    DEC_COUNT_SHORT = 0x52
    OUT_OVERFLOW = 0x60
    BUS_READ = 0x61
    BUS_WRITE = 0x62


INF_CODES = frozenset(code for code in Err if 0x20 <= code <= 0x2E)


class Status(enum.IntEnum):
    DONE = 0
    ERROR = 1
    ABORTED = 2


class Codec(enum.IntEnum):
    NONE = 0
    ZLIB = 1


class Width(enum.IntEnum):
    W8 = 0
    W16 = 1
    W32 = 2
    W64 = 3

    @property
    def bits(self):
        return 8 << self


class Mode(enum.IntEnum):
    NONE = 0
    PRED = 1
    BITMAP = 2
    PRED_BITMAP = 3


class Op(enum.IntEnum):
    LT = 0
    LE = 1
    GT = 2
    GE = 3
    EQ = 4
    NE = 5


class WriteId(enum.IntEnum):
    OUTPUT = 0
    BITMAP = 1
    RECORD = 2


class ReadId(enum.IntEnum):
    STREAM = 0
    ENGINE0 = 1
    BITMAP = 9


class Reg(enum.IntEnum):
    ID = 0x000
    VERSION = 0x004
    CAP = 0x008
    CTRL = 0x00C
    STATUS = 0x010
    RING_TAIL = 0x014
    RING_HEAD = 0x018
    RING_DONE = 0x01C
    ABORT = 0x020
    IRQ_STATUS = 0x024
    IRQ_ENABLE = 0x028
    GLOBAL_ERR = 0x02C
    ECC_COUNT = 0x030
    ABORT_INFO = 0x034
    RING = 0x400


class Irq(enum.IntFlag):
    RECORD = 1 << 0
    JOB_ERROR = 1 << 1
    ABORT_IGNORED = 1 << 2
    GLOBAL_ERR = 1 << 3
    IDLE = 1 << 4
    ECC = 1 << 5


ID_VALUE = 0x4857_4F52
VERSION_VALUE = 0x0001_0000
RING_LIMIT = 0x7FF

CAP_INF = 1 << 0
CAP_FLT = 1 << 1
CAP_SLOTS_LSB = 8
CAP_ENGINES_LSB = 12
CAP_RING_LSB = 16

CTRL_ENABLE = 1 << 0
STATUS_IDLE = 1 << 0
STATUS_ABORTING = 1 << 1
STATUS_BUSY_LSB = 4
ABORT_INDEX_MASK = 0xF
ABORT_ALL = 1 << 31
GERR_VALID = 1 << 0
GERR_INDEX_LSB = 4
AINFO_VALID = 1 << 0
AINFO_INDEX_LSB = 4


def cap_value(inf_enable, flt_enable):
    engines = ENGINES if inf_enable else 0
    return ((1 if inf_enable else 0) | (CAP_FLT if flt_enable else 0) | JOB_SLOTS << CAP_SLOTS_LSB
            | engines << CAP_ENGINES_LSB | RING_SLOTS << CAP_RING_LSB)


def ring_word(slot, word):
    return Reg.RING + 64 * slot + 4 * word


def words_of(data):
    if isinstance(data, (bytes, bytearray, memoryview)):
        data = bytes(data)
        if len(data) != 64:
            raise ValueError(f"expected 64 bytes, got {len(data)}")
        return [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(16)]
    words = list(data)
    if len(words) != 16:
        raise ValueError(f"expected 16 words, got {len(words)}")
    return words


def bytes_of(words):
    return b"".join((word & 0xFFFF_FFFF).to_bytes(4, "little") for word in words)


# bits of each descriptor word that the block ignores
DESC_IGNORED = (
    0,
    0xF888_C000,
    0, 0, 0, 0,
    0x3F, 0x3F, 0x3F, 0x3F,
    0,
    0xFFFF_FFFF,
    0, 0, 0, 0,
)


@dataclass
class Descriptor:
    stream_addr: int = 0
    codec: int = Codec.NONE
    width: int = Width.W64
    signed: bool = False
    bmo_enable: bool = False
    mode: int = Mode.NONE
    op_a: int = Op.LT
    op_b: int = Op.LT
    stream_len: int = 0
    chunk_limit: int = 0
    count: int = 0
    out_cap: int = 0
    out_addr: int = 0
    bmi_addr: int = 0
    bmo_addr: int = 0
    record_addr: int = 0
    bound_a: int = 0
    bound_b: int = 0

    @property
    def width_bits(self):
        return 8 << self.width

    @property
    def bmi_read(self):
        return self.mode in (Mode.BITMAP, Mode.PRED_BITMAP)

    @property
    def bmo_written(self):
        return self.mode == Mode.PRED_BITMAP or (self.mode == Mode.PRED and bool(self.bmo_enable))

    @property
    def bitmap_len(self):
        return (self.count + 7) // 8

    def pack(self, noise=0):
        # noise lands on ignored bits only
        # field ranges
        fields = (("codec", 2), ("width", 2), ("mode", 3), ("op_a", 3), ("op_b", 3))
        for name, bits in fields:
            value = getattr(self, name)
            if not 0 <= value < 1 << bits:
                raise ValueError(f"{name} {value} does not fit {bits} bits")
        for name in ("stream_addr", "out_addr", "bmi_addr", "bmo_addr", "record_addr"):
            if not 0 <= getattr(self, name) < ADDR_LIMIT:
                raise ValueError(f"{name} {getattr(self, name):#x} is not a 40-bit address")
        for name in ("stream_len", "chunk_limit", "count", "out_cap"):
            if not 0 <= getattr(self, name) < 1 << 32:
                raise ValueError(f"{name} {getattr(self, name)} does not fit 32 bits")

        # words
        control = ((self.stream_addr >> 32) | self.codec << 8 | self.width << 10 | int(bool(self.signed)) << 12
                   | int(bool(self.bmo_enable)) << 13 | self.mode << 16 | self.op_a << 20 | self.op_b << 24)
        high = ((self.out_addr >> 32) | (self.bmi_addr >> 32) << 8 | (self.bmo_addr >> 32) << 16
                | (self.record_addr >> 32) << 24)
        bound_a = self.bound_a & (1 << 64) - 1
        bound_b = self.bound_b & (1 << 64) - 1
        words = [
            self.stream_addr & 0xFFFF_FFFF,
            control,
            self.stream_len,
            self.chunk_limit,
            self.count,
            self.out_cap,
            self.out_addr & 0xFFFF_FFC0,
            self.bmi_addr & 0xFFFF_FFC0,
            self.bmo_addr & 0xFFFF_FFC0,
            self.record_addr & 0xFFFF_FFC0,
            high,
            0,
            bound_a & 0xFFFF_FFFF,
            bound_a >> 32,
            bound_b & 0xFFFF_FFFF,
            bound_b >> 32,
        ]
        for index, mask in enumerate(DESC_IGNORED):
            words[index] |= (noise >> 32 * index) & mask
        return bytes_of(words)

    def words(self, noise=0):
        return words_of(self.pack(noise))

    @classmethod
    def unpack(cls, data):
        words = words_of(data)
        control = words[1]
        high = words[10]
        return cls(
            stream_addr=words[0] | (control & 0xFF) << 32,
            codec=control >> 8 & 3,
            width=control >> 10 & 3,
            signed=bool(control >> 12 & 1),
            bmo_enable=bool(control >> 13 & 1),
            mode=control >> 16 & 7,
            op_a=control >> 20 & 7,
            op_b=control >> 24 & 7,
            stream_len=words[2],
            chunk_limit=words[3],
            count=words[4],
            out_cap=words[5],
            out_addr=(words[6] & ~0x3F) | (high & 0xFF) << 32,
            bmi_addr=(words[7] & ~0x3F) | (high >> 8 & 0xFF) << 32,
            bmo_addr=(words[8] & ~0x3F) | (high >> 16 & 0xFF) << 32,
            record_addr=(words[9] & ~0x3F) | (high >> 24 & 0xFF) << 32,
            bound_a=words[12] | words[13] << 32,
            bound_b=words[14] | words[15] << 32,
        )


@dataclass
class Record:
    status: int = Status.DONE
    code: int = 0
    stream_offset: int = 0
    decoded_offset: int = 0
    values: int = 0
    rows: int = 0
    out_bytes: int = 0
    bmo_bytes: int = 0
    ecc_fixed: int = 0
    ring_index: int = 0
    valid: bool = True
    extra_bits: int = field(default=0, compare=False)

    def pack(self, ring_index=None):
        index = self.ring_index if ring_index is None else ring_index
        words = [0] * 16
        words[0] = (index & 0xF) | (self.status & 3) << 8 | (self.code & 0xFF) << 16 | int(bool(self.valid)) << 31
        words[1] = self.stream_offset & 0xFFFF_FFFF
        words[2] = self.decoded_offset & 0xFFFF_FFFF
        words[3] = self.decoded_offset >> 32 & 0xFF
        words[4] = self.values
        words[5] = self.rows
        words[6] = self.out_bytes
        words[7] = self.bmo_bytes
        words[8] = self.ecc_fixed
        return bytes_of(words)

    @classmethod
    def unpack(cls, data):
        words = words_of(data)
        extra = (words[0] & ~0x80FF_030F) | (words[3] & ~0xFF) << 32
        for index in range(9, 16):
            extra |= words[index] << 32 * index
        return cls(
            status=words[0] >> 8 & 3,
            code=words[0] >> 16 & 0xFF,
            stream_offset=words[1],
            decoded_offset=words[2] | (words[3] & 0xFF) << 32,
            values=words[4],
            rows=words[5],
            out_bytes=words[6],
            bmo_bytes=words[7],
            ecc_fixed=words[8],
            ring_index=words[0] & 0xF,
            valid=bool(words[0] >> 31 & 1),
            extra_bits=extra,
        )

    @property
    def code_name(self):
        try:
            return Err(self.code).name
        except ValueError:
            return f"{self.code:#04x}"

    def __str__(self):
        status = Status(self.status).name.lower() if self.status in tuple(Status) else str(self.status)
        text = f"{status}"
        if self.status == Status.ERROR:
            text += f" {self.code_name} stream {self.stream_offset} decoded {self.decoded_offset}"
        return (f"{text} values {self.values} rows {self.rows} out {self.out_bytes} bitmap {self.bmo_bytes}")


@dataclass(frozen=True)
class Fault:
    # codes holds every code accepted for the same fault, and rule says how the offset was found
    code: int
    offset: int
    codes: frozenset = None
    end: int = None
    rule: str = ""

    def __post_init__(self):
        if self.codes is None:
            object.__setattr__(self, "codes", frozenset((self.code,)))

    def __iter__(self):
        return iter((self.code, self.offset))

    @property
    def name(self):
        return Err(self.code).name
