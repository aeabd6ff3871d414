from orcmodel.desc import Descriptor, Err, Mode, Op, Status, Width, WriteId
from orcmodel.model import run_job
from orcmodel.rlev2 import Encoder

STREAM = 0x10_0000_0000
BITMAP_IN = 0x20_0000_0000
OUTPUT = 0x30_0000_0000
BITMAP_OUT = 0x40_0000_0000
RECORD = 0x50_0000_0000


def run(values, signed=False, width=Width.W16, bitmap_in=b"", noise=0, **fields):
    encoder = Encoder(signed)
    encoder.direct(values)
    stream = bytes(encoder.data)
    fields.setdefault("count", len(values))
    fields.setdefault("out_cap", fields["count"] * (8 << width) // 8)
    desc = Descriptor(stream_addr=STREAM, width=width, signed=signed, stream_len=len(stream), out_addr=OUTPUT,
                      bmi_addr=BITMAP_IN, bmo_addr=BITMAP_OUT, record_addr=RECORD, **fields)
    memory = {STREAM: stream, BITMAP_IN: bitmap_in}

    def read(address, length):
        data = memory[address]
        assert length <= len(data), f"read of {length} bytes at {address:#x} past the test data"
        return data[:length]
    return run_job(Descriptor.unpack(desc.pack(noise)), read, inf_enable=False, flt_enable=True,
                   filter_built=True)


def test_bitmap_in_padding_ignored():
    # rows 0, 2 and 9 marked, the seven padding bits of byte 1 set
    expected = run(list(range(10, 20)), mode=Mode.BITMAP, bitmap_in=bytes([0x05, 0xFE]))
    assert expected.status == Status.DONE
    assert expected.output == b"".join(value.to_bytes(2, "little") for value in (10, 12, 19))
    assert (expected.rows, expected.out_bytes, expected.bmo_bytes) == (3, 6, 0)


def test_bitmap_out_padding_zero():
    expected = run([1, 9, 1, 9, 9, 9, 9, 9, 1, 9, 9], mode=Mode.PRED_BITMAP, op_a=Op.GT, bound_a=1, op_b=Op.NE,
                   bound_b=0, bitmap_in=bytes([0xFF, 0xFF]))
    assert expected.bitmap == bytes([0xFA, 0x06]) and expected.bmo_bytes == 2
    assert expected.window(WriteId.BITMAP) == (BITMAP_OUT, 2)


def test_address_low_bits_ignored():
    noise = sum(0x3F << 32 * word for word in (6, 7, 8, 9))
    expected = run([5, 6, 7], mode=Mode.PRED, op_a=Op.GE, bound_a=6, op_b=Op.LE, bound_b=7, bmo_enable=True,
                   noise=noise)
    assert expected.window(WriteId.OUTPUT) == (OUTPUT, 6)
    assert expected.window(WriteId.BITMAP) == (BITMAP_OUT, 1)
    assert expected.output == bytes([6, 0, 7, 0]) and expected.bitmap == bytes([0x06])


def test_unselected_value_checked_for_width():
    # the bitmap and the predicate drop row 2, which does not fit 8 bits
    for mode in (Mode.PRED, Mode.BITMAP, Mode.PRED_BITMAP):
        expected = run([1, 2, 300, 4], width=Width.W8, mode=mode, op_a=Op.LT, bound_a=256, op_b=Op.NE, bound_b=7,
                       bitmap_in=bytes([0x0B]))
        assert expected.code == Err.DEC_WIDTH and expected.decoded_offset == 0


def test_signed_bounds_compare_signed():
    values = [-3, -1, 0, 2, 5]
    expected = run(values, signed=True, width=Width.W8, mode=Mode.PRED, op_a=Op.GT, bound_a=-2, op_b=Op.LT,
                   bound_b=5)
    assert expected.output == bytes([0xFF, 0x00, 0x02])
    unsigned = run([0, 1, 200, 255], width=Width.W8, mode=Mode.PRED, op_a=Op.GT, bound_a=-2, op_b=Op.GE,
                   bound_b=0)
    assert unsigned.rows == 0
