Headwater-ORC microarchitecture
===============================

The block is a pipeline of seven units on one clock. hw_job owns the register bus, the
descriptor ring, the job table and both directions of the memory port. hw_chk walks the
chunk framing of each stream. Stored bodies go through its bypass into the staging buffer
of hw_stg, and compressed chunks go to the inflate engines of hw_inf, which write their
output into the same buffer. hw_stg returns one gapless byte stream per job, in
submission order, to hw_hdr, which parses the RLEv2 runs and unpacks values into the run
buffer. hw_dec turns run commands and buffered values into up to 16 values per cycle, and
hw_flt filters and packs them into 512-bit beats for the output writer in hw_job.

::

   AXI4-Lite --> hw_job (registers, ring, fetch and check, job table, records)
                   |  js (job start)                 ^ errors, busy
                   v                                 |
   AXI4 rd <--> hw_job read streamer <--> hw_chk, hw_inf x8, hw_flt bitmap-in
                   |
                 hw_chk --bypass lines--> hw_stg <--engine lines-- hw_inf
                   |  order queue push      |  sb (byte stream)
                   +------------------------+
                                            v
                                          hw_hdr --rc (run commands)--> hw_dec
                                            ^  run buffer read port        |  dv (values)
                                            +------------------------------+
                                                                           v
   AXI4 wr <--- hw_job writers <--ob (output beats), bb (bitmap beats)-- hw_flt

Every token carries its 2-bit job slot. Upstream of hw_stg several jobs can be in progress,
downstream of it one job at a time, in submission order.

Shared definitions live in ``rtl/include``: sizes (``hw_orc_defs.vh``), descriptor fields
(``hw_desc.vh``), record layout (``hw_rec.vh``), error codes and their same-cycle priority
(``hw_err.vh``), the register map (``hw_regs.vh``) and token codes (``hw_tok.vh``).

Handshakes
----------

Every ``*_valid`` / ``*_ready`` pair follows the AXI rule: a transfer happens in a cycle
where both are high, ``valid`` never waits for ``ready``, and once ``valid`` is high the
payload holds until the transfer. Flat buses indexed by slot, client or producer place
entry *i* at bits ``[i*W +: W]``.

Every output of a unit comes from a flop or a RAM, so no input of a unit reaches one of its
outputs through logic and each unit can be timed against its port budget alone. Where a
channel's ready would otherwise depend on the same cycle's valid, kill or downstream ready,
the receiving unit takes the channel through a two-entry register slice (``hw_skid``),
which runs at full rate and costs one cycle of latency. A token of a killed job that is
already in a slice is still presented, and its receiver drops it by its slot. Staging is
the one receiver without a slice: its writer decides a cycle ahead which producer it will
take and drives ``pl_ready`` from that register (see Staging). ``make elab``
checks the rule on every unit with Yosys (``scripts/boundary.ys``).

Job configuration
-----------------

hw_job holds the checked descriptor of each job slot in registers and drives them as flat
buses (``job_stream_addr``, ``job_stream_len``, ``job_zlib``, ``job_chunk_limit``,
``job_width``, ``job_signed``, ``job_count``, ``job_mode``, ``job_op_a``, ``job_op_b``,
``job_bound_a``, ``job_bound_b``, ``job_bmi_addr``). A slot's fields are stable from its
job start until the slot is freed, so units index them by the slot of the token at hand.

The job table is built from two modules. ``hw_job_config`` holds these descriptor fields
and drives the ``job_*`` buses. ``hw_job_slots`` takes slots, job starts and records in
submission order and handles the errors, aborts and kills of each slot. The two exchange
only register outputs (the allocation slot and ``job_zlib``), so each can be laid out as
its own partition.

Job start (js)
~~~~~~~~~~~~~~

hw_job offers each accepted job that is neither rejected nor marked aborted to hw_chk on
``js_valid`` / ``js_ready`` / ``js_slot``, in submission order.

Kill and teardown
~~~~~~~~~~~~~~~~~

``job_kill[s]`` is a level. hw_job raises it on the first error or abort of slot *s* and
holds it until every unit's ``*_busy[s]`` has been low for one cycle. While it is high,
every unit discards tokens of slot *s* at its inputs, drops the slot's state and lowers
``*_busy[s]`` once it holds nothing of the slot. ``*_busy[s]`` must be computed from
registered state only, so that a token in flight between two units is always counted by
exactly one of them. The read streamer counts outstanding reads of the slot, and the
writers count queued and outstanding writes, until their last beat or B response.

Errors
~~~~~~

Each unit reports at most one error per cycle on ``*_err_valid``, ``*_err_slot``,
``*_err_code`` and its offsets (``*_err_soff``, 32 bits, and for decoded data
``*_err_doff``, 40 bits). A unit may report again for a slot it has already reported; the
job table keeps the first. hw_job replaces the stream offset by the decoded offset for
codec none.

Read streamer
-------------

Clients request with ``rd_req_valid[c]``, ``rd_req_addr`` (64-byte aligned),
``rd_req_beats`` (1 to 16, never across 4 KiB) and ``rd_req_slot``. Each client has a
two-entry register slice, so ``rd_req_ready`` comes from a flop. A request held in the
slice is granted only when a 1 KiB landing slot is free for the client's class: the stream
client may hold at most 12 slots, the engines together are always left two and the bitmap
reader one. A held request counts in ``rd_busy`` of its slot, and a request of a killed
slot is dropped when it is granted. A request that a client has raised but the slice has not
taken must not outlive its slot's kill. The stream walker and the bitmap reader withdraw it
in the kill's first cycle. An engine keeps it raised and reports its slot busy until the
slice takes it, so the kill is still high when the request is granted and dropped. The
client must be able to take the whole burst when it asks. Data returns per client in
request order on the shared ``rd_data`` / ``rd_data_last`` bus with ``rd_data_valid[c]``
and ``rd_data_ready[c]``, one beat per cycle in all. Beats of all clients leave through one
in-order delivery queue of ``HW_RD_SKID - 1`` entries and an output register, which drives
``rd_data_valid``, ``rd_data`` and ``rd_data_last`` from flops. At most ``HW_RD_SKID``
beats are between select and the clients, the output register included. The engines and
the bitmap reader always take their beats, but the stream client can stall, so a stream
beat is picked only while hw_chk signals on ``rd_stream_room`` that it can hold every beat
that may be in flight. A stalled stream can then never hold the queue against an engine
that the head chunk waits for. An ``RRESP`` error is reported to the
job table when the beat lands. The beat is still delivered.

A beat that completes a landing line is presented to its client six cycles after it is
accepted on the read data channel, when no other beat is waiting ahead of it. The output
register accounts for one of these cycles. The job table announces each kill one cycle
ahead on an internal ``job_kill_next``, and the streamer uses it to drop a killed job's
beats at the head of the queue and to withdraw one held in the output register. No beat
is therefore presented while the kill of its slot is high, and a withdrawn beat gets no
handshake.

The landing buffer is 16 KiB in one-port RAM, organised as 128 lines of two beats used in
alternate read and write cycles, so that it sustains one beat in and one beat out per
cycle. The first beat of a line waits in a gather RAM with one word per client until its
partner arrives.

Chunk walker (hw_chk)
---------------------

hw_chk takes one job at a time from js. It reads the stream as 64-byte beats through
client 0, keeping up to 12 bursts in flight. For codec none it pushes one order-queue
entry (producer 0, header offset 0) and sends the whole stream through the bypass. For
zlib it parses each 3-byte header, checks it, and pushes an order-queue entry for each
stored chunk of non-zero length before sending its body through the bypass. A compressed
chunk gets an order-queue entry with producer ``1 + engine`` and a ticket (``tk_*``) to an
idle engine (``inf_idle``) in the same cycle. At the end of every job, also an empty one,
it pushes an entry with ``oq_eoj`` set and ``oq_hdr_off`` equal to the stream length.

Bypass lines (``bp_*``, producer 0) carry up to 128 body bytes packed from byte 0, with
``bp_bytes`` (0 to 128) and ``bp_last`` on the chunk's last line. The bypass realigns the
stream at up to 64 bytes per cycle.

In zlib jobs the walker reads at most 32 beats past the next known header, so a stored
chunk inside a zlib stream waits one read latency at its start. Codec none is not
affected. Each chunk header costs about 6 cycles.

Inflate engines (hw_inf)
------------------------

hw_inf holds eight engines. hw_chk hands a compressed chunk to an idle engine with a
ticket (``tk_*``: engine, slot, body address and length, chunk-size limit, header offset).
Tickets pass a two-entry register slice, so ``tk_ready`` comes from a flop, and from the
cycle after a ticket is taken its engine is no longer reported idle and its slot is busy.
The slice costs a ticket one cycle on its way to the engine. A ticket for a busy engine
would wait in the slice and block the tickets behind it, so hw_chk sends tickets only to
idle engines, which the checkers assert.
``inf_idle`` and ``inf_busy`` are registers loaded from the state that the engines and the
slice take at the same clock edge, so they follow that state without a cycle of delay.
The engine fetches the body through its own read client (1 + engine) into an input FIFO
of at least two bursts, decodes raw Deflate stored, fixed and dynamic blocks, and writes
its output as 128-byte lines to its staging producer port (1 + engine). A literal/length
symbol is decoded per cycle through a table built per dynamic block, with a second lookup
for codes longer than the table index. Each entry holds the total bits the symbol
consumes, and the table RAM's address register is the only register in the bit-pointer
loop. The decoder's copy commands leave from a register into a ten-entry command FIFO. A
symbol is taken only if the FIFO held at most five commands in the cycle before, because
up to five commands, the symbol's own included, can still arrive after that count. Matches
copy up to 8 bytes per cycle from a 32 KiB one-port history of 16-byte lines.
Errors are reported on ``inf_err_*`` with the stream offset of the fault, and a killed
chunk is closed with an empty ``pl_last`` line. A killed engine drops the reads it has in
flight, but it is not idle until its raised read request, if any, has been taken, so its
next chunk starts with no request or beat of the killed one. Each engine's lines leave through a
two-entry register slice, so ``pl_valid`` and the line come from flops.

Staging (hw_stg)
----------------

The order queue (64 entries) holds every chunk and end of job in stream order. Each entry
has the slot, producer, header offset, first page, write position, byte count and done
flag. A producer writes the lines of its current chunk, which is its oldest unfinished
entry, on ``pl_valid[p]`` / ``pl_ready[p]`` with ``pl_data``, ``pl_bytes`` and ``pl_last``.
Lines carry no slot, so a producer ends every chunk it was given with a ``pl_last`` line,
also when the chunk's job is killed: it then stops sending the chunk's data and closes it
with a line of 0 bytes. Entries pushed while their slot's kill is high are discarded, and
no line may follow them.

Pages are 1 KiB (eight lines) from a pool of 256 with a free list and a next-page link per
page. A producer takes a page when its current page is full. When the pool is down to the
two-page head reserve only the producer of the head entry may take a page. A producer whose
entry is not the head may hold at most 32 pages.

The writer takes one line per cycle, from one producer, on the bank that the line's position
selects. It awards the next cycle's line in the cycle before, into the ``pl_ready``
register, and the line mux is selected by that register alone, so no line is stored on the
way. A waiting line is awarded in the cycle before its bank takes writes, and a chunk's
first line can be awarded in the cycle its entry is pushed. A producer taken in this cycle
is awarded the next cycle as well, before its next line is seen, when any line it may
send would be accepted: within a chunk unless it needs a page it may not take, and after
a chunk's last line only if its next chunk is queued with the right bank and page room.
So one producer can send a line every cycle, and an award that finds no line is lost.
Because the writer awards a producer one cycle before it sees the line, an award that
finds no line costs a cycle, and a producer that crosses into a page it may not take, or
alternates with another producer on the same bank, waits up to two extra cycles. The staging RAM is two one-port banks
(even and odd lines) of 1,024 lines of 1,152 bits, 1,024 data bits and room for 128 check
bits.

The reader follows the head entry's page list as soon as lines are written, frees each page
after its last line is read (refilling the reserve first), and sends the job's bytes on
``sb_*``: up to 64 bytes per beat packed from byte 0, never spanning two chunks, with the
chunk's header offset (``sb_chunk_off``) and the decoded offset of the beat's first byte
(``sb_dec_off``). An end-of-job entry becomes a beat with ``sb_eoj`` set and no bytes,
whose ``sb_chunk_off`` is the stream length and ``sb_dec_off`` the decoded length. A
killed job's entries are marked dead and their pages freed one per cycle, once the dead
entries reach the head of the order queue. Recovery still stays within its target, at 182 cycles in ``make rate``.

Each 64-bit word of a line is protected by eight check bits of a Hsiao (72,64) SECDED code
(table in ``hw_ecc.vh``, written by ``scripts/ecc_table.py``). Sixteen encoders take a stage
of their own between the writer and the bank write, so the writers pick lines on the bank
that the reader will have left one cycle later. Sixteen decoders take two stages after the
bank read: the syndrome, then its decode and the correction. Words that hold no byte of the
line (the padding of a short last line) are not checked.

Every corrected word gives one ``stg_ecc_fixed`` pulse with the line's slot. The pulses
leave one per cycle from a count per slot, a job's end-of-job beat waits until its count is
empty, and the reader pauses while any count is at 128 or more. A word with an
uncorrectable error ends its job with ``STG_ECC``, reporting the chunk's header offset and
the decoded offset of the 64-byte beat that holds the word. That line and every later line
of the job are dropped, and no beat of any job is sent until the kill of the failed job
arrives, so the next job never reaches hw_hdr ahead of it.

Run parser (hw_hdr)
-------------------

hw_hdr keeps a byte window over the ``sb`` stream of the current job. It decodes a
short-repeat header and value per cycle, and parses direct and delta headers and their
varints with one run of look-ahead. The unpacker takes up to 512 bits per cycle and
extracts 16 big-endian fields (8 above 32 bits), unzigzags them where the run type and
signedness say, and writes them into one half of the run buffer.

The run buffer is 16 banks (value index mod 16) of 1R1W 64 x 64 bits. Half *h* of group
*g* lives at address ``32 h + g`` of every bank. A direct run's value *i* is at index *i*.
A delta run's signed delta ``v[i] - v[i-1]`` for *i* >= 2 is at index *i*. Short repeats
and fixed-delta runs use no buffer.

A patched-base run is parsed like a direct run behind its 4-byte header and base, and its
differences go into the buffer unchanged. The patch list follows the data. It is
extracted 16 entries per cycle at up to 40 bits per entry (640 bits from the window), and
8 per cycle for 48- to 64-bit entries, so that a list of 31 entries of up to 40 bits takes
two cycles. A four-stage pipeline beside the unpacker splits each entry into gap and
patch, resolves fillers into absolute indices with running prefix sums, numbers the
patched entries in index order and shifts each patch left by the run's width. It checks
``HDR_PB_INDEX`` and ``HDR_PB_FILLER`` and writes the entries into the patch table of the
run's half in hw_dec. A run with an empty list still takes one step, which clears the
table. The half counts as written after the last list step, not after the last data
step. The parser reports its own faults and ends a job only when no list is in flight,
so that a list fault of an earlier run always wins.

Run commands (``rc_*``) carry the slot, type, length (1 to 512), buffer half, first value
(short-repeat value, delta base value, patched base as a 64-bit two's-complement value),
delta base, the fixed-delta flag, the offsets of
the run header for error reports, and ``rc_eoj`` for the end of job (with the stream and
decoded lengths as offsets). A command that uses a half is issued once the half is fully
written. hw_dec reads group *g* of half *h* with ``rb_rd_en``, ``rb_rd_half`` and
``rb_rd_group`` and gets ``rb_rd_data`` (16 x 64 bits) one cycle later. It returns the
half with ``rb_release`` / ``rb_release_half`` with its last read. hw_hdr can give the half
to the next run in that cycle, because the run's first write lands two cycles later.

hw_hdr writes patch lists into hw_dec on the ``pt_wr_*`` port, one step per cycle with no
handshake. A write is made only to a half that hw_hdr holds and has not yet issued.

Every output of hw_hdr is driven from a flop. The ``sb`` beat and the run commands pass
through two-entry register slices, so ``sb_ready`` and ``rc_valid`` never depend on
``job_kill`` or ``rc_ready`` in the same cycle. A command of a slot whose kill has just
been raised can still be offered for one cycle, and hw_dec drops it. A command can enter its
slice in the cycle before the last write to its half at the earliest, so hw_dec reads the
half no earlier than the cycle after that write. A list step of a slot killed in the
cycle of its write is still sent. Its half is freed by the kill, and the next run that
uses the half clears the table with its first step.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``pt_wr_valid``
     - 1
     - one list step of a run
   * - ``pt_wr_half``
     - 1
     - buffer half of the run
   * - ``pt_wr_clear``
     - 1
     - first step of the run's list, clears the half's group masks
   * - ``pt_wr_lanes``
     - 16
     - lanes that hold a patch, fillers excluded
   * - ``pt_wr_ordinal``
     - 16 x 5
     - number of the patch in index order within the run
   * - ``pt_wr_index``
     - 16 x 9
     - value index of the patch in the run
   * - ``pt_wr_value``
     - 16 x 64
     - ``patch << width`` modulo 2^64

Decode lanes (hw_dec)
---------------------

hw_dec expands short repeats, passes direct values and sums delta runs through a 16-lane
partial-sum tree in four pipelined levels with one running-sum register, all modulo 2^64.
Patched runs add their patches on the buffer read path. Because the indices of a list
rise strictly, the patches of one group are consecutive in the list. For each half hw_dec
holds the list in ordinal order, the shifted patch and its index for entries 0 to 30.
A write step compacts its patched lanes in one cycle and turns them onto the banks of their
ordinals in the next, so every entry is written in place without comparing ordinals. In the read cycle a window
of 16 entries is read from the group's first ordinal, which is a running count of the
patches of earlier groups because groups are read in order from 0. The entries of the
window whose index falls in the group are its patches and their number gives the next
group's first ordinal. In the next cycle the window is turned to start at lane 0 and a
four-level expansion network, the compactor run backwards, moves each patch up to the lane
of its index. Each patched lane ORs its patch into the difference, and the running-sum
stage adds the base, so every patch of a group is applied in the same cycle.

For layout, hw_dec is divided at existing pipeline registers, so that each part is timed
from flops or ports to flops or ports. The write compactor (``hw_dec_patch_pack``), the
patch table (``hw_dec_patch``), the patch merge with the lane inputs (``hw_dec_merge``),
each tree level (``hw_dec_delta_level``) and the running sum (``hw_dec_delta_run``) are
separate modules.

hw_dec checks each value against the output width, counts values against the job's count,
and drops the value whose index equals the count and all after it. Values leave on
``dv_*``: up to 16 per cycle in lanes 0 to ``dv_count - 1``, with ``dv_row`` the index of
lane 0. The end of job is a token with ``dv_eoj`` set and ``dv_row`` equal to the number
of values delivered.

Run commands enter a two-entry register slice whose head is the command being issued, and
values leave on ``dv_*`` through another, so that ``rc_ready`` and ``dv_valid`` come from
flops. A killed command behind a live one in the command slice waits until the live one
is taken, so its teardown depends on the earlier job moving. A token of a killed job that is already in the output slice is still presented and
is discarded by hw_flt. The buffer read and the release are registered after the issue,
which adds one pipeline stage but keeps the reads of consecutive groups and halves back to
back.

Filter and packer (hw_flt)
--------------------------

hw_flt packs the selected values of each ``dv`` token at the job's width into 512-bit
beats (``ob_*``): ``ob_bytes`` is 64 except for the job's last beat. The end of job is a
token with ``ob_eoj`` set, no bytes, ``ob_values`` the values decoded and ``ob_rows`` the
rows selected. Bitmap beats (``bb_*``) carry 64 bitmap bytes, fewer in the last beat, and
a ``bb_eoj`` token. In filter mode none no bitmap beat is produced.

Writers and records
-------------------

Both writers take their beats through a two-entry register slice, so ``ob_ready`` and
``bb_ready`` come from flops, and a beat held in a slice counts in ``wr_busy`` of its slot.
The output writer gathers a job's beats into 32-beat bursts in a 4 KiB buffer of two
halves, cuts bursts at 4 KiB boundaries and at the job's end, clips every beat's strobes
to the output window, and raises ``OUT_OVERFLOW`` when a beat would pass the capacity.
Beats that lie wholly past the window are counted and dropped, so no burst reaches past
the window while the kill that follows the error is on its way. A burst's AW is issued
only when its data is complete. At most 8 bursts are outstanding. A draining half takes
the next beat in the cycle of its last read, so the two halves keep one beat per cycle. A
half that holds a one-beat burst is freed first, because its last read is at the index that
the new beat writes.
Write beats read from the buffers pass a three-entry queue and a data register, which
drives the W channel from flops.
The bitmap writer has its own 1 KiB buffer and issues 8-beat bursts. When a job's
``ob_eoj`` (and ``bb_eoj`` when a bitmap is written) has passed and every B response of
the job has arrived, the job table latches the final status. The record writer then
writes the oldest job's record, and the slot and ring slot are freed on its B response.
