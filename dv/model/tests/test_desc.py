import random

import pytest

from orcmodel.desc import (Codec, Descriptor, Err, Mode, Op, Record, Reg, Status, Width, cap_value, ring_word,
                           words_of)


def test_descriptor_layout():
    desc = Descriptor(stream_addr=0xAB_1234_5678, codec=Codec.ZLIB, width=Width.W16, signed=True,
                      bmo_enable=True, mode=Mode.PRED_BITMAP, op_a=Op.GE, op_b=Op.NE, stream_len=1000,
                      chunk_limit=0x4000, count=77, out_cap=160, out_addr=0x12_0000_0040,
                      bmi_addr=0x34_0000_0080, bmo_addr=0x56_0000_00C0, record_addr=0x78_0000_0100,
                      bound_a=-5, bound_b=0x1122_3344_5566_7788)
    words = words_of(desc.pack())
    assert words[0] == 0x1234_5678
    assert words[1] == 0xAB | 1 << 8 | 1 << 10 | 1 << 12 | 1 << 13 | 3 << 16 | 3 << 20 | 5 << 24
    assert words[2:6] == [1000, 0x4000, 77, 160]
    assert words[6:10] == [0x40, 0x80, 0xC0, 0x100]
    assert words[10] == 0x7856_3412
    assert words[11] == 0
    assert words[12:14] == [0xFFFF_FFFB, 0xFFFF_FFFF]
    assert words[14:16] == [0x5566_7788, 0x1122_3344]
    back = Descriptor.unpack(desc.pack())
    assert back.bound_a == (1 << 64) - 5
    back.bound_a = desc.bound_a
    assert back == desc
    assert desc.width_bits == 16 and desc.bmi_read and desc.bmo_written and desc.bitmap_len == 10


def test_ignored_bits_do_not_change_fields():
    rng = random.Random(5)
    for _ in range(50):
        desc = Descriptor(stream_addr=rng.randrange(1 << 40), codec=rng.randrange(4), width=rng.randrange(4),
                          signed=bool(rng.randrange(2)), bmo_enable=bool(rng.randrange(2)), mode=rng.randrange(8),
                          op_a=rng.randrange(8), op_b=rng.randrange(8), stream_len=rng.randrange(1 << 32),
                          chunk_limit=rng.randrange(1 << 32), count=rng.randrange(1 << 32),
                          out_cap=rng.randrange(1 << 32), out_addr=rng.randrange(1 << 34) << 6,
                          bmi_addr=rng.randrange(1 << 34) << 6, bmo_addr=rng.randrange(1 << 34) << 6,
                          record_addr=rng.randrange(1 << 34) << 6, bound_a=rng.randrange(1 << 64),
                          bound_b=rng.randrange(1 << 64))
        noisy = desc.pack(noise=rng.randrange(1 << 512))
        assert Descriptor.unpack(noisy) == desc


def test_descriptor_field_limits():
    with pytest.raises(ValueError):
        Descriptor(codec=4).pack()
    with pytest.raises(ValueError):
        Descriptor(op_a=8).pack()
    with pytest.raises(ValueError):
        Descriptor(out_addr=1 << 40).pack()
    with pytest.raises(ValueError):
        Descriptor(count=1 << 32).pack()


def test_record_roundtrip():
    record = Record(Status.ERROR, Err.DEC_WIDTH, 4096, (3 << 32) + 17)
    packed = record.pack(ring_index=9)
    words = words_of(packed)
    assert words[0] == 9 | 1 << 8 | 0x50 << 16 | 1 << 31
    assert words[1:4] == [4096, 17, 3]
    back = Record.unpack(packed)
    assert back.ring_index == 9 and back.valid and not back.extra_bits
    back.ring_index = 0
    assert back == record
    dirty = list(words)
    dirty[12] = 1
    assert Record.unpack(dirty).extra_bits
    done = Record(values=5, rows=3, out_bytes=24, bmo_bytes=1)
    assert words_of(done.pack(1))[4:8] == [5, 3, 24, 1]


def test_codes_and_registers():
    assert Err.DESC_WINDOW == 0x05 and Err.CHUNK_NO_INFLATE == 0x12 and Err.INF_TRAILING == 0x2E
    assert Err.HDR_PB_UNBUILT == 0x45 and Err.DEC_COUNT_SHORT == 0x52 and Err.BUS_WRITE == 0x62
    assert Reg.ABORT_INFO == 0x34 and ring_word(15, 15) == 0x7FC
    assert cap_value(False, True) == 0x2 | 4 << 8 | 16 << 16
    assert cap_value(True, True) == 0x3 | 4 << 8 | 8 << 12 | 16 << 16
