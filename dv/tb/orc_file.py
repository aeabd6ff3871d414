import zlib
from dataclasses import dataclass, field

MAGIC = b"ORC"

# CompressionKind
COMPRESSION_NONE = 0
COMPRESSION_ZLIB = 1
COMPRESSION_NAMES = ("NONE", "ZLIB", "SNAPPY", "LZO", "LZ4", "ZSTD")

# Type.Kind
KIND_SHORT = 2
KIND_INT = 3
KIND_LONG = 4
KIND_STRUCT = 12

# Stream.Kind
STREAM_DATA = 1

# ColumnEncoding.Kind
ENCODING_DIRECT_V2 = 2

POSTSCRIPT_MAGIC_FIELD = 8000
DEFAULT_BLOCK_SIZE = 256 * 1024

# protobuf wire types
WIRE_VARINT = 0
WIRE_FIXED64 = 1
WIRE_BYTES = 2
WIRE_FIXED32 = 5

HEADER_BYTES = 3


class OrcFormatError(Exception):
    pass


# protobuf
def read_varint(data, position):
    value = 0
    shift = 0
    while True:
        if position >= len(data):
            raise OrcFormatError(f"varint runs past the end of a {len(data)}-byte message")
        byte = data[position]
        position += 1
        value |= (byte & 0x7F) << shift
        if not byte & 0x80:
            return value, position
        shift += 7
        if shift >= 70:
            raise OrcFormatError(f"varint longer than ten bytes at byte {position - 10}")


def parse_message(data):
    fields = {}
    position = 0
    while position < len(data):
        key, position = read_varint(data, position)
        number, wire = key >> 3, key & 7
        if wire == WIRE_VARINT:
            value, position = read_varint(data, position)
        elif wire == WIRE_BYTES:
            length, position = read_varint(data, position)
            if position + length > len(data):
                raise OrcFormatError(f"field {number} of {length} bytes runs past the end of the message")
            value = bytes(data[position:position + length])
            position += length
        elif wire in (WIRE_FIXED64, WIRE_FIXED32):
            size = 8 if wire == WIRE_FIXED64 else 4
            value = bytes(data[position:position + size])
            position += size
        else:
            raise OrcFormatError(f"field {number} has wire type {wire}, which no ORC message uses")
        fields.setdefault(number, []).append((wire, value))
    if position != len(data):
        raise OrcFormatError("last field runs past the end of the message")
    return fields


def scalar(fields, number, default=0):
    values = integers(fields, number)
    return values[-1] if values else default


def integers(fields, number):
    # a repeated scalar may come packed in one length-delimited field or as single varints
    values = []
    for wire, value in fields.get(number, ()):
        if wire == WIRE_VARINT:
            values.append(value)
        elif wire == WIRE_BYTES:
            position = 0
            while position < len(value):
                item, position = read_varint(value, position)
                values.append(item)
        else:
            raise OrcFormatError(f"field {number} is not an integer")
    return values


def messages(fields, number):
    found = []
    for wire, value in fields.get(number, ()):
        if wire != WIRE_BYTES:
            raise OrcFormatError(f"field {number} is not a message")
        found.append(parse_message(value))
    return found


def strings(fields, number):
    return [value.decode() for wire, value in fields.get(number, ()) if wire == WIRE_BYTES]


# compression chunks
def decompress(data, compression, block_size):
    if compression == COMPRESSION_NONE:
        return bytes(data)
    if compression != COMPRESSION_ZLIB:
        raise OrcFormatError(f"compression {COMPRESSION_NAMES[compression]} is not read here")
    out = bytearray()
    position = 0
    while position < len(data):
        if position + HEADER_BYTES > len(data):
            raise OrcFormatError(f"chunk header at {position} cut by the end of the section")
        header = int.from_bytes(data[position:position + HEADER_BYTES], "little")
        length, original = header >> 1, header & 1
        body = data[position + HEADER_BYTES:position + HEADER_BYTES + length]
        if len(body) != length:
            raise OrcFormatError(f"chunk at {position} of {length} bytes runs past the end of the section")
        if original:
            out += body
        else:
            inflater = zlib.decompressobj(-15)
            plain = inflater.decompress(body, block_size + 1)
            if len(plain) > block_size:
                raise OrcFormatError(f"chunk at {position} inflates past the block size of {block_size}")
            if not inflater.eof or inflater.unused_data:
                raise OrcFormatError(f"chunk at {position} is not one whole Deflate stream")
            out += plain
        position += HEADER_BYTES + length
    return bytes(out)


# file tail
@dataclass
class Stream:
    kind: int
    column: int
    offset: int
    length: int


@dataclass
class Stripe:
    offset: int
    index_length: int
    data_length: int
    footer_length: int
    rows: int
    streams: list = field(default_factory=list)
    encodings: list = field(default_factory=list)

    def stream(self, column, kind):
        found = [item for item in self.streams if item.column == column and item.kind == kind]
        if len(found) > 1:
            raise OrcFormatError(f"column {column} has {len(found)} streams of kind {kind}")
        return found[0] if found else None


@dataclass
class Type:
    kind: int
    subtypes: list
    names: list


@dataclass
class OrcTail:
    version: tuple
    compression: int
    block_size: int
    rows: int
    types: list
    stripes: list

    def column(self, name):
        root = self.types[0]
        if root.kind != KIND_STRUCT or name not in root.names:
            raise OrcFormatError(f"no top-level column named {name!r}")
        return root.subtypes[root.names.index(name)]


def read_tail(data):
    if data[:len(MAGIC)] != MAGIC:
        raise OrcFormatError("file does not start with the ORC magic")
    postscript_length = data[-1]
    postscript = parse_message(data[-1 - postscript_length:-1])
    if strings(postscript, POSTSCRIPT_MAGIC_FIELD) != [MAGIC.decode()]:
        raise OrcFormatError("postscript does not carry the ORC magic")
    compression = scalar(postscript, 2)
    block_size = scalar(postscript, 3, DEFAULT_BLOCK_SIZE)
    footer_length = scalar(postscript, 1)
    footer_end = len(data) - 1 - postscript_length
    footer = parse_message(decompress(data[footer_end - footer_length:footer_end], compression, block_size))

    types = [Type(scalar(item, 1), integers(item, 2), strings(item, 3)) for item in messages(footer, 4)]
    stripes = []
    for item in messages(footer, 3):
        stripe = Stripe(scalar(item, 1), scalar(item, 2), scalar(item, 3), scalar(item, 4), scalar(item, 5))
        start = stripe.offset + stripe.index_length + stripe.data_length
        stripe_footer = parse_message(decompress(data[start:start + stripe.footer_length], compression, block_size))

        # streams lie back to back from the stripe start in the order of the list
        offset = stripe.offset
        for entry in messages(stripe_footer, 1):
            length = scalar(entry, 3)
            stripe.streams.append(Stream(scalar(entry, 1), scalar(entry, 2), offset, length))
            offset += length
        if offset != start:
            raise OrcFormatError(f"streams of the stripe at {stripe.offset} end at {offset}, not at its footer {start}")
        stripe.encodings = [scalar(entry, 1) for entry in messages(stripe_footer, 2)]
        stripes.append(stripe)

    return OrcTail(tuple(integers(postscript, 4)), compression, block_size, scalar(footer, 6), types, stripes)


def stream_bytes(data, stream):
    if stream.offset + stream.length > len(data):
        raise OrcFormatError(f"stream at {stream.offset} of {stream.length} bytes runs past the end of the file")
    return bytes(data[stream.offset:stream.offset + stream.length])
