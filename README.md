# Headwater-ORC

Headwater-ORC is a column-scan offload engine for ORC integer streams, for the controller
of a computational-storage SSD. Software places a descriptor in an on-chip ring. The block
reads the stream over one 512-bit AXI4 manager port, removes the ORC compression framing,
decodes the RLEv2 runs 16 values per cycle, packs the values at the job's output width,
writes them to the output window and finishes each job with a 64-byte completion record.
A bad stream ends its own job with an error code and offset. The RTL is Verilog-2005 for
one clock of 333 MHz on ASAP7. This is release 1.0.

```
 AXI4-Lite ──> hw_job: registers, 16-slot ring, fetch and check, job table, records
                 │ job start                       ▲ errors, busy, kill
                 ▼                                 │
 AXI4 rd <──> hw_job read streamer (16 KiB landing buffer, 16 bursts in flight)
                 │
               hw_chk: chunk headers ──stored bodies──> hw_stg <──lines── hw_inf (8 engines)
                 │ compressed chunks ─────────────────────────────────────────^
                                                          │ in-order byte stream per job
                                                          ▼
                                                       hw_hdr: run headers, varints,
                                                       unpack 16 lanes, run buffer
                                                          ▼
                                                       hw_dec: short repeat, direct,
                                                       delta tree, width and count checks
                                                          ▼
                                                       hw_flt: packer into 512-bit beats
                                                          ▼
 AXI4 wr <─── hw_job writers: output (32-beat bursts), bitmap (8-beat bursts), records
```

## Documents

- `doc/interface.rst`: ports, registers, ring, descriptor, record, error codes, aborts,
  reset. Verification works from this document.
- `doc/architecture.rst`: units and the interfaces between them.
- `doc/verification.rst`: test plan and cover points.
- `doc/design_review.rst`: the review of the plan and what covers each finding.
- `sw/hw_orc_regs.h`: register and descriptor definitions for software.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible, Python 3.11 with
cocotb 2.1 and cocotbext-axi 0.1.28, SymbiYosys and eqy. `.ci/run` installs the Python
packages and runs the test command:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build, Verible format check |
| `make elab` | Yosys elaboration of each build, no latch, loop, undriven or multiply driven net; every unit checked for an input that reaches an output through logic |
| `make test` | model self-tests, unit testbenches (hw_stg, hw_hdr, hw_inf), top-level cocotb regression in four builds, with coverage instrumentation |
| `make coverage` | line and branch coverage of `rtl/` per unit and the test plan's cover points, merged from the runs of `make test` (at least 90% in every figure, every cover point hit) |
| `make formal` | SymbiYosys proofs of staging pages, the job table and ring, the read streamer's landing buffer and the inflate history writes |
| `make mutants` | planted-fault runs of `dv/mutants/mutants.tsv` |
| `make rate` | decoder, inflate, recovery and abort-all figures under the target conditions (outside CI) |
| `make synth` | Yosys and timing at 3.0 ns through the OpenROAD flow at ASAP7 (outside CI) |
| `make pnr` | placement and routing of each partition listed in `syn/Makefile` at both corners, and the table of their results (outside CI, 20 to 47 minutes a partition here) |
| `make gate` | reset from x, jobs from x and from a known start on the netlist of `make synth` in Icarus, see `dv/gate/README.rst` (outside CI) |

## Features

- AXI4-Lite registers, 16-slot on-chip descriptor ring with ring ownership up to the
  record, descriptor check, four jobs in flight, records in submission order, abort of one
  job, of a queued descriptor or of all jobs, interrupt with status, enable and clear.
- Read streamer with a 16 KiB landing buffer, 16 reads in flight and class shares; output
  writer with 32-beat bursts, bitmap writer with 8-beat bursts, record writer; every window
  checked before the request; read and write response errors end their own job.
- Codec none and zlib chunk framing. Stored bodies through the bypass at 64 bytes per
  cycle, compressed chunks on eight raw-Deflate engines (stored, fixed and dynamic blocks,
  zlib's accept and reject rules).
- Staging buffer of 256 KiB in 1 KiB pages with Hsiao SECDED, per-chunk page lists, order
  queue, head reserve and a 32-page cap for producers behind the head.
- RLEv2 short repeat, direct, delta and patched base with patches applied in hardware,
  16 values per cycle, width and count checks.
- Filter modes none, predicate (two-sided, signed or unsigned), bitmap and predicate AND
  bitmap, selection and refined bitmaps, order-preserving compactor, packer at 8, 16, 32
  and 64 bits.
- Every unit output comes from a flop or a RAM. Channels whose ready would depend on the
  same cycle's valid or kill cross into the receiving unit through two-entry register
  slices (`rtl/lib/hw_skid.v`), except into staging, whose writer awards `pl_ready` a cycle
  ahead from a register.
- Build options `INF_ENABLE` and `FLT_ENABLE`; all four builds lint, elaborate and run
  their tests.

## Measured results

Cycle counts come from simulation with the memory model at 150 cycles of read latency and
150 cycles of write-response latency. The `make rate` figures were measured on the release
RTL.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| direct runs, 32-bit output | >= 0.9 beats/cycle | 0.956 | `make rate` |
| direct runs, 64-bit output | >= 0.9 beats/cycle | 0.984 | `make rate` |
| delta runs, 32-bit output | >= 0.9 beats/cycle | 0.942 | `make rate` |
| delta runs, 64-bit output | >= 0.9 beats/cycle | 0.970 | `make rate` |
| patched-base runs, 32-bit output | >= 0.9 beats/cycle | 0.901 | `make rate` |
| patched-base runs, 64-bit output | >= 0.9 beats/cycle | 0.970 | `make rate` |
| predicate, every row selected, 32 / 64-bit | reported | 0.956 / 0.984 | `make rate` |
| short repeats, 8 and 16-bit output | >= 1 run/cycle | 1.000 | `make rate` |
| short repeats, 32-bit output | >= 1 run/cycle | 0.9999 (8,041 runs in 8,042 cycles), missed by one cycle | `make rate` |
| short repeats, 64-bit output | >= 1 run/cycle | 0.955, missed: bound by the 512-bit write port | `make rate` |
| inflate at the top level, four zlib jobs, 36 chunks of up to 16 KiB, while all eight engines are busy | >= 6 bytes/cycle | 9.42 (ratio 1.67) | `make rate` |
| inflate unit alone, eight engines, 16 KiB chunks | >= 6 bytes/cycle | 8.86 (ratio 1.7) | `make -C dv/unit/inf rate` |
| failed job's record after detection | <= 4,000 cycles | 182 | `make rate` |
| abort-all to idle | <= 4,000 cycles | 591 | `make rate` |
| full design at 3.0 ns, slow corner, logic paths | slack >= 0 | met, worst +719.9 ps (RTL before this release's last changes) | `make synth` |
| laid-out partitions at 3.0 ns, WC and BC corners, setup and hold | slack >= 0, no routing violation | met in six of the seven partitions laid out, `inf_copy` misses BC hold by 12.3 ps (see Layout) | `make pnr` |

A short repeat of c 64-bit values fills c/8 beats of the 512-bit write port, so runs of
more than eight values cap the rate at min(1, 8/c) runs per cycle, 0.955 over this
stream's counts of 3 to 10. The top-level inflate figure counts the bytes that the engines
hand to staging from the first to the last cycle in which no engine is idle (the engines'
`inf_idle` flags), because the ports show when an engine starts a chunk but not when it
ends one. The output of those jobs is checked against the encoder's values.

## Coverage

Line and branch coverage of `rtl/` from `make coverage` (`dv/coverage/report.py`), merged
over the 133 top-level runs of the four builds and the three unit testbenches, in the
`.ci/run` of this release. A branch is one arm of an `if`, `case` or `?:`. The behavioural
macro models in `rtl/lib/macros` are excluded (`dv/coverage/exclusions.txt`), because they
stand in for the ASAP7 macros.

| Unit | Lines | Branches |
| --- | --- | --- |
| hw_job | 401 / 402 (99.8%) | 406 / 410 (99.0%) |
| hw_chk | 171 / 175 (97.7%) | 215 / 220 (97.7%) |
| hw_inf | 572 / 576 (99.3%) | 552 / 555 (99.5%) |
| hw_stg | 116 / 116 (100%) | 168 / 168 (100%) |
| hw_hdr | 281 / 289 (97.2%) | 263 / 266 (98.9%) |
| hw_dec | 67 / 67 (100%) | 125 / 125 (100%) |
| hw_flt | 172 / 177 (97.2%) | 163 / 168 (97.0%) |
| lib | 20 / 20 (100%) | 36 / 36 (100%) |
| top | no statement to count | no branch to count |

Every cover point of the test plan (the `*_cover` checkers in `dv/sva`) was hit. The
protocol checkers' own covers are printed beside them, and the one never hit (the spare
register of hw_inf's ticket slice) is listed under known issues without failing the
target.

## Formal proofs and planted faults

`make formal` runs SymbiYosys on small configurations of the units where simulation misses
faults most easily. Free inputs stand for the environment, and each assumption on them is
one that the interface specification or the neighbouring unit guarantees, with its reason
in a comment of the proof harness. The staging proof checks the assertions of its bound
checker in `dv/sva`, so the top-level regression checks them in simulation too. The
properties of the job table, read streamer and history copy proofs are written in their
proof harnesses, and none of their assertion names appears in a bound checker. The target
fails on any result other than PASS and prints the mode and depth of each task.

| Proof | Properties | Depth |
| --- | --- | --- |
| `dv/formal/stg` | staging page ownership at four pages, two engines and two jobs | unbounded (k-induction) |
| `dv/formal/stg`, task `progress` | a head entry with lines to read issues one within 5 cycles | unbounded (k-induction) |
| `dv/formal/job/hw_job_table.sby` | one record per accepted descriptor, in submission order, for queued, in-flight, record-time and abort-all aborts; table slots and ring entries return only at their record; a due record is issued within 6 cycles | unbounded (PDR) |
| `dv/formal/job/hw_job_rd.sby`, task `own` | a landing slot is owned by one burst at a time and every accepted read gets one; a landing-ram read is never displaced by a write; read ids name a requesting client | unbounded (k-induction) |
| `dv/formal/job/hw_job_rd.sby`, task `land` | every beat lands in its own burst's slot, in the order of the client's bursts, and the last beat of a burst is the last of its slot | unbounded (k-induction) |
| `dv/formal/job/hw_job_rd.sby`, task `deliver` | beats leave once each and after they arrived; a slot, killed or not, is freed only when all its beats are in and, if live, delivered; the output queue never overflows; a client receives the beats of each job in the order they were selected, with `rd_data_last` on the last beat of each slot; the output register holds one client's beat and never one of a killed job; a beat is dropped only for a job whose kill is high in the next cycle; a killed job's slots are marked dead in the next cycle and never selected; a job reads as idle only when none of its slots or beats remain | unbounded (k-induction) |
| `dv/formal/inf/hw_inf_copy.sby` | a history write carries the line completed in the cycle before, within the current chunk | unbounded (k-induction) |

The job table is proved with the fetch unit and the record writer as free inputs, and the
read streamer with the stream and one engine as its requesting clients and a memory model
that holds up to four bursts per read id. The read streamer's tasks are staged. Task `land`
assumes the lemmas that `own` proves, and `deliver` assumes those of both, which is sound
because each assumed lemma holds in every reachable state.

`make mutants` applies each row of `dv/mutants/mutants.tsv` to a copy of `rtl/` and runs
the row's catching tests. A test column `proof:<name>` runs `dv/formal/mutants/<name>.sby`
(a SymbiYosys miter of the product and the copy, reset together, outputs compared, proved
by PDR) or `<name>.eqy` (eqy), and the row passes when the fault cannot change the
outputs. A column `formal:<name>` runs the property proof of that name on the copy, where a
counterexample kills the fault. M09 and M17 are the two waived survivors
(`dv/mutants/known_survivors.txt`).

| Fault | Proof | Result |
| --- | --- | --- |
| M21 | `hw_dec_seq` miter, stage-two outputs compared while `op_valid_s2` is high | equivalent, unbounded |
| M22 | `hw_inf_copy` history-write property | killed |
| M27 | eqy of hw_inf_code in its literal and distance builds | equivalent |

The miter compares a stage-two field only while its valid is high, because hw_dec loads
those fields only into registers enabled by `op_valid_s2`. Registers without a reset start
at zero in both copies. M20 left the table when the patch table was rebuilt and its line
was gone, and M31 was drawn in its place with `dv/mutants/draw.py`. M02 left it when the
read streamer got its output register, and M32 was drawn in its place. Every row is run by
`make mutants` in `.ci/run`, so each release runs the whole table on its own RTL.

## Synthesis

Full design at the default parameters, hierarchical synthesis through the OpenROAD flow at
ASAP7 (`make synth`), timed at 3.0 ns at the slow corner on data pins only, because the
reset net is unbuffered before placement. Arrays of 4,096 bits or more map to the
platform's fakeram and fakeregfile macros through the RAM wrappers. Submodules are named
by instance, and the flow flattens the smaller ones into their parent. The run was made
before this release's last RTL changes (listed under known issues), which divide hw_dec and
hw_chk into more modules and register a few more outputs, and it has not been repeated.

| Unit | Cells | Macros | Worst slack (ps) | Largest submodules (cells) |
| --- | --- | --- | --- | --- |
| hw_job | 94,046 | 51 | +1,260.6 | u_wr.u_wmux 16,670, u_rd.u_land.u_outq 15,245, u_wr.u_ob_slice 5,153 |
| hw_chk | 70,544 | 0 | +1,686.0 | u_pack 36,512, u_rd 26,162 |
| hw_inf | 595,248 | 200 | +719.9 | 8 engines of 74,136, each: u_decode 35,994, u_line 16,588, u_copy 13,708 |
| hw_stg | 216,919 | 40 | +884.8 | nine producer slices of about 9,100, u_out.u_line_fifo 22,980, u_page.u_free_list 11,338 |
| hw_hdr | 152,500 | 16 | +1,072.3 | u_window 65,691, u_patch 49,253, u_unpack 25,950 |
| hw_dec | 159,576 | 24 | +1,141.4 | u_patch 70,809, u_delta 62,288, u_out_slice 9,349 |
| hw_flt | 102,019 | 12 | +1,401.0 | u_sel.u_pick slice 9,498, u_compact.u_packed slice 9,349, u_bmo.u_beat slice 4,591 |
| top level | 208 | 0 | | |
| total | 1,391,060 | 343 | +719.9 | |

Every logic path meets 3.0 ns, and no endpoint fails. The worst path is in the inflate
decoder's bit window (`u_decode/win_q` through the code-length stage back to `win_q`). A
run on the design before the register slices gave 1,463,486 cells and +751.9 ps. Its worst
path across units was the kill chain from the job table through hw_flt into hw_dec's
output queue (+780.0 ps), and hw_dec's patch table alone was 176,429 cells. The register
slices remove every such path, and `make elab` finds no unit input that reaches a unit
output through logic. Before hw_dec was divided for layout, its whole patch path took
28,370 cells in a flat Yosys `synth -noabc` (177,492 before the patch table was rebuilt),
and in the flow it formed one 70,809-cell submodule.

hw_dec is now divided at its pipeline registers into the modules below. Each module was synthesized on its own with
`make -C syn unit TOP=<module> PARAMS='<parameters>'` and timed with the 900 ps port
budget. The modules that carry the tree's side fields were given `META_W=146`, the width
in hw_dec, and each tree level was run with its `LEVEL`.

| Module | Contents | Cells | Worst slack (ps) |
| --- | --- | --- | --- |
| hw_dec_patch_pack | write compactor and step registers | 13,462 | +905.5 |
| hw_dec_patch | write turn, patch table and window read | 37,964 | +1,167.6 |
| hw_dec_merge | window turn, spread, patch merge and lane inputs | 25,745 | +678.1 |
| hw_dec_delta_level, LEVEL=0 | tree level 1 | 13,305 | +1,389.4 |
| hw_dec_delta_level, LEVEL=1 | tree level 2 | 12,511 | +1,363.7 |
| hw_dec_delta_level, LEVEL=2 | tree level 3 | 11,724 | +1,272.7 |
| hw_dec_delta_level, LEVEL=3 | tree level 4 | 11,645 | +1,379.9 |
| hw_dec_delta_run | running sum | 11,319 | +1,026.7 |

The flow's memory limit is raised to 8,192 bits in `syn/config.mk`, because two flop
arrays outside the RAM wrappers are above 4,096 bits: the chunk walker's line FIFO and the
staging output line FIFO.

## Layout

`make pnr` lays out the partitions listed in `syn/Makefile` one at a time with the stock
OpenROAD flow at ASAP7, from the same `syn/config.mk` and `syn/constraint.sdc` as
`make synth`, through detailed routing and the flow's final report. A partition is one
module of a unit, laid out as its own top at its default size or with the parameters
given in the list. Its ports carry the interface budget of the SDC: at most 900 ps and at
least 100 ps of input delay, at most 900 ps and at least 0 ps of output delay. The budget
is taken from the clock as it arrives at the partition's registers (the clock pin of one
register is the reference), so a port is timed as if a flop of a neighbouring partition
on the same balanced clock tree drove or took it. Before the clock tree is built that
arrival is zero. The core utilization of each partition is set from its port count, so
that its pins fit along the die edge. The flow repairs setup and hold at both corners,
and after routing the partition is timed at the WC (slow) and BC (fast) corners at 3.0 ns
with OpenRCX parasitics. `syn/pnr_report.py` then reads every partition's reports and
fails on a missing report or section, an unparsed line, a negative setup or hold slack, a
routing violation or an unrouted net. `make -C syn pnr-<partition>` lays out one
partition, and `make -C syn pnr-report` prints the table.

| Partition | Unit | Logic | Cells | Cell area (um²) | Die (um²) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Minutes |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `hdr_parse` (hw_hdr_parse) | hw_hdr | run header parser: short-repeat, direct, patched-base and delta headers, varints | 6,074 | 652 | 3,147 | +232.4 | +27.0 | +766.0 | +44.0 | 41 |
| `dec_delta0` (hw_dec_delta_level, `LEVEL=0`, `META_W=146`) | hw_dec | first level of the 16-lane delta tree, 64-bit adds | 18,499 | 2,005 | 24,210 | +354.3 | +97.8 | +1,264.8 | +49.7 | 37 |
| `chk_walk` (hw_chk_walk) | hw_chk | chunk walker: headers, limit checks, ticket and bypass dispatch | 9,887 | 1,080 | 2,897 | +511.5 | +85.6 | +887.2 | +38.4 | 20 |
| `inf_copy` (hw_inf_copy) | hw_inf | history copy of one engine, with its 32 KiB history in four fakeram macros | 17,937 | 15,336 | 38,672 | +431.5 | +35.9 | +859.8 | **−12.3** | 47 |
| `stg_ecc` (hw_stg_ecc) | hw_stg | SECDED encode and decode of a 128-byte line, sixteen (72,64) words | 19,104 | 2,568 | 10,648 | +1,520.0 | +84.3 | +1,806.8 | +36.0 | 24 |
| `flt_sel` (hw_flt_sel) | hw_flt | predicate on 16 lanes (two signed or unsigned 64-bit compares each), selection bitmap words, selection slice | 27,206 | 3,492 | 13,987 | +15.2 | +92.9 | +655.0 | +38.3 | 114 |
| `inf_decode` (hw_inf_decode) | hw_inf | symbol loop of one engine: bit window, code-length and Huffman table build and lookup, with nine fakeregfile table macros, and the command register | 42,789 | 7,936 | 19,149 | +46.1 | +80.1 | +1,422.4 | +26.2 | 110 |

Every partition in the table has every net routed and no routing violation at the end of
detailed routing (`make -C syn pnr-<partition>`, table from `syn/pnr_report.py`). Every
slack is met except one: in `inf_copy` a write-data pin of a history macro misses hold at
the BC corner by 12.3 ps after routing, so `make pnr` fails (see known issues). `hdr_parse`
was laid out with an earlier revision of the settings, also listed there.

Cells and cell area include the buffers, hold cells and clock tree that the flow adds.
The minutes are the flow's own run time on the shared 8-core machine, most of it detailed
routing. `flt_sel` and `inf_decode` ran beside this release's simulation runs and CI
run, and their detailed routing took 80 and 77 minutes (16.6 GB at its peak for
`inf_decode`). The tightest paths are
the bitmap-reader handshake `bmi_done` of `flt_sel`, an output against its 900 ps budget
(+15.2 ps), and a table macro's read address in `inf_decode` (+46.1 ps).

The other partitions of the list were not laid out for this release: `inf_copy` again
with its 40 ps hold margin (set in `syn/config.mk` after its hold miss), `stg_page` and
`stg_oq` (page manager, order queue), `hdr_unpack` (unpacker), `dec_run` and `dec_merge`
(running sum, patch merge), `flt_compact` and `flt_pack` (compactor, packer), and
`job_rd_req`, `job_rd_land`, `job_table` and `job_wr` (read streamer, job table, writers).
So hw_job has no laid-out partition. The time ran out before them. In the full-design
synthesis every path through them meets 3.0 ns at the slow corner, on data pins and
without the port budget.

## Gate level

`make gate` runs the checks of `dv/gate` on the netlist that `make synth` writes, in Icarus
Verilog with the flow's ASAP7 cell models and the macro models of `rtl/lib/macros`
(`dv/gate/README.rst` describes the method). CI does not run it, because CI runs no
synthesis. The runs below used the netlist of the `make synth` run in the synthesis table.

| Test | What it checks | Result |
| --- | --- | --- |
| `test_gate_reset` | every register and memory starts at x, 16 reset cycles with idle inputs, then every valid, ready and interrupt output is 0 or 1 in each of 400 cycles | passed |
| `test_gate_jobs_known_start` | every register and macro word starts at a seeded 0 or 1 (seed 1), then a codec-none job and a zlib job of 300 values each, checked against the reference model | passed, 3,008 cycles |
| `test_gate_jobs` | the same two jobs from an all-x start | failed: x in the first output burst |
| `test_gate_four_jobs` | from x, the same two jobs and two small ones, one in every slot, with 300-cycle reads | failed: x in the first output burst |

Each test loads the compiled netlist in about 60 s and then simulates two to three cycles
per second, so the two-job test from a known start took 17 minutes. Compiling each netlist
build takes about two minutes and 5.4 GB. From the times of its steps a whole `make gate`
runs for about 40 minutes. It has not been run as a whole since the four-job and
known-start tests were added.

`make -C dv/gate unit UNIT=<module>` runs the two jobs tests with one unit from the netlist
of `make -C syn unit` and the rest of hw_orc in RTL, which compiles in under a minute. It
can start chosen flops at 0 or 1 and dump the unit's nets, and `dv/gate/x_cone.py` decides
from such a dump whether an x is pessimism of the cell logic. For hw_flt both tests fail
from an all-x start (see known issues) and pass when only the ten count flops named in
`dv/gate/README.rst` start at 0 or 1.

The same check was run on the release RTL of hw_chk, hw_stg, hw_hdr, hw_job and hw_dec
(`dv/gate/README.rst`). hw_job and hw_dec pass both tests from an all-x start. hw_chk and
hw_stg fail from x-pessimism of their synthesized logic and pass with the traced flops
started at 0 or 1 (hw_stg's four-job test was run only from that start). hw_hdr fails the
four-job test with an x traced to the same kind of pessimism in two of three bits, and
passes both tests with the parser's first-value flops started known (see known issues).

## Known issues

- Seven of the 18 partitions listed in `syn/Makefile` were laid out (see Layout). hw_job
  has no laid-out partition, hw_flt has its predicate but not its compactor and packer,
  and hw_stg, hw_hdr and hw_dec lack their page manager and order queue, unpacker, and
  running sum and patch merge. The flow took 20 to 114 minutes a partition. `inf_copy`
  misses hold at the BC corner by 12.3 ps on a write-data pin of a history macro after
  routing, so `make pnr` fails. Its hold repair ran before routing with a 10 ps margin,
  which `syn/config.mk` now raises to 40 ps for hw_inf_copy, and the partition has not
  been laid out again with it.
- The parser partition (`hdr_parse`) was laid out with an earlier revision of the layout
  settings: port budgets taken from the ideal clock edge, timing-driven global placement,
  and 20% utilization given on the command line. It was not laid out again with the
  settings of the table's other rows.
- `make synth` and the netlist of the gate-level checks predate this release's last RTL
  changes: the register slice's ready from its own flop, the read streamer's output
  register and the other registered hw_job outputs, hw_inf's registered idle and busy flags
  and staging-line slice, the inflate decoder's command register, the staging writer's
  award register in place of the producer slices, and the division of
  hw_dec and hw_chk into the modules laid out here. Neither was repeated on the release
  RTL, because one full synthesis takes about two hours and the layouts used the machine.
- The gate-level job tests from an all-x start fail (`make gate`,
  `gate.test_gate.test_gate_jobs` and `gate.test_gate.test_gate_four_jobs`). On the
  synthesized netlist the first output burst is written with every strobe set and nearly
  all data bits x, while the same jobs pass on the RTL in Icarus from the same x start.
  The x enters in hw_flt_pack, whose offset register loads x at the first token. In the
  two-job test the widths of job slots 2 and 3, never written and not reset, reach it, and
  with those widths forced the packer output is known. With a job in every slot the x
  still appears, so something other than those widths carries x there too. The same two jobs pass on
  the netlist when every register starts at 0 or 1 (`test_gate_jobs_known_start`, one
  seed), which points to x-pessimism of the synthesized logic. That netlist's gate path has
  not been traced.
- With hw_flt from its own netlist of the release RTL and the rest of hw_orc in RTL
  (`make -C dv/gate unit`, `unit_hw_flt.test_gate.test_gate_jobs` and
  `unit_hw_flt.test_gate.test_gate_four_jobs`), both jobs tests fail from an all-x start
  with the row count of the first completion record x. The packer's row count register
  takes x from the unreset, not yet written count of the compactor's output slice while no
  token is offered. Its data input is 0 for every value of those bits, so this is
  x-pessimism of the netlist, traced to one OA21x2 cell in `dv/gate/README.rst`.
- With hw_chk from its own netlist (`unit_hw_chk.test_gate.test_gate_jobs` and
  `unit_hw_chk.test_gate.test_gate_four_jobs`), both jobs tests fail from an all-x start
  at the first read request, whose address has two bits x. The read requester's address
  register, which is not reset, keeps x in bits 12 and 32 when it loads the stream base,
  because the synthesized logic combines each old bit with its own inverse. The data
  inputs are known for every value of the old bits, so this is x-pessimism, and both tests
  pass with only those two flops started at 0 or 1 (`dv/gate/README.rst`).
- With hw_stg from its own netlist (`unit_hw_stg.test_gate.test_gate_jobs`), the
  staging outputs are x from 418.7 ns in an all-x start, and the run was stopped at
  16.5 µs without a result. A corrected-word count of the SECDED stage, which reset
  clears, turns x at the second clock edge after reset, because its adder reads the
  unreset count of the last line while that count's valid is low. The data input is 0 for
  every value of the x bits (x-pessimism), and both jobs tests pass with only the seven
  flops of that count and its slot started at 0 or 1. The four-job test has not been run
  from an all-x start on hw_stg's netlist.
- With hw_hdr from its own netlist (`unit_hw_hdr.test_gate.test_gate_four_jobs`), the
  four-job test fails from an all-x start when no record arrives within 20,000 cycles, and
  the two-job test passes. The first short repeat of slot 0 reaches hw_dec with three bits
  of its value x, and hw_dec then stops taking run commands. Two of those bits were traced
  to the parser's command mux, which combines each bit of the unreset first value of a
  delta run with its own inverse (x-pessimism). The cone of the third was too large to
  decide. With the 65 flops of that first value and its sign started at 0 or 1, both
  tests pass.
- The gate-level checks replace every ASAP7 cell by the logic of its own model before
  compiling, because neither Icarus nor Verilator compiled the 1.39 million cell instances
  within 8 GB. `make -C dv/gate cells` checks each replacement against its model on every
  input of 0, 1 and x.
- In the netlist, `m_axi_wlast` and the write data bytes whose strobe is low are x while no
  beat is offered, because the write FIFO storage has no reset. AXI allows it, but a strict
  checker downstream could flag it.
- Partition sizes. These submodules are above the 40,000-cell partition aim
  (`make synth`): hw_hdr's window (65,691) and patch list (49,253), and one inflate engine
  as a whole (74,136). The hardest logic of hw_hdr (parser and unpacker) and of an engine
  (decoder 35,773, history copy 13,524 in unit syntheses) lies in modules below it.
- The hw_stg row of the synthesis table predates the staging writer's award register,
  which replaced the nine producer slices (`hw_skid`, 1,033 bits each). In a unit
  synthesis hw_stg went from 217,473 to 140,847 cells (`make -C syn unit TOP=hw_stg`).
  The writer awards a producer one cycle before it sees the line, so an award that finds
  no line costs a cycle, and a producer crossing a page it may not take, or alternating
  with another producer on the same bank, waits up to two extra cycles.
- hw_stg's `stg_busy` status output is an OR of its own flops, not one flop. No input
  reaches it through logic, which `make elab` checks, but it leaves the unit through a gate.
- Two files are past the 600-line split guideline: `rtl/job/hw_job_table.v` (702 lines,
  642 without blank and comment lines) and `rtl/chk/hw_chk_walk.v` (666 lines). Six of the
  walker's outputs (`bt_pop`, `fr_valid`, `rq_start`, `rq_flush`, `rq_redirect`,
  `pk_close`) are logic on its inputs, as they were inside hw_chk. They stay inside hw_chk,
  and in the walker's layout they are port-to-port paths that meet the two budgets.
- The job table announces each kill one cycle ahead (`job_kill_next`) through logic into
  the read streamer's output register. The path is inside hw_job and has been timed only
  from each module's own ports.
- A patched-base run costs 35 cycles in hw_hdr (the budget's limit, one above its 34-cycle
  aim). End to end the patched rate is 0.901 beats per cycle at 32-bit output, 0.1% above
  the target.
- Short repeats at 64-bit output run at 0.955 runs per cycle against the target of one,
  bound by the 512-bit write port (see the results table).
- Short repeats at 32-bit output lost one cycle in this release's `make rate`: 8,041 runs
  in 8,042 cycles, which `make rate` prints as 1.000 and reports as missed. The RTL
  before this release's changes gives the same count in the same test, so the cycle
  predates them, and the earlier table's 1.000 hid it. Whether the cycle is a bubble in
  the block or a fencepost of the test's measuring window has not been traced.
- The read streamer proof leaves out the beat data, because the landing ram's read data is
  free. A killed job's slots are proved to be marked dead, never selected and freed only
  once their beats are in, but not to be freed within a bound, because a live slot ahead of
  them in a client's list waits for that client.
- The staging proof lets a producer have one chunk open in the writer at a time (a new
  chunk is pushed only when the last one is closed or closing). In the block an engine can
  be given its next chunk while its last line still waits, and the bypass can queue
  several stored chunks, so the writer's producer lists longer than one entry are covered
  by simulation only.
- The job table proof assumes that the fetch unit allocates slots in sequence and that the
  record writer completes records in order. The bound checker `hw_job_table_sva` asserts
  both in simulation.
- Verilator counts statements inside procedural blocks and the arms of `?:`. Continuous
  assignments without `?:` are not counted, so files such as `rtl/hw_orc.v`,
  `rtl/job/hw_job.v` and `rtl/lib/hw_skid.v` have no coverage points.
- The missed lines include the `default` arms of fully decoded state machines
  (`hw_chk_walk.v`, `hw_chk_rd.v`, `hw_flt_bmi.v`, `hw_job_fetch.v`) and the `code_bits`
  function of `hw_hdr_patch.v` and `hw_hdr_unpack.v`, which runs only at elaboration. No
  input reaches them. They are kept: the `default` arms return each state machine to idle
  from an encoding no input can produce, and `code_bits` sizes the field extractors. They
  are not excluded.
- Only the main build (both options on) runs the whole top-level regression. The other
  three builds run their own subset: the register, capability and descriptor-check tests,
  a random profile and reset in mid-traffic, plus the filter-mode rejection (without the
  filter) and the chunk-header and zlib tests (without inflate). The hostile-input sweeps,
  the edge tests (`test_edges`) and the backpressure tests run in the main build only.
- When one input byte both takes an inflated chunk past the chunk-size limit and completes
  a later Deflate fault, the reference model expects the later fault's code, as zlib
  reports it, although the output passed the limit first. The specification gives the byte
  of each fault but not which code wins in that case, and no run produced it. In the
  hostile-input campaign (`HOSTILE_SEED` 1 to 16, 80 runs) the block reported the
  expected byte in all 771 inflate faults, and in 50 more with the default seeds.
- The inflate unit testbench (`dv/unit/inf/inf_env.py`) still accepts any fault offset
  inside the chunk body unless a case asks for the exact byte. The top-level tests compare
  the exact byte.
- For a job that ends in error the reference model gives the output bitmap in whole bytes
  only, so the last, partial byte of a failed job's bitmap must keep its old value in the
  window check, which is stricter than the specification's mix of old data and correct
  results. `test_edges.test_edge_bitmap_capacity` takes the full bitmap for its overflow
  jobs, whose rows are all known.
- The testbench reads every window of a job whole, so legal jobs with windows near 4 GiB
  cannot be simulated, and for them only the descriptor-check rejections are tested.
- The write check of the hostile-input sweeps assumes that the windows of jobs in flight
  do not overlap, and the sweeps keep them apart.
- In zlib jobs the chunk walker reads at most 32 beats past the next known header, so a
  stored chunk inside a zlib stream waits one read latency at its start. Codec none is not
  affected. Each chunk header costs about 6 cycles.
- Pages of a killed job are freed only when its dead entries reach the head of the order
  queue. Recovery stays within its target (182 cycles measured).
- M09 and M17 of the planted-fault table are waived survivors
  (`dv/mutants/known_survivors.txt`): each changes a reset value that every job loads again
  before it is used.
- The spare register of hw_inf's ticket slice (the `hw_skid` of width 123) is never filled,
  so its checker's cover is never hit. The chunk walker sends a ticket only to an engine
  reported idle, and the engine of a ticket held in the slice is idle (`hw_inf_sva`), so
  the head leaves in the cycle after it arrives. In `test_inflate_four_jobs` and
  `test_inflate_engines_out_of_order` each of the 35 tickets stayed one cycle at the head,
  and none arrived while another was there.
- A killed command behind a live one in hw_dec's command slice waits until the live one is
  taken, so its teardown depends on the earlier job moving.
- Tickets take one more cycle to reach their inflate engine, and a ticket for a busy
  engine would wait in hw_inf's slice and block the tickets behind it. The chunk walker
  sends a ticket only to an idle engine, which the checkers assert.
- The CI command (`make lint elab test coverage formal mutants`) ran for 7,584 s in this
  release's `.ci/run` in a clean clone, on the machine shared with a layout and other
  builds, and the previous landing's CI run took 2,697 s. Both are past the half-hour aim,
  mostly because of the coverage-instrumented simulator builds and the planted-fault
  builds. The 32 new edge tests took 1,785 s of the 6,604 s that the top-level tests ran,
  summed over their runs, which run in parallel.
