Headwater-ORC interface specification
=====================================

Headwater-ORC scans ORC integer streams for a storage controller. Software writes a
descriptor into the on-chip ring and advances the tail register. The block fetches the
descriptor, reads the stream over its AXI4 manager port, removes the ORC compression
framing, decodes the RLEv2 runs, packs the values at the job's output width, writes them
to the output window and finally writes a 64-byte completion record. Up to four jobs are
in flight. Records are written strictly in submission order. Each writer writes its bursts
in submission order, and output and bitmap bursts of consecutive jobs may interleave.

Everything in this document is seen at the ports. The block runs on one clock (``clk``,
333 MHz nominal) with one active-low asynchronous reset (``rst_n``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, rising edge
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released synchronously inside the block
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``
     - 
     - 
     - AXI4-Lite subordinate write channels, 12-bit address, 32-bit data
   * - ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite subordinate read channels
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 manager write channels, 4-bit ID, 40-bit address, 512-bit data
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 manager read channels
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

The AXI4 manager port carries ``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
``awcache``, ``awprot``, ``wdata``, ``wstrb``, ``wlast``, ``bid``, ``bresp`` and the
matching read signals. ``*size`` is always 6 (64 bytes), ``*burst`` is always INCR,
``*cache`` is 4'b0011 and ``*prot`` is 3'b000. The AXI4-Lite port carries ``awprot`` and
``arprot``, which are ignored.

Build options
-------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Effect
   * - ``INF_ENABLE``
     - 1 builds the eight inflate engines. With 0, a compressed chunk ends its job with
       ``CHUNK_NO_INFLATE`` and stored chunks are processed as usual.
   * - ``FLT_ENABLE``
     - 1 builds the predicate and bitmap logic. With 0, a descriptor whose filter mode is
       not NONE is rejected with ``DESC_MODE``. The packer is present in both builds.

``CAP`` reports both options.

Register map
------------

Registers are 32 bits wide at word-aligned offsets. The two low address bits are ignored.
A write whose ``WSTRB`` is not 4'hF is dropped and answered with SLVERR. Reads of
reserved offsets return zero and writes to them or to read-only registers are ignored,
both with OKAY.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4857_4F52
   * - 0x004
     - ``VERSION``
     - RO
     - 0x0001_0000
   * - 0x008
     - ``CAP``
     - RO
     - [0] inflate built, [1] filter built, [11:8] job slots (4), [15:12] engines
       (8, or 0 without inflate), [20:16] ring slots (16)
   * - 0x00C
     - ``CTRL``
     - RW
     - [0] ``ENABLE``: fetching of new descriptors is allowed. Reset 0.
   * - 0x010
     - ``STATUS``
     - RO
     - [0] ``IDLE``, [1] ``ABORTING``, [7:4] job slots in use
   * - 0x014
     - ``RING_TAIL``
     - RW
     - [3:0] next ring slot software will fill. Reset 0.
   * - 0x018
     - ``RING_HEAD``
     - RO
     - [3:0] next ring slot the block will fetch. Reset 0.
   * - 0x01C
     - ``RING_DONE``
     - RO
     - [3:0] ring slot of the next record to be written. Reset 0.
   * - 0x020
     - ``ABORT``
     - WO
     - [3:0] ring index, [31] abort all. Reads return zero.
   * - 0x024
     - ``IRQ_STATUS``
     - RW1C
     - [0] ``RECORD``, [1] ``JOB_ERROR``, [2] ``ABORT_IGNORED``, [3] ``GLOBAL_ERR``,
       [4] ``IDLE``, [5] ``ECC``
   * - 0x028
     - ``IRQ_ENABLE``
     - RW
     - same bits as ``IRQ_STATUS``. Reset 0.
   * - 0x02C
     - ``GLOBAL_ERR``
     - RW1C
     - [0] valid, [7:4] ring index of the last failed record write. Writing 1 to bit 0
       clears the register.
   * - 0x030
     - ``ECC_COUNT``
     - RO
     - corrected single-bit staging errors since reset, saturating at 0xFFFF_FFFF. A write
       of any value clears it.
   * - 0x034
     - ``ABORT_INFO``
     - RW1C
     - [0] valid, [7:4] ring index of the last ignored abort. Writing 1 to bit 0 clears it.
   * - 0x400 to 0x7FF
     - ring
     - RW
     - slot *i*, word *j* at 0x400 + 64 *i* + 4 *j*

``STATUS.IDLE`` is 1 when no job slot is in use, no ring slot marked aborted waits to be
retired and no AXI4 transfer is outstanding.

Descriptor ring
---------------

The ring has 16 slots of 64 bytes. Ring slots from ``RING_DONE`` up to, but not including,
``RING_TAIL`` (modulo 16) belong to the block. All other slots belong to software. At most
15 slots can belong to the block at once.

Software fills a slot it owns and then writes ``RING_TAIL``. A ``RING_TAIL`` write is
accepted only when it hands slots over or repeats the current value, that is when
``(new - RING_DONE) mod 16`` is at least ``(RING_TAIL - RING_DONE) mod 16``. Any other
``RING_TAIL`` write is dropped with SLVERR. Because ``(new - RING_DONE) mod 16`` is at most
15, the ring can never look empty when it is full.

While ``CTRL.ENABLE`` is 1 and a job slot is free, the block fetches the slot at
``RING_HEAD``, checks it, assigns it a job slot and advances ``RING_HEAD``. A slot stays
owned by the block until the record of its job has been written and its B response has
arrived, when ``RING_DONE`` advances past it. A ring index therefore names exactly one job
from ``RING_TAIL`` write to record.

Meeting cases:

- A ``RING_TAIL`` write and a fetch in the same cycle are independent. The fetch uses the
  tail value before the write, and the newly handed slot is fetched later.
- A write to a ring word whose slot belongs to the block is dropped and answered with
  SLVERR. A read of any ring word returns its contents with OKAY.
- Writing ``CTRL.ENABLE`` to 0 stops fetching after any fetch already started. Jobs in
  flight continue.

Descriptor
----------

A descriptor is 16 little-endian 32-bit words. Reserved bits should be written as zero and
are ignored. The output, bitmap-in, bitmap-out and record addresses are 64-byte aligned:
the low six bits of each ``*_LO`` word are ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - stream address [31:0] (byte granular)
   * - 1
     - 7:0
     - stream address [39:32]
   * - 1
     - 9:8
     - codec: 0 none, 1 zlib
   * - 1
     - 11:10
     - output width: 0 8-bit, 1 16-bit, 2 32-bit, 3 64-bit
   * - 1
     - 12
     - signed
   * - 1
     - 13
     - bitmap-out enable in predicate mode
   * - 1
     - 18:16
     - filter mode: 0 none, 1 predicate, 2 bitmap, 3 predicate AND bitmap
   * - 1
     - 22:20
     - operator A: 0 <, 1 <=, 2 >, 3 >=, 4 ==, 5 !=
   * - 1
     - 26:24
     - operator B, same coding
   * - 2
     - 31:0
     - stream length in bytes
   * - 3
     - 31:0
     - chunk-size limit in bytes (zlib only)
   * - 4
     - 31:0
     - expected value count
   * - 5
     - 31:0
     - output capacity in bytes
   * - 6
     - 31:6
     - output address [31:6]
   * - 7
     - 31:6
     - bitmap-in address [31:6]
   * - 8
     - 31:6
     - bitmap-out address [31:6]
   * - 9
     - 31:6
     - record address [31:6]
   * - 10
     - 31:0
     - address bits [39:32]: [7:0] output, [15:8] bitmap-in, [23:16] bitmap-out,
       [31:24] record
   * - 11
     - 
     - reserved
   * - 12, 13
     - 
     - bound A [31:0], [63:32]
   * - 14, 15
     - 
     - bound B [31:0], [63:32]

A row is selected in predicate mode when ``value opA boundA`` and ``value opB boundB``
both hold, compared signed or unsigned as the signed bit says.

The bitmap-out window is written in predicate AND bitmap mode, and in predicate mode when
bit 13 is set. It is never written in the other modes. The bitmap-in window is read in the
bitmap modes (2 and 3). Each bitmap window is ``ceil(count / 8)`` bytes long.

Descriptor check
~~~~~~~~~~~~~~~~

A fetched descriptor is checked before its job starts. The first failing check in this
order gives the error code. A rejected job reads and writes nothing but its record.

.. list-table::
   :header-rows: 1

   * - Check
     - Code
   * - codec is 2 or 3
     - ``DESC_CODEC``
   * - codec zlib and a chunk-size limit of 0 or above 0x7F_FFFF
     - ``DESC_CHUNK_LIMIT``
   * - filter mode above 3, or not NONE in a build without the filter
     - ``DESC_MODE``
   * - a predicate mode (1 or 3) with operator A or B above 5
     - ``DESC_OPERATOR``
   * - a window that runs past 2^40: stream (address + length), output
       (address + capacity), bitmap-in when read, bitmap-out when written
     - ``DESC_WINDOW``

The record window cannot wrap. A count of 0, a stream length of 0 and a capacity of 0 are
legal.

Stream format
-------------

Codec none
~~~~~~~~~~

The whole stream is one stored segment. The decoded stream is the stream itself.

Codec zlib
~~~~~~~~~~

The stream is a sequence of chunks. Each begins with a 3-byte little-endian header whose
value is ``2 * length + original``. A chunk with ``original`` set holds ``length`` stored
bytes. Otherwise its ``length`` bytes are one raw Deflate stream. The decoded stream is the
concatenation of the chunk bodies, inflated where needed. For example [0x00, 0xD0, 0x07]
heads 256,000 compressed bytes and [0x0F, 0x00, 0x00] heads 7 stored bytes.

For each chunk, in this order:

- fewer than 3 bytes left in the stream for the header: ``CHUNK_PAST_END``
- ``length`` above the chunk-size limit: ``CHUNK_OVER_LIMIT``
- header offset + 3 + ``length`` beyond the stream length: ``CHUNK_PAST_END``
- a compressed chunk in a build without inflate: ``CHUNK_NO_INFLATE``

A stored chunk of length 0 is legal and adds nothing. The inflated size of a compressed
chunk may not exceed the chunk-size limit (``INF_OVER_LIMIT``).

RLEv2 runs
~~~~~~~~~~

The decoded stream is a sequence of RLEv2 runs. The two top bits of the first header byte
give the run type. Multi-byte fields are big-endian. Packed values are stored most
significant bit first, and the packed data of a run ends on a byte boundary.

Width codes (5 bits) give the packed width: codes 0 to 23 mean 1 to 24 bits, 24 means 26,
25 means 28, 26 means 30, 27 means 32, 28 means 40, 29 means 48, 30 means 56 and 31 means
64.

.. list-table::
   :header-rows: 1

   * - Type
     - Header
     - Body
   * - short repeat (00)
     - 1 byte: [5:3] value bytes - 1, [2:0] count - 3
     - the value in 1 to 8 bytes, big-endian, repeated 3 to 10 times
   * - direct (01)
     - 2 bytes: [13:9] width code, [8:0] count - 1
     - count values at the width
   * - patched base (10)
     - 4 bytes: [29:25] width code, [24:16] count - 1, [15:13] base bytes - 1,
       [12:8] patch width code, [7:5] gap width - 1, [4:0] patch list length
     - base, data, patch list
   * - delta (11)
     - 2 bytes: [13:9] width code (0 means fixed delta), [8:0] count - 1
     - base varint, delta-base varint, count - 2 deltas at the width

For signed jobs, short-repeat and direct values are zigzag coded, and the delta base value
is a zigzag varint. For unsigned jobs they are plain. The delta-base varint is always
zigzag. Varints are little-endian groups of 7 bits with a continuation bit, at most ten
bytes. Bits above bit 63 are ignored.

A delta run yields ``v[0] = base``, ``v[1] = base + delta_base`` and for i >= 2
``v[i] = v[i-1] + d[i]``, where ``d[i]`` is the packed delta when ``delta_base >= 0`` and
its negation otherwise. With width code 0 every ``d[i]`` equals ``delta_base``. A delta
run of count 1 yields ``base`` only (the delta-base varint is still present). All
arithmetic is modulo 2^64. For example the values 500, 510, 550, 555 are a delta run with
base 500, delta base 10, width 6 and packed deltas 40 and 5.

A patched-base run holds ``count`` unsigned differences at the width. The base is a
sign-magnitude integer of the stated number of bytes (the top bit is the sign). Each patch
list entry is ``gap width + patch width`` bits, rounded up to the closest width code, with
the gap in the high bits. The gap is the entry shifted right by the patch width, padding
bits included. It is the distance from the previous entry's index, fillers included (the
first from index 0). An entry with gap 255 and patch 0 is a filler that only advances the
index. For a patched entry the value at the index is ``(patch << width) | difference`` and
the output is ``base + value`` modulo 2^64. A patched-base run whose patched indices are
not strictly increasing is malformed (``HDR_PB_INDEX``).

Decoded values
~~~~~~~~~~~~~~

Each value is checked against the job's output width. For a signed job it must lie in
[-2^(w-1), 2^(w-1) - 1] as a 64-bit two's-complement number, and for an unsigned job it
must be below 2^w. A value that fails ends the job with ``DEC_WIDTH``.

Values are counted from 0. The value whose index equals the expected count ends the job
with ``DEC_COUNT_OVER``, and neither it nor any later value reaches the filter or the
output. That value is not width-checked, so the count check wins over the width check. A stream that ends with fewer values than the count ends the job with
``DEC_COUNT_SHORT``.

Output
------

The selected values are written one after another from the output address, each as its
low ``w / 8`` bytes in little-endian order. With filter mode none every value is selected.
The writes cover exactly the bytes ``[output address, output address + selected * w / 8)``
with ``WSTRB`` clear for every other byte. The last beat of a job may be
partial.

The block never writes a byte outside ``[output address, output address + capacity)``.
When the selected values need more than the capacity the job ends with
``OUT_OVERFLOW``. Output exactly equal to the capacity is legal.

Bitmaps hold one bit per row: row *r* is bit ``r mod 8`` of byte ``r / 8``. A bitmap
window is ``ceil(count / 8)`` bytes and its last byte's unused bits are written as zero.
A job's bitmap-in reads start only after every earlier job's output and bitmap writes have
their B responses, so a job may refine the bitmap that the previous job in the ring wrote.

Memory port
-----------

Reads are INCR bursts of 1 to 16 beats that never cross a 4 KiB boundary and cover only
the 64-byte beats that hold bytes of the job's stream or bitmap-in window. At most 16
reads are outstanding. ``ARID`` names the client: 0 the stream, 1 to 8 the inflate
engines, 9 the bitmap-in reader.

Writes are INCR bursts of 1 to 32 beats that never cross a 4 KiB boundary. A burst's data
is held whole in the block before ``AWVALID`` is asserted. Its ``WVALID`` is asserted after
``AWVALID`` and does not wait for ``AWREADY``. At most 8 write bursts are outstanding.
``AWID`` is 0 for output, 1 for bitmap-out and 2 for records. ``RREADY`` and ``BREADY``
are high from the third rising edge of ``clk`` after ``rst_n`` rises.

An ``RRESP`` other than OKAY ends the job that issued the read with ``BUS_READ``. A
``BRESP`` other than OKAY on an output or bitmap write ends its job with ``BUS_WRITE``,
even when the job's last data has already been sent.

Completion record
-----------------

Every job that software hands over gets exactly one 64-byte record, written at its record
address as one beat with ID 2. Records are written in submission order, and a job's record
is written only after every output and bitmap write of that job has its B response.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 3:0
     - ring index
   * - 0
     - 9:8
     - status: 0 done, 1 error, 2 aborted
   * - 0
     - 23:16
     - error code (0 for done and aborted)
   * - 0
     - 31
     - 1, so that software can poll a zeroed record
   * - 1
     - 31:0
     - error stream offset
   * - 2, 3
     - 
     - error decoded offset [31:0], [39:32] in word 3 bits [7:0]
   * - 4
     - 31:0
     - values decoded
   * - 5
     - 31:0
     - rows selected
   * - 6
     - 31:0
     - output bytes written
   * - 7
     - 31:0
     - bitmap bytes written
   * - 8
     - 31:0
     - corrected staging errors in this job
   * - 9 to 15
     - 
     - zero

Bits not listed are zero.

For status done, values decoded equals the count, rows selected is the number of selected
values, output bytes is rows selected times ``w / 8`` and bitmap bytes is
``ceil(count / 8)`` when a bitmap is written and 0 otherwise. For status error or aborted
words 4 to 7 are zero and the output and bitmap windows may hold any mix of old data and
correct results of rows decoded before the error or abort, never data outside the windows.

Errors
------

The first error reported for a job ends it. When a stream holds several faults, the record
may name any one of them that a unit finds before the job ends, not necessarily the first
in stream order. The job's remaining reads are drained and discarded, write bursts already
started are completed, queued output is dropped, and the job's staging pages are freed.
Its record is then written with status error. A job that ends in error never changes
another job's output, bitmap, record or state.

Offsets. For errors found in the compressed stream the error stream offset is the byte
offset in the stream where the fault lies and the decoded offset is 0. For errors found in
decoded data the decoded offset is the decoded-stream offset of the first header byte of
the run at fault, and the stream offset is the offset of the header of the chunk that holds
that byte. With codec none the stream offset equals the decoded offset. ``DEC_COUNT_SHORT``
is found at the end of the job and reports the stream length and the decoded length.
Other errors report 0 in both fields, and so do records with status done or aborted.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Raised by
     - Meaning
     - Offsets
   * - 0x01
     - ``DESC_CODEC``
     - hw_job
     - undefined codec
     - 0
   * - 0x02
     - ``DESC_CHUNK_LIMIT``
     - hw_job
     - chunk-size limit 0 or above 0x7F_FFFF
     - 0
   * - 0x03
     - ``DESC_MODE``
     - hw_job
     - undefined filter mode or one the build lacks
     - 0
   * - 0x04
     - ``DESC_OPERATOR``
     - hw_job
     - undefined operator in a predicate mode
     - 0
   * - 0x05
     - ``DESC_WINDOW``
     - hw_job
     - a window runs past 2^40
     - 0
   * - 0x10
     - ``CHUNK_OVER_LIMIT``
     - hw_chk
     - chunk length above the chunk-size limit
     - chunk header
   * - 0x11
     - ``CHUNK_PAST_END``
     - hw_chk
     - chunk header or body runs past the stream end
     - chunk header
   * - 0x12
     - ``CHUNK_NO_INFLATE``
     - hw_chk
     - compressed chunk in a build without inflate
     - chunk header
   * - 0x20 to 0x2E
     - ``INF_*``
     - hw_inf
     - Deflate faults, listed below
     - stream byte of the fault
   * - 0x30
     - ``STG_ECC``
     - hw_stg
     - uncorrectable staging error
     - decoded data, the first byte of the 64-byte beat holding the faulty word
   * - 0x40
     - ``HDR_TRUNCATED``
     - hw_hdr
     - a run header, varint or body ends past the job's data
     - decoded data
   * - 0x41
     - ``HDR_VARINT``
     - hw_hdr
     - varint longer than ten bytes
     - decoded data
   * - 0x42
     - ``HDR_PB_WIDTH``
     - hw_hdr
     - patch width plus gap width above 64
     - decoded data
   * - 0x43
     - ``HDR_PB_INDEX``
     - hw_hdr
     - patch index at or past the run length, or not above the previous one
     - decoded data
   * - 0x44
     - ``HDR_PB_FILLER``
     - hw_hdr
     - patch list ends inside a filler
     - decoded data
   * - 0x45
     - ``HDR_PB_UNBUILT``
     - 
     - reserved, never reported
     - 
   * - 0x50
     - ``DEC_WIDTH``
     - hw_dec
     - value does not fit the output width
     - decoded data
   * - 0x51
     - ``DEC_COUNT_OVER``
     - hw_dec
     - more values than the count
     - decoded data
   * - 0x52
     - ``DEC_COUNT_SHORT``
     - hw_dec
     - fewer values than the count
     - end of job
   * - 0x60
     - ``OUT_OVERFLOW``
     - hw_job
     - selected values exceed the output capacity
     - 0
   * - 0x61
     - ``BUS_READ``
     - hw_job
     - read response error
     - 0
   * - 0x62
     - ``BUS_WRITE``
     - hw_job
     - write response error on output or bitmap
     - 0

Deflate faults (hw_inf): 0x20 bad block type, 0x21 stored LEN/NLEN mismatch, 0x22 too many
length or distance symbols, 0x23 bad code-length code, 0x24 bad literal/length code,
0x25 bad distance code, 0x26 repeat with no previous length, 0x27 repeat past the symbol
count, 0x28 missing end-of-block code, 0x29 invalid literal/length symbol, 0x2A invalid
distance symbol, 0x2B distance before the chunk start, 0x2C output over the chunk-size
limit, 0x2D input ends before the final block, 0x2E bytes after the final block. Accept and
reject follow zlib's raw inflate.

The stream offset of a Deflate fault is the byte that holds the last bit raw inflate reads
before it rejects the input. Fields are checked as groups once complete, so 0x22 falls on
the byte with the last bit of HLIT, HDIST and HCLEN, 0x26 on the byte with the two repeat
bits of code 16, 0x23 on the byte with the last code-length code length, and 0x2B on the
byte with the distance's last extra bit. 0x24, 0x25 and 0x28 fall on the byte with the
last distance code length, because raw inflate reads both sets of lengths before it checks
either. 0x2C falls on the byte with the last bit of the literal or whole match (length,
distance and their extra bits) whose output passes the limit, or in a stored block on the
first data byte past the limit. 0x2D falls on the end of the chunk body
(header offset + 3 + length), and 0x2E on the byte after the one that holds the final
block's last bit.

Two faults of one chunk can fall on the same byte, for example when the byte whose literal
takes the output past the chunk-size limit also completes a later invalid distance. The
record then carries that byte's offset, and the block may report the code of either fault.

A varint whose tenth byte has its continuation bit set is reported as ``HDR_VARINT`` or
``HDR_TRUNCATED`` when the job's data ends there. Where one run breaks several of the
hw_hdr rules, or is cut short after values that fail hw_dec's checks, any of those codes
may be reported, with that run's offsets.

When several units report an error for one job in the same cycle, the one listed first
wins: hw_job, hw_chk, hw_inf, hw_stg, hw_hdr, hw_dec.

Job life and aborts
-------------------

A job is *active* from fetch until its end of job has passed the writers. It is then
*draining* until every output and bitmap write has its B response, at which point its
final status is latched and the job is *retiring* until its record's B response arrives
and its ring slot is handed back. A job that ends in error or is aborted latches its final
status at once and is retiring from then on.

An ``ABORT`` write with bit 31 clear names a ring index:

- a job of that index that is active is killed with status aborted;
- a slot of that index that belongs to the block, has not been fetched and is not yet
  marked is marked, and when its turn comes it is retired without being run, with status
  aborted;
- in every other case (a draining or retiring job, or a slot that belongs to software) the
  abort is ignored, ``ABORT_INFO`` records the index and ``IRQ_STATUS.ABORT_IGNORED`` is
  set.

An ``ABORT`` write with bit 31 set (abort-all) clears ``CTRL.ENABLE``, kills every active
job with status aborted and marks every slot that belongs to the block and has not been
fetched. Draining and retiring jobs finish normally. ``STATUS.ABORTING`` is 1 from the
write until the block is idle, when ``IRQ_STATUS.IDLE`` is set. Abort-all on an idle
block, or while ``ABORTING`` is 1, is legal, and ``IRQ_STATUS.IDLE`` is set once the block
is idle. Slots handed over after the abort-all write are not marked and wait for
``ENABLE``.

Slots marked by either abort are fetched even while ``ENABLE`` is 0, and only their record
address is used.

Meeting cases:

- An error and an abort for the same job in the same cycle: the error wins and the abort
  is not flagged.
- An error for a job that is already retiring or killed is dropped. A ``BRESP`` error for a
  draining job changes its status to error with ``BUS_WRITE``.
- An abort against a record write in flight: the job is retiring, so the abort is ignored
  and flagged.
- Abort-one and abort-all are register writes and cannot meet in one cycle. An abort-one
  after abort-all names a killed or marked job and is ignored and flagged.
- A ``BRESP`` error on a record write sets ``GLOBAL_ERR`` with the ring index and
  ``IRQ_STATUS.GLOBAL_ERR``. The record is not written again and the ring slot is handed
  back as usual.

Interrupt
---------

.. list-table::
   :header-rows: 1

   * - Bit
     - Set when
   * - ``RECORD``
     - a record write receives an OKAY response
   * - ``JOB_ERROR``
     - a record with status error or aborted receives an OKAY response
   * - ``ABORT_IGNORED``
     - an abort is ignored
   * - ``GLOBAL_ERR``
     - a record write receives an error response
   * - ``IDLE``
     - the block becomes idle after abort-all
   * - ``ECC``
     - a staging single-bit error is corrected

Writing 1 to a status bit clears it. If a set event and the clear meet in one cycle the bit
stays set.

Reset
-----

While ``rst_n`` is low no port accepts a transfer and no valid is driven: ``AWVALID``,
``WVALID``, ``ARVALID``, ``BREADY``, ``RREADY``, ``s_axil_*ready``, ``s_axil_bvalid`` and
``s_axil_rvalid`` are low. Reset clears every register, the ring pointers, the job table
and all queues. RAM contents, including the ring slots, are not cleared.

AXI4 cannot reset one side of a link, so the block must be reset together with the AXI
fabric and the register bus it is attached to, or after abort-all has reported idle. The
first AXI4-Lite access may be made in the first cycle after ``rst_n`` rises, and it
completes once the internal reset release (two clock edges) has passed.

Throughput
----------

.. list-table::
   :header-rows: 1

   * - Case
     - Target
   * - direct, delta and patched-base runs of 512 values at 32- and 64-bit output,
       codec none, 150-cycle memory latency
     - at least 0.9 output beats per cycle
   * - short repeats of 3 to 10 values at 8-, 16-, 32- and 64-bit output
     - at least one run per cycle. At 64-bit output a run of *c* values is bound by the
       write port to min(1, 8 / *c*) runs per cycle.
   * - inflate with eight engines busy on 16 KiB chunks of any data at zlib level 6
     - at least 6 decoded bytes per cycle
   * - record of a failed job after detection
     - within 4,000 cycles
   * - abort-all to idle
     - within 4,000 cycles
