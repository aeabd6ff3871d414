Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through it and reported the faults they could show. A second reading of the
plan against the requirements added cases S1 to S5. Each row gives the failing case, its
severity, the fix now in the design or the reason for none, and the test or run that
covers it. Whether each named test passes at present is in the README's results and
known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Run-buffer halves as 512 x 64-bit RAMs give one value per cycle, and a 1,024-bit
       word cannot take the 8 values of wide runs or deltas that start at index 2.
     - high
     - 16 banks by value index mod 16, each a 1R1W 64 x 64 register file holding both
       halves.
     - ``make rate``: ``test_rate_direct_w32``, ``_w64``, ``test_rate_delta_w32``, ``_w64``
   * - R2
     - A zlib job with an empty stream and count 0 produces no order-queue entry and
       never ends, so every later record waits.
     - high
     - hw_chk pushes an end-of-job entry for every job.
     - ``test_stream.test_empty_streams``
   * - R3
     - A 256 KiB stored chunk behind compressed chunks fills the staging pool through the
       bypass and stalls the engines.
     - medium
     - A producer whose chunk is not the head holds at most 32 pages of it.
     - ``dv/unit/stg`` ``test_page_cap``; ``test_random.test_random_big_chunks``
   * - R4
     - Short repeats of count 10 at 64-bit output need 80 bytes per run against a 64-byte
       port.
     - medium
     - Target measured at 8, 16 and 32 bits; at 64 bits the port limit
       ``min(1, 8/c)`` is stated and reported against.
     - ``make rate``: ``test_rate_repeat_w8`` to ``_w64``
   * - R5
     - In predicate mode the bitmap either takes an output buffer half or goes out in
       single beats, past the write limit.
     - medium
     - Separate 1 KiB bitmap buffer with 8-beat bursts.
     - ``make rate``: ``test_rate_predicate_w32``, ``_w64``
   * - R6
     - An abort of a job whose record write is in flight writes a second record, and a
       record BRESP error loops or kills the next job in the slot.
     - high
     - Final status latched, slot retiring, aborts ignored and flagged, sticky
       ``GLOBAL_ERR`` for a failed record write.
     - ``test_abort.test_abort_record_window``, ``test_jobs.test_bresp_error_record``
   * - R7
     - Excess values in a bitmap mode need bitmap-in bits past ``ceil(count/8)`` bytes:
       the reader stalls or reads outside its window.
     - high
     - Count error on the value whose index equals the count, later values dropped,
       bitmap-in bounded before AR.
     - ``test_stream.test_count_over``, ``test_filter_modes.test_filter_excess_values``
   * - R8
     - Reset in mid-traffic leaves stale R beats and B responses that corrupt the next
       job.
     - high
     - The block is reset together with its AXI fabric and register bus, or after
       abort-all reports idle.
     - ``test_abort.test_reset_mid_traffic``, ``test_random.test_random_reset``
   * - R9
     - A bitmap-in read of the next job passes the previous job's outstanding bitmap
       writes.
     - medium
     - Bitmap-in reads of a job wait for every earlier job's B responses.
     - ``test_filter_modes.test_filter_refine_chain``
   * - R10
     - A Deflate table read through a registered RAM output puts two registers in the
       symbol loop and halves the inflate rate.
     - high
     - The table RAM address register is the only register in the loop.
     - ``make -C syn unit TOP=hw_inf_engine`` (met at 3.0 ns); ``make -C dv/unit/inf rate``
   * - R11
     - Patched-base runs at 32-bit output with a late patch list and a stalling merge cost
       about 35.3 cycles.
     - medium
     - Patch list unpacked 16 entries per cycle, fillers resolved in the same pass,
       every patch of a group merged in one cycle.
     - ``make rate``: ``test_rate_patched_w32``; ``dv/unit/hdr`` ``test_patched_throughput``
   * - R12
     - An engine input FIFO of one burst idles about 170 cycles per KiB.
     - low
     - About 4.5 KiB per engine with an input FIFO of at least two bursts.
     - ``make -C dv/unit/inf rate`` (150-cycle read latency); ``make rate``:
       ``test_rate_inflate`` at the top level
   * - S1
     - A BRESP error on a job's last output burst arrives after its end of job, and the
       record says done although data never reached memory.
     - high
     - The abort cutoff stays at the end of job, but the final status is latched only
       after the last output and bitmap B response, and a BRESP error before that turns
       the job into ``BUS_WRITE``.
     - ``test_jobs.test_bresp_error_last_burst``
   * - S2
     - Aborts miss descriptors still in the ring, which then run after abort-all and write
       into freed buffers, and an index can name two jobs.
     - high
     - Both aborts cover handed-over slots that are not yet fetched, which retire with
       aborted records in order. A ring slot returns to software only when its record
       completes (``RING_DONE``).
     - ``test_abort.test_abort_queued``, ``test_abort.test_abort_all``
   * - S3
     - Predicate mode always writes a bitmap, and a descriptor with an unused bitmap
       address of 0 writes 125,000 bytes from address 0.
     - high
     - Descriptor bit 13 enables the bitmap in predicate mode. Predicate AND bitmap mode
       always writes.
     - ``test_filter_modes.test_filter_bitmaps``
   * - S4
     - Two patch entries that resolve to one index are accepted with no defined result.
     - medium
     - ``HDR_PB_INDEX`` for a patched index that is not above the previous one.
     - ``test_patched_base.test_patched_faults_each``, ``dv/unit/hdr`` ``test_patched_errors``
   * - S5
     - Patch entries of 35 to 40 bits take four cycles for 25 entries at 512 bits per
       cycle, 36 cycles per run, below 0.9 beats per cycle.
     - medium
     - Patch-list extraction sized for 16 entries of up to 40 bits (640 bits) per cycle.
     - ``dv/unit/hdr`` ``test_patched_throughput``

The reviewers also worked the head reserve with an empty pool, the landing-slot shares,
engine reuse right after a kill, the 4,000-cycle recovery budget, the output window
exactly full and the builds without inflate or filter, and found a working path in each.
