# Headwater-ORC

Headwater-ORC is a column-scan offload engine for ORC integer streams, for the controller
of a computational-storage SSD. Software places a descriptor in an on-chip ring. The block
reads the stream over one 512-bit AXI4 manager port, removes the ORC compression framing,
decodes the RLEv2 runs 16 values per cycle, packs the values at the job's output width,
writes them to the output window and finishes each job with a 64-byte completion record.
A bad stream ends its own job with an error code and offset. The RTL is Verilog-2005 for
one clock of 333 MHz on ASAP7.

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

## Features

- AXI4-Lite registers, 16-slot descriptor ring, four jobs in flight, records in order,
  aborts of one job, a queued descriptor or all jobs, interrupt.
- Read streamer with a 16 KiB landing buffer, output, bitmap and record writers, windows
  checked before each request.
- Codec none and zlib, eight raw-Deflate engines, 256 KiB SECDED staging buffer.
- RLEv2 short repeat, direct, delta and patched base at 16 values per cycle.
- Filter modes none, predicate, bitmap and both, output at 8, 16, 32 and 64 bits.
- Every unit output comes from a flop or a RAM. Build options `INF_ENABLE` and `FLT_ENABLE`.

Documents are in `doc/`, and the register header for software is `sw/hw_orc_regs.h`.

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Verible, Python 3.11 with
cocotb 2.1 and cocotbext-axi 0.1.28, SymbiYosys and eqy. `.ci/run` installs the Python
packages and runs the test command:

```
make lint elab test coverage formal mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall`, slang and Verible on each build |
| `make elab` | Yosys elaboration of each build, unit outputs checked for paths from inputs |
| `make test` | model self-tests, unit testbenches, top-level regression in four builds |
| `make coverage` | line, branch and cover-point figures of `make test` |
| `make formal` | SymbiYosys proofs |
| `make mutants` | planted faults of `dv/mutants/mutants.tsv` |
| `make rate` | throughput and recovery figures (outside CI) |
| `make synth` | full-design synthesis and timing at 3.0 ns (outside CI) |
| `make pnr` | layout of the partitions in `syn/Makefile` (outside CI) |
| `make gate` | the `make synth` netlist in Icarus (outside CI) |

## Results

Rates are simulated on the present RTL at 150 cycles of read and write-response latency
by `make rate`, and the inflate unit's by `make -C dv/unit/inf rate`.

| Figure | Target | Measured |
| --- | --- | --- |
| direct runs, 32 / 64-bit output | >= 0.9 beats/cycle | 0.956 / 0.984 |
| delta runs, 32 / 64-bit output | >= 0.9 beats/cycle | 0.942 / 0.970 |
| patched-base runs, 32 / 64-bit output | >= 0.9 beats/cycle | 0.901 / 0.970 |
| predicate, every row selected, 32 / 64-bit | reported | 0.956 / 0.984 |
| short repeats, 8, 16 and 32-bit output | >= 1 run/cycle | 1.000 (7,663, 7,947 and 8,042 runs in as many cycles) |
| short repeats, 64-bit output | >= 1 run/cycle | 0.9996 (8,128 runs in 8,131 cycles), missed |
| short repeats, 64-bit output, predicate keeping half the rows | >= 1 run/cycle | 1.000 (8,050 runs in 8,050 cycles) |
| inflate, four zlib jobs, all eight engines busy | >= 6 bytes/cycle | 9.42 (ratio 1.67) |
| inflate unit, eight engines, 16 KiB chunks | >= 6 bytes/cycle | 8.86 (ratio 1.7) |
| failed job's record after detection | <= 4,000 cycles | 182 |
| abort-all to idle | <= 4,000 cycles | 591 |

Coverage of `rtl/` from `make coverage`, merged over the 194 top-level runs of the four
builds and the six unit testbenches (hw_stg, hw_hdr, hw_inf, hw_dec, hw_chk, hw_flt) of the
last `.ci/run`, in which 150 model tests, 67 unit tests and 194 top-level tests passed with
the bound checkers on every handshake, FIFO and skid slice. The target is 90% of lines and
of branches in every unit and every cover point of the test plan hit, and every one was
hit. Five checker covers are not (listed).

| Unit | Lines | Branches |
| --- | --- | --- |
| hw_job | 411 / 412 (99.8%) | 413 / 415 (99.5%) |
| hw_chk | 178 / 182 (97.8%) | 220 / 223 (98.7%) |
| hw_inf | 572 / 576 (99.3%) | 552 / 555 (99.5%) |
| hw_stg | 120 / 120 (100%) | 166 / 166 (100%) |
| hw_hdr | 285 / 293 (97.3%) | 266 / 269 (98.9%) |
| hw_dec | 67 / 67 (100%) | 125 / 125 (100%) |
| hw_flt | 174 / 179 (97.2%) | 168 / 172 (97.7%) |
| lib | 20 / 20 (100%) | 36 / 36 (100%) |
| top | none to count | none to count |

Unbounded proofs of `make formal`:

| Proof | Properties | Engine |
| --- | --- | --- |
| `dv/formal/stg` | staging page ownership, and a waiting head entry issues a read within 5 cycles | k-induction |
| `dv/formal/job/hw_job_table.sby` | one record per accepted descriptor, in order, under every abort, and a due record within 6 cycles | PDR |
| `dv/formal/job/hw_job_rd.sby` | landing slot ownership, beat placement, delivery order and kill handling | k-induction |
| `dv/formal/job/hw_job_wr.sby` | every write burst inside its job's window, also past the output capacity, no 4 KiB crossing, legal AW fields, AWLEN + 1 beats with WLAST, no half-written burst | k-induction |
| `dv/formal/inf/hw_inf_copy.sby` | a history write carries the line completed the cycle before | k-induction |

`make mutants` runs every fault of `dv/mutants/mutants.tsv` (these are deliberate test
bugs, applied to a copy of `rtl/`): 28 of 30 pass in the last `.ci/run`, and M09 and M17
are the waived survivors. M21 and M27 are proved equivalent and M22 is killed by a
property proof.

Full design from `make synth` on the RTL before the writer buffer's beat drop, slow corner,
data pins. The target of
slack >= 0 at 3.0 ns is met.

| Unit | Cells | Macros | Worst slack (ps) |
| --- | --- | --- | --- |
| hw_job | 91,139 | 51 | +1,222.3 |
| hw_chk | 70,749 | 0 | +1,706.2 |
| hw_inf | 595,874 | 200 | +681.6 |
| hw_stg | 140,876 | 40 | +1,295.0 |
| hw_hdr | 151,799 | 16 | +958.6 |
| hw_dec | 165,025 | 24 | +1,046.1 |
| hw_flt | 106,640 | 12 | +1,432.1 |
| top level | 221 | 0 | +2,870.8 |
| total | 1,322,323 | 343 | +681.6 |

Partitions laid out by `make -C syn pnr-<partition>`, the steps of `make pnr`. The target
of slack >= 0 at 3.0 ns at both corners, with no routing violation, is met in all fifteen
laid out so far, of the 19 in `syn/Makefile`.

| Partition | Cells | Cell area (um²) | Die (um²) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Minutes |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `hdr_parse` | 6,428 | 680 | 3,153 | +200.9 | +86.1 | +746.0 | +38.6 | 37 |
| `dec_delta0` | 18,499 | 2,005 | 24,210 | +354.3 | +97.8 | +1,264.8 | +49.7 | 37 |
| `chk_walk` | 9,887 | 1,080 | 2,897 | +511.5 | +85.6 | +887.2 | +38.4 | 20 |
| `inf_copy` | 18,102 | 15,348 | 38,672 | +440.9 | +59.8 | +863.9 | +14.9 | 164 |
| `stg_ecc` | 19,176 | 2,575 | 10,678 | +1,364.8 | +87.7 | +1,767.6 | +44.3 | 66 |
| `flt_sel` | 27,206 | 3,492 | 13,987 | +15.2 | +92.9 | +655.0 | +38.3 | 114 |
| `inf_decode` | 42,789 | 7,936 | 19,149 | +46.1 | +80.1 | +1,422.4 | +26.2 | 110 |
| `job_slots` | 12,217 | 1,473 | 5,563 | +972.0 | +82.3 | +1,098.9 | +37.0 | 65 |
| `job_rd_req` | 6,566 | 868 | 2,121 | +205.4 | +98.2 | +743.2 | +47.0 | 20 |
| `job_config` | 9,037 | 1,205 | 9,961 | +1,565.2 | +99.1 | +1,831.5 | +46.8 | 29 |
| `dec_run` | 15,264 | 1,851 | 9,597 | +382.8 | +69.8 | +1,295.1 | +46.6 | 42 |
| `stg_page` | 24,093 | 3,301 | 8,139 | +419.2 | +81.9 | +800.9 | +41.7 | 76 |
| `stg_oq` | 31,473 | 4,097 | 9,873 | +487.8 | +84.3 | +876.6 | +39.2 | 110 |
| `flt_compact` | 24,881 | 3,111 | 7,731 | +565.4 | +83.6 | +926.3 | +37.2 | 121 |
| `job_wr` | 45,592 | 9,105 | 27,898 | +293.5 | +79.8 | +761.9 | +27.0 | 163 |

Gate-level checks of `make gate` on the netlist above (Icarus, cells inlined from their
models), and of `make -C dv/gate unit UNIT=<unit>` on one unit's own netlist inside the RTL
of the rest. `make gate` took 154 minutes beside layouts and a CI run, and CI does not run it.

| Check | Result |
| --- | --- |
| `test_gate_reset`, every register x, reset, control outputs for 400 cycles | passed, 290 s |
| `test_gate_jobs`, a codec-none and a zlib job from x, against the model | passed, 2,431 s |
| `test_gate_four_jobs`, four jobs from x with slow reads | passed, 2,052 s |
| `test_gate_jobs_known_start`, two jobs with registers at 0 or 1 | passed, 3,982 s |
| hw_job, hw_chk, hw_stg, hw_hdr, hw_dec and hw_flt netlists, both jobs tests from x | passed, hw_job also on the present RTL |

## Known issues

Traces and full reasons are in *Headwater-ORC implementation* (Layout, Gate level),
*Headwater-ORC microarchitecture* and *Verification plan* (Sign-off).

- `make pnr` fails, because four of the 19 partitions are not laid out: `hdr_unpack`, `dec_merge`, `flt_pack` and `job_rd_land` (machine time: a detailed route of these sizes takes 10 to 15 GB and one to two hours on the shared 24 GiB machine).
- `dec_merge`, `job_rd_land`, `hdr_unpack` and `flt_pack` were stopped in detailed routing (4,083 violations left at 13.7 GB, at 12 GB, 16,944 at 11.3 GB and 15,464 at 13.3 GB) to free memory for other partitions.
- The build folders of `inf_decode`, `chk_walk`, `dec_delta0` and `flt_sel`, laid out on an earlier machine, are gone, so `make -C syn pnr-report` cannot print all partitions in one table until they are laid out again.
- `make synth` and `make gate` ran on the RTL before the output writer drops beats past its window, the only RTL change since; hw_job was synthesized again on its own, meets 3.0 ns with its port budgets (91,794 cells, +969.0 ps, `make -C syn unit TOP=hw_job`) and its netlist passes both jobs tests from x.
- Netlists are simulated with each cell inlined from its model, because 1.39 million instances of an earlier netlist did not compile in 8 GB.
- Netlist `m_axi_wlast` and strobe-low bytes are x with no beat offered, because the write FIFO is not reset.
- Three submodules pass the 40,000-cell partition aim, because their hardest logic lies in smaller modules.
- A staging write award that finds no line is lost for that cycle, because awards are registered a cycle ahead so that `pl_ready` comes from a flop.
- `rtl/hw_orc.v` (615 lines of logic) and `rtl/job/hw_job.v` (604) sit at the 600-line split guideline, because they hold their units' instance wiring.
- Six outputs of `hw_chk_walk` are logic on its inputs, because they stay inside hw_chk, where the walker's layout times them as port-to-port paths.
- `job_kill_next` reaches the read streamer's output register through logic, timed only from module ports because it stays in hw_job.
- A patched-base run costs 35 cycles in hw_hdr, one above the aim, so its 32-bit rate clears the target by 0.1%.
- 64-bit short repeats lose 3 cycles in 8,131, because a streak of nine- and ten-value runs fills the packer's two-beat accumulator.
- The read streamer proof omits beat data and bounds no killed slot's release, because a live slot ahead can wait.
- The staging proof allows one open chunk per producer, so longer producer lists rely on simulation.
- The job table proof assumes in-order allocation and completion, which `hw_job_table_sva` asserts in simulation.
- Continuous assignments without `?:` have no coverage points, because Verilator does not count them.
- Unreachable `default` arms and `code_bits` are missed lines, kept because they return state machines to idle or size extractors.
- Three of the four builds run a subset of the top-level regression.
- Completed jobs with bitmap windows near 2^29 bytes are not simulated, because 2^32 values take too long (`test_windows` ends them short).
- The hostile-input write check assumes that the windows of jobs in flight do not overlap, and the sweeps keep them apart.
- A stored chunk in a zlib stream waits one read latency, because the walker reads 32 beats ahead at most.
- A killed job's pages are freed only when its entries reach the head of the order queue, within the recovery target.
- The hw_chk burst tracker, read order FIFOs, read output queue and write address queue never fill (at most 15 of 16, 12 of 16, 1 of 5 and 4 of 8 in `test_fill`), because credits and client limits keep them short, so their full-side assertions are not exercised.
- The top-level write monitor accepts a beat in the window of any job in flight, so only `test_overflow` checks that each burst lies in its own job's window.
- The hw_chk unit testbench stops at time 0 with seeds 5, 11, 12 and 16, because Verilator starts the walker's copies of `clk` and `rst_n` at their own random values; CI runs seed 1.
- Abort-all took 4,507 cycles to idle with 1,500-cycle write responses (`test_stress`), because outstanding bursts must be answered; the 4,000-cycle target is set at 150 cycles.
- M09 and M17 survive `make mutants`, waived because each changes a reset value that every job reloads.
- hw_inf's spare ticket-slice register cover is never hit, because tickets go only to idle engines.
- A killed command behind a live one in hw_dec's command slice waits until the live one is taken, because the slice is in order.
- Tickets take one more cycle to their engine, and would block the slice if the walker sent one to a busy engine.
- One `.ci/run` took 3,206 s, past the half-hour aim, on the machine shared with three layouts; its time on an idle machine is not measured.
