Headwater-ORC implementation
============================

The block is synthesized and laid out with the stock OpenROAD flow on the ASAP7 PDK at a
3.0 ns clock. ``make synth`` synthesizes the full design at its default parameters, and
``make pnr`` lays out the design in partitions, each a module of one unit laid out as its
own top. Both read ``syn/config.mk`` and ``syn/constraint.sdc``. ``make gate`` simulates
the synthesized netlist. None of these targets runs in CI.

Synthesis
---------

Synthesis is hierarchical, with Yosys reading the RTL through slang. Every array of 4,096
bits or more is built from the platform's fakeram and fakeregfile macros through the RAM
wrappers in ``rtl/lib``. Submodules are named by instance, and the flow flattens the
smaller ones into their parent.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
   * - ``SYNTH_ARGS``
     - ``-noabc``
   * - ``SYNTH_HIERARCHICAL``, ``SYNTH_OPT_HIER``
     - 1
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 8,192
   * - ``MACRO_PLACE_HALO``
     - 2 2

The memory limit is raised from 4,096 to 8,192 bits, because two flop arrays outside the
RAM wrappers are larger than 4,096 bits: the chunk walker's line FIFO and the staging
output line FIFO.

The design is timed after synthesis at the slow corner on data pins only, because the
reset net is not buffered before placement. The RTL before the writer buffer's beat drop
(the only change since) gives 1,322,323 cells and 343 macros, and every one of its 206,745 endpoints meets 3.0 ns. The worst path lies in the
inflate decoder's bit window, from ``u_decode/win_q`` through the code-length stage back to
``win_q`` (+681.6 ps). The run took 86 minutes with a peak of 7.0 GB, most of it in ABC,
which maps each of the eight engines' modules on its own.

The cells, macros and slack of each unit are given in *Headwater-ORC*, section Results.
The largest submodules of each unit in that run were these:

.. list-table::
   :header-rows: 1

   * - Unit
     - Largest submodules (cells)
   * - hw_job
     - ``u_wr.u_wmux`` 14,887, ``u_rd.u_land.u_outq`` 12,131, ``u_wr.u_ob_slice`` 5,219
   * - hw_chk
     - two line FIFOs of 21,452
   * - hw_inf
     - eight engines of 74,310, each with ``u_decode`` 35,793, ``u_line`` 16,223 and
       ``u_copy`` 13,763
   * - hw_stg
     - ``u_out.u_line_fifo`` 22,980, ``u_page.u_free_list`` 11,338, ``u_oq.u_hdr_ram`` 10,810
   * - hw_hdr
     - ``u_window`` 64,666, ``u_patch`` 49,101, ``u_unpack`` 26,421
   * - hw_dec
     - ``u_patch`` 37,981, ``u_merge`` 25,653, ``u_patch_pack`` 13,433
   * - hw_flt
     - ``u_sel.u_pick`` slice 9,619, ``u_compact.u_packed`` slice 9,467, ``u_bmo.u_beat``
       slice 4,650

Two earlier runs were made on older RTL. The first, before the register slices were
added, gave 1,463,486 cells and a worst slack of +751.9 ps, with its worst path across
units on the kill chain from the job table through hw_flt into hw_dec's output queue
(+780.0 ps). The register slices remove every such path, and ``make elab`` finds no unit
input that reaches a unit output through logic. The second gave 1,391,060 cells and
+719.9 ps, before the staging writer's award register replaced the nine producer slices
(``hw_skid``, 1,033 bits each) and before hw_dec and hw_chk were divided into their
partition modules.

hw_dec modules
~~~~~~~~~~~~~~

Before hw_dec was divided for layout, its whole patch path took 28,370 cells in a flat
Yosys ``synth -noabc`` (177,492 before the patch table was rebuilt), and in the flow it
formed one submodule of 70,809 cells. hw_dec is now divided at its pipeline registers.
Each module was synthesized on its own with
``make -C syn unit TOP=<module> PARAMS='<parameters>'`` and timed against the port
budget. The modules that carry the tree's side fields were given ``META_W=146``, the width
in hw_dec, and each tree level was run with its ``LEVEL``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
     - Cells
     - Worst slack (ps)
   * - hw_dec_patch_pack
     - write compactor and step registers
     - 13,462
     - +905.5
   * - hw_dec_patch
     - write turn, patch table and window read
     - 37,964
     - +1,167.6
   * - hw_dec_merge
     - window turn, spread, patch merge and lane inputs
     - 25,745
     - +678.1
   * - hw_dec_delta_level, ``LEVEL=0``
     - tree level 1
     - 13,305
     - +1,389.4
   * - hw_dec_delta_level, ``LEVEL=1``
     - tree level 2
     - 12,511
     - +1,363.7
   * - hw_dec_delta_level, ``LEVEL=2``
     - tree level 3
     - 11,724
     - +1,272.7
   * - hw_dec_delta_level, ``LEVEL=3``
     - tree level 4
     - 11,645
     - +1,379.9
   * - hw_dec_delta_run
     - running sum
     - 11,319
     - +1,026.7

Port budgets
------------

Every join between two partitions is given one arrival time, set in ``syn/constraint.sdc``.
The driver's output must arrive by then and the receiver's input assumes it, so the two
budgets add up to the 3,000 ps period and every join composes at the slow corner. At the
fast corner every output must arrive no earlier than 20 ps, which is the credit every input
takes for hold. A flop's clock-to-output delay at the BC corner is above 30 ps, so an output
that comes straight from a flop meets it without hold cells.

.. list-table::
   :header-rows: 1

   * - Join
     - Input delay (ps)
     - Output delay (ps)
   * - ordinary, maximum
     - 1,500
     - 1,500
   * - early, maximum
     - 600
     - 2,400
   * - every join, minimum
     - 20
     - -20

The early joins are ``job_kill``, which comes straight from the kill register of
``hw_job_slots`` into every partition, and the joins that the chunk walker (``hw_chk_walk``)
passes to its outputs within the same cycle: ``bt_valid`` and ``bt_tag`` from ``hw_chk_rd``,
``pk_credit_ok`` and ``pk_rot_busy`` from ``hw_chk_pack``, and ``inf_idle`` from a register
in the top file of hw_inf. ``rq_discard`` is early as well, because ``hw_chk_rd`` passes it to
``rd_data_ready``. The six walker outputs that are logic on these inputs (``bt_pop``,
``fr_valid``, ``rq_start``, ``rq_flush``, ``rq_redirect`` and ``pk_close``) are ordinary
joins. ``job_kill_next`` is an ordinary join with logic on both sides.

Any other path from an input to an output of a partition has no share of the period left. In
the partition's own run it is held to 1,000 ps between its ports, and the whole chain is
timed in the full-design synthesis, where the joined netlist has no port budget. That check
is made before layout only.

Every input is driven by a ``BUFx2_ASAP7_75t_R`` and every output carries 5 fF. The budgets
are taken from the clock as it arrives at the partition's registers, with the clock pin of
one register as the reference, so a port is timed as if a flop of a neighbouring partition
on the same balanced clock tree drove or took it. Before the clock tree is built that arrival
is zero. ``make -C syn ports TOP=<module>`` reports the port paths of a unit synthesis
against the budget at the slow corner, and its worst register-to-register paths.

Partitions
----------

A partition is one module of a unit, laid out as its own top at its default size or with
the parameters given in the list of ``syn/Makefile``, which also sets its core
utilization. The aim is a
partition of at most 40,000 cells. The core utilization is set from the port count, so
that the pins of a partition with many ports fit along the die edge.

.. list-table::
   :header-rows: 1

   * - Partition
     - Module
     - Utilization (%)
     - Contents
   * - ``inf_decode``
     - hw_inf_decode
     - 40
     - symbol loop of one engine: bit window, code-length and Huffman table build and
       lookup, with nine fakeregfile table macros, and the command register
   * - ``inf_copy``
     - hw_inf_copy
     - 40
     - history copy of one engine, with its 32 KiB history in four fakeram macros
   * - ``chk_walk``
     - hw_chk_walk
     - 35
     - chunk walker: headers, limit checks, ticket and bypass dispatch
   * - ``stg_page``
     - hw_stg_page
     - 40
     - page manager
   * - ``stg_oq``
     - hw_stg_oq
     - 40
     - order queue
   * - ``stg_ecc``
     - hw_stg_ecc
     - 22
     - SECDED encode and decode of a 128-byte line, sixteen (72,64) words
   * - ``hdr_parse``
     - hw_hdr_parse
     - 20
     - run header parser: short-repeat, direct, patched-base and delta headers, varints
   * - ``hdr_unpack``
     - hw_hdr_unpack
     - 40
     - unpacker
   * - ``dec_delta0``
     - hw_dec_delta_level, ``LEVEL=0``, ``META_W=146``
     - 7
     - first level of the 16-lane delta tree, 64-bit adds
   * - ``dec_run``
     - hw_dec_delta_run, ``META_W=146``
     - 17
     - running sum
   * - ``dec_merge``
     - hw_dec_merge, ``META_W=146``
     - 16
     - patch merge and lane inputs
   * - ``flt_sel``
     - hw_flt_sel
     - 23
     - predicate on 16 lanes (two signed or unsigned 64-bit compares each), selection
       bitmap words, selection slice
   * - ``flt_compact``
     - hw_flt_compact
     - 38
     - compactor
   * - ``flt_pack``
     - hw_flt_pack
     - 30
     - packer
   * - ``job_rd_req``
     - hw_job_rd_req
     - 40
     - read streamer requests
   * - ``job_rd_land``
     - hw_job_rd_land
     - 40
     - read streamer landing buffer and delivery
   * - ``job_config``
     - hw_job_config
     - 10
     - per-slot descriptor fields
   * - ``job_slots``
     - hw_job_slots
     - 25
     - slot state, job start, records, errors, aborts and kills
   * - ``job_wr``
     - hw_job_wr
     - 30
     - writers

Three submodules of the full synthesis are above the 40,000-cell aim: hw_hdr's window
(65,691) and patch list (49,253), and one inflate engine as a whole (74,136). The hardest
logic of hw_hdr (parser and unpacker) and of an engine (decoder 35,773 and history copy
13,524 cells in unit syntheses) lies in modules below them, and those modules are the
partitions.

``rtl/hw_orc.v`` (615 lines without blank and comment lines) and ``rtl/job/hw_job.v``
(604) sit at the 600-line split guideline, because they hold the instance wiring of their
units. The job table was divided into ``hw_job_config`` and ``hw_job_slots``, which
exchange only the allocated slot and the codec flag, both from flops. The chunk walker
was taken out of hw_chk as a partition, and six of its outputs (``bt_pop``, ``fr_valid``,
``rq_start``, ``rq_flush``, ``rq_redirect``, ``pk_close``) are logic on its inputs, as they
were inside hw_chk. Their inputs are early joins (see Port budgets).

Layout
------

``make pnr`` lays out the partitions one at a time through detailed routing and the
flow's final report, then prints one table of all of them. ``make -C syn pnr-<partition>``
lays out one partition, and ``make -C syn pnr-report`` prints the table. The flow repairs
setup and hold at both corners. After routing each partition is timed at the WC (slow) and
BC (fast) corners at 3.0 ns with OpenRCX parasitics.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - ``CORNERS``
     - WC BC
   * - ``CORE_UTILIZATION``
     - per partition, 40 by default
   * - ``PLACE_DENSITY``
     - 0.55
   * - ``GPL_TIMING_DRIVEN``
     - 0
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps, 40 ps for hw_inf_copy
   * - ``SETUP_SLACK_MARGIN``
     - 0

Global placement is not timing-driven, to save run time. Timing is still repaired after
clock tree synthesis and after global routing.

``syn/pnr_report.py`` reads the reports of every partition and fails on a missing report
or section, a line it cannot parse, a negative setup or hold slack, a routing violation or
an unrouted net.

Results
~~~~~~~

Fifteen of the 19 partitions are laid out, and their figures are given in *Headwater-ORC*,
section Results. Every one of them has every net routed and no routing violation at the
end of detailed routing, and meets setup and hold at both corners. Cells and cell area
include the buffers, hold cells and clock tree that the flow adds. The minutes are the
flow's own run time on the shared 8-core machine, most of it in detailed routing, and
range from 20 to 164 a partition. ``flt_sel`` and ``inf_decode`` ran beside simulation
and CI runs, and their detailed routing took 80 and 77 minutes, with a peak of 16.6 GB for
``inf_decode``.

The tightest setup paths are the bitmap-reader handshake ``bmi_done`` of ``flt_sel``, an
output against its 900 ps budget (+15.2 ps), and a table macro's read address in
``inf_decode`` (+46.1 ps).

In its first layout ``inf_copy`` missed hold at the BC corner by 12.3 ps on a write-data
pin of a history macro after routing, because the hold repair ran before routing, on
estimated wires, with a 10 ps margin. With the 40 ps margin that ``syn/config.mk`` now
gives hw_inf_copy the partition meets hold at +14.9 ps. That layout ran with four threads
beside another layout, a CI run and simulation, and its detailed routing left 7,848,
2,078, 2,137, 200 and 2 violations after its first five iterations before it converged.

``stg_ecc`` was laid out again on the present RTL, whose corrected-word count and its slot
are reset. ``stg_oq`` and ``flt_compact`` resumed detailed routing from the global routes
kept from their earlier, stopped attempts, with the RTL unchanged since. ``stg_oq`` left
1,407 and 4,449 violations part-way through its first two iterations, ran with seven threads
beside ``flt_compact`` (four threads, a peak of 8.3 GB) and two placements, and peaked at
10.4 GB. ``hdr_parse`` was laid out again on the present RTL, whose parser resets the first value
of a run and its sign, with the settings of the other partitions. Its first layout, with
port budgets taken from the ideal clock edge, timing-driven global placement and 20%
utilization given on the command line, had given +232.4 ps of setup slack at the slow
corner and +27.0 ps of hold.

Partitions not laid out
~~~~~~~~~~~~~~~~~~~~~~~

Four partitions are not laid out: ``hdr_unpack``, ``dec_merge``, ``flt_pack`` and
``job_rd_land``. hw_job has its job table, read requester and writers laid out but not its
landing buffer, hw_flt its predicate and compactor but not its packer, hw_hdr its parser
but not its unpacker, and hw_dec its delta tree and running sum but not its patch merge.
In the full synthesis every path through these modules meets 3.0 ns at the slow corner,
on data pins and without the port budget, and each of them meets its port budget in its
own unit synthesis (below).

``job_rd_land`` was stopped in detailed routing at 12 GB, because beside the ``inf_copy``
layout it left the machine without memory. ``dec_merge`` left 11,672 violations after its
first iteration and 4,083 at 90% of its second, at a peak of 13.7 GB, and was stopped so
that smaller partitions could route. Both builds hold their global route, so that detailed
routing can resume from it. ``hdr_unpack`` left 16,944 violations after the first
iteration of its detailed route, which took 55 minutes with four threads, and was stopped
in the second at 11.3 GB, so that ``flt_pack`` and ``job_wr`` could route. ``flt_pack``
was then stopped at 90% of its first iteration with 15,464 violations, at 13.3 GB with seven
threads, when it and ``job_wr`` left the machine with 2 GB free. Their global routes are
kept as well. Both counts are about twice that of ``stg_oq`` at the same point, so a lower
utilization is the first thing to try on their next runs.

``job_wr``, on the present RTL with the writer buffer's beat drop, routed with four threads
at a peak of 14.8 GB, from 10,101 violations after its first iteration to 1,180, 646 and
none, and meets timing at both corners. ``stg_page``, ``hdr_parse``, ``stg_oq``,
``flt_compact``, ``stg_ecc`` and ``job_wr`` ran the flow steps of ``make -C syn
pnr-<partition>`` with the same settings, but with detailed routing started as its own
step, so that only one or two detailed routes held their memory at a time.

Before their layout, hw_stg_oq, hw_hdr_unpack, hw_dec_merge (``META_W=146``),
hw_flt_compact, hw_flt_pack and hw_job_wr were synthesized on their own with
``make -C syn unit`` and timed with ``make -C syn ports`` at the slow corner, as were
hw_hdr_parse and hw_stg_ecc, whose RTL had changed since their first layout. Every path
meets its budget, so no RTL was changed for these layouts. The tightest port path runs from
``win_count`` through the header decode of hw_hdr_parse to ``win_consume`` (+494.7 ps),
and the tightest register-to-register path ends at the state register of the bitmap
buffer in hw_job_wr (+1,552.0 ps). The cell area of hw_job_wr includes its 22 fakeregfile
macros.

.. list-table::
   :header-rows: 1

   * - Partition
     - Cells
     - Cell area (um²)
     - Register to register (ps)
     - Worst port path (ps)
     - Port path
   * - ``stg_oq``
     - 27,745
     - 3,792
     - +2,290.7
     - +733.6
     - ``job_kill`` to ``oq_slot_busy_next``
   * - ``hdr_unpack``
     - 28,688
     - 3,323
     - +2,337.8
     - +966.7
     - ``job_kill`` to ``wr_en``
   * - ``dec_merge``
     - 25,745
     - 2,968
     - +2,822.1
     - +678.1
     - ``patch_shift_s2`` to the ``lane_data_s3`` register
   * - ``flt_compact``
     - 21,345
     - 2,815
     - +2,395.2
     - +887.2
     - ``job_kill`` to ``sl_ready``
   * - ``flt_pack``
     - 32,594
     - 4,179
     - +2,190.5
     - +826.5
     - ``job_kill`` to ``pk_ready``
   * - ``job_wr``
     - 33,462
     - 7,876
     - +1,552.0
     - +734.1
     - ``job_kill`` to ``rec_ready``
   * - ``hdr_parse``
     - 4,933
     - 588
     - +2,203.7
     - +494.7
     - ``win_count`` to ``win_consume``
   * - ``stg_ecc``
     - 14,962
     - 2,259
     - +2,335.2
     - +1,482.4
     - the ``ecc_pending_q`` register to ``ecc_slot_busy_next``

Every worst port path except those of ``dec_merge`` and ``stg_ecc`` runs from an input to
an output through logic, within the 1,200 ps that the two budgets leave. The ``job_wr`` row
is from the present RTL, in which the writer buffer drops beats that lie wholly past the
output window. That change came after ``make synth`` and ``make gate``, and it is the only
RTL change since them.

Gate level
----------

``make gate`` simulates the netlist of ``make synth`` in Icarus Verilog with the flow's
ASAP7 cell models and the macro models of ``rtl/lib/macros``. The netlist preparation,
and the tests are described in *Gate-level checks*. Neither Icarus nor
Verilator compiled the 1.39 million cell instances of the earlier netlist within 8 GB, so every cell is replaced
by the logic of its own model before compilation. ``make -C dv/gate cells`` checks each
replacement against its model on every input of 0, 1 and x.

Each test loads the compiled netlist in about 60 s and then simulates two to three cycles
per second on an idle machine and under one beside layouts. Compiling each netlist build takes about
three minutes and 5.2 GB. CI does not run ``make gate``, because CI runs no synthesis.

Full netlist
~~~~~~~~~~~~

The netlist of that RTL (1,322,323 cells) passes every test of ``make gate``. The
run took 154 minutes on the shared 8-core machine beside two or three layouts and
a CI run, with a peak of 5.2 GB while compiling and 1.5 GB while simulating.

.. list-table::
   :header-rows: 1

   * - Test
     - Start
     - Result
     - Simulated cycles
     - Run time (s)
   * - ``test_gate_reset``
     - all x
     - passed
     - 416
     - 290
   * - ``test_gate_jobs``
     - all x
     - passed, 59 write beats
     - about 3,020
     - 2,431
   * - ``test_gate_four_jobs``
     - all x
     - passed, 64 write beats
     - about 3,030
     - 2,052
   * - ``test_gate_jobs_known_start``
     - 0 or 1, seed 1
     - passed, 59 write beats
     - about 3,010
     - 3,982

In both jobs tests from x no write data byte was x, including the bytes whose strobe is
low. On the earlier netlist both tests failed from x, with the first output burst written
with nearly every data bit x. That x entered at the packer's offset register through the
unreset widths of job slots that had never held a job. In the hw_flt netlist the packer's
row count also met x-pessimism of a single OA21x2 cell. The slot fields, the row count and
the other flops traced in the unit netlists below are now reset.

While no beat is offered, ``m_axi_wlast`` and the write data bytes whose strobe is low
can be x, because the write FIFO storage has no reset. AXI allows this, but a strict checker
downstream could flag it.

Unit netlists
~~~~~~~~~~~~~

``make -C dv/gate unit UNIT=<module>`` runs the two jobs tests with one unit from the
netlist of ``make -C syn unit`` and the rest of hw_orc in RTL, which compiles in under a
minute. Chosen flops can start at 0 or 1, and the unit's nets can be dumped. hw_dec and
hw_job pass both tests from an all-x start, hw_job also after the job table was divided and
again on the present RTL, with the writer buffer's beat drop (158 s and 105 s).

hw_flt, hw_chk and hw_stg first failed from x, each traced to x-pessimism of single cells
on unreset flops: the compactor's token count, read by the packer's row count through an
OA21x2 cell, bits 12 and 32 of the read requester's address, and the corrected-word count
of the SECDED stage with its slot. These flops are control state and are now reset, and
all three units pass both tests from an all-x start. The traced cells are listed in
*Gate-level checks*.

hw_hdr
   ``test_gate_four_jobs`` first failed when no record arrived within 20,000 cycles. The
   first short repeat of slot 0 reached hw_dec with three bits of its value x, and hw_dec
   then stopped taking run commands. Two of those bits were traced to the parser's command
   mux, which combines each bit of the unreset first value of a delta run with its own
   inverse (x-pessimism). The cone of the third was too large to decide. That first value
   and its sign (65 flops) are now reset, and both tests pass from an all-x start.
