from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from dec_stim import LANES, MASK64, width_code

SLOTS = 4
HALVES = 2
GROUPS = 32
COUNT_MASK = (1 << 32) - 1


def ready_random(probability):
    return lambda bench: bench.rng.random() < probability


def ready_bursts(on, off):
    """Ready for on cycles, then low for off cycles, each drawn again every burst."""
    state = {"left": 0, "high": True}

    def pick(bench):
        if state["left"] == 0:
            state["high"] = not state["high"]
            state["left"] = bench.rng.randint(1, on if state["high"] else off)
        state["left"] -= 1
        return state["high"]

    return pick


class Bench:
    """Drives hw_dec as the run parser and hw_job do and checks its values and errors."""

    def __init__(self, dut, rng, ready=None, offer_delay=(0, 0), step_skip=0.0, kill_delay=(1, 4)):
        self.dut = dut
        self.rng = rng
        self.ready = ready or ready_random(0.8)
        self.offer_delay = offer_delay
        self.step_skip = step_skip
        self.kill_delay = kill_delay
        self.cycle = 0

        # jobs and slots
        self.jobs = []
        self.pending = deque()
        self.slot_job = [None] * SLOTS
        self.widths = [0] * SLOTS
        self.signs = [0] * SLOTS
        self.counts = [0] * SLOTS
        self.kill = 0
        self.kill_at = {}
        self.kill_release = 0

        # parser side
        self.parse_job = None
        self.parse_index = 0
        self.prep = None
        self.offer = deque()
        self.presented = None
        self.presented_killed = False
        self.half_owner = [None] * HALVES
        self.half_free = []
        self.half_next = 0
        self.buffer = [[0] * GROUPS for _ in range(HALVES)]
        self.read_data = None

        # figures
        self.accepted = 0
        self.values = 0
        self.steps = 0
        self.stall_cycles = 0
        self.most_queued = 0
        self.kill_places = {"issuing": 0, "mid-run": 0, "queued": 0, "behind a live one": 0,
                            "list step": 0, "on the port": 0, "on the port, ready": 0}
        self.idle_checks = []

    async def reset(self, start_clock=True):
        dut = self.dut
        if start_clock:
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        else:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for name in ("rc_valid", "rc_slot", "rc_type", "rc_len", "rc_half", "rc_first", "rc_delta",
                     "rc_fixed", "rc_eoj", "rc_soff", "rc_doff", "rb_rd_data", "pt_wr_valid",
                     "pt_wr_half", "pt_wr_clear", "pt_wr_lanes", "pt_wr_ordinal", "pt_wr_index",
                     "pt_wr_value", "job_width", "job_signed", "job_count", "job_kill", "dv_ready"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def add(self, job):
        self.jobs.append(job)
        self.pending.append(job)

    # parser side

    def start_job(self):
        if self.parse_job is not None or not self.pending:
            return
        job = self.pending[0]
        if self.slot_job[job.slot] is not None or self.kill >> job.slot & 1:
            return
        self.pending.popleft()
        self.parse_job = job
        self.parse_index = 0
        job.state = "running"
        job.first_cycle = self.cycle
        self.slot_job[job.slot] = job
        self.widths[job.slot] = width_code(job.width)
        self.signs[job.slot] = int(job.signed)
        self.counts[job.slot] = job.count & COUNT_MASK

    def fill_half(self, half, command):
        rng = self.rng
        for group in range(GROUPS):
            word = 0
            for lane in range(LANES):
                value = command.buffer.get(16 * group + lane)
                if value is None:
                    value = rng.getrandbits(64)
                word |= value << (64 * lane)
            self.buffer[half][group] = word

    def prepare(self):
        # a step of a run killed in this cycle may still go out
        if self.prep is not None and self.kill >> self.prep[0].slot & 1:
            job, command, steps, start = self.prep
            self.prep = None
            if steps and start <= job.kill_cycle == self.cycle and self.rng.random() < 0.5:
                self.kill_places["list step"] += 1
                return (command.half, len(steps) == len(command.steps), steps.pop(0))
            return None

        # next command of the job being parsed, with its half and patch list
        job = self.parse_job
        if self.prep is None and job is not None and len(self.offer) < 2:
            command = job.commands[self.parse_index]
            if command.uses_half:
                free = [h for h in (self.half_next, 1 - self.half_next) if self.half_owner[h] is None]
                if free:
                    half = free[0]
                    self.half_next = 1 - half
                    self.half_owner[half] = (job, command)
                    command.half = half
                    self.fill_half(half, command)
                    # the parser writes a half from the cycle after it takes it
                    self.prep = [job, command, list(command.steps or []), self.cycle + 1]
            else:
                self.prep = [job, command, [], self.cycle]
            if self.prep is not None:
                self.parse_index += 1
                if self.parse_index == len(job.commands):
                    self.parse_job = None

        # one list step a cycle
        step = None
        if self.prep is not None and self.prep[3] <= self.cycle:
            job, command, steps, _ = self.prep
            if steps and self.rng.random() >= self.step_skip:
                step = (command.half, len(steps) == len(command.steps), steps.pop(0))
                self.steps += 1
                if job.list_cycle is None:
                    job.list_cycle = self.cycle
            if not steps:
                delay = self.rng.randint(*self.offer_delay)
                self.offer.append((job, command, self.cycle + delay))
                self.prep = None
        return step

    def drive_step(self, step):
        dut = self.dut
        rng = self.rng
        if step is None:
            dut.pt_wr_valid.value = 0
            return
        half, clear, lanes = step
        mask = 0
        ordinals = rng.getrandbits(5 * LANES)
        indices = rng.getrandbits(9 * LANES)
        values = rng.getrandbits(64 * LANES)
        for lane, (ordinal, index, value) in lanes.items():
            mask |= 1 << lane
            ordinals = ordinals & ~(0x1F << (5 * lane)) | ordinal << (5 * lane)
            indices = indices & ~(0x1FF << (9 * lane)) | index << (9 * lane)
            values = values & ~(MASK64 << (64 * lane)) | value << (64 * lane)
        dut.pt_wr_valid.value = 1
        dut.pt_wr_half.value = half
        dut.pt_wr_clear.value = int(clear)
        dut.pt_wr_lanes.value = mask
        dut.pt_wr_ordinal.value = ordinals
        dut.pt_wr_index.value = indices
        dut.pt_wr_value.value = values

    def drive_command(self):
        dut = self.dut
        if self.presented is None and self.offer and self.offer[0][2] <= self.cycle:
            job, command, _ = self.offer[0]
            if not self.kill >> job.slot & 1:
                self.presented = (job, command)
        if self.presented is None:
            dut.rc_valid.value = 0
            return
        job, command = self.presented
        dut.rc_valid.value = 1
        dut.rc_slot.value = job.slot
        dut.rc_type.value = command.kind
        dut.rc_len.value = command.length
        dut.rc_half.value = command.half or 0
        dut.rc_first.value = command.first
        dut.rc_delta.value = command.delta
        dut.rc_fixed.value = int(command.fixed)
        dut.rc_eoj.value = int(command.eoj)
        dut.rc_soff.value = command.soff
        dut.rc_doff.value = command.doff

    # kills

    def raise_kill(self, slot):
        job = self.slot_job[slot]
        self.kill |= 1 << slot
        self.probe_kill(slot)
        if job is not None and job.kill_cycle is None:
            job.kill_cycle = self.cycle
        if self.parse_job is not None and self.parse_job.slot == slot:
            self.parse_job = None

        # a command on the port stays unchanged for the first cycle of the kill, as the hw_hdr
        # slice leaves it, and goes at the next edge, so hw_dec must drop it on the kill alone
        if self.presented is not None and self.presented[0].slot == slot:
            self.presented_killed = True
            self.kill_places["on the port"] += 1
        self.offer = deque(item for index, item in enumerate(self.offer)
                           if item[0].slot != slot or (index == 0 and self.presented_killed))

        # the parser frees the slot's halves one cycle later
        for half in range(HALVES):
            owner = self.half_owner[half]
            if owner is not None and owner[0].slot == slot:
                self.half_free.append(half)

    def probe_kill(self, slot):
        # where the killed slot's commands sit in the run slice
        seq = self.dut.u_seq
        head = int(seq.cmd_valid_q.value) and int(seq.cmd_slot_q.value) == slot
        spare = seq.u_run_slice
        token = spare.spare_data_q
        queued = not int(spare.spare_empty_q.value) and int(token.value) >> (len(token) - 2) == slot
        self.kill_places["issuing"] += head
        self.kill_places["mid-run"] += head and int(seq.cmd_group_q.value) != 0
        self.kill_places["queued"] += queued
        self.kill_places["behind a live one"] += queued and not head

    def drive_kill(self):
        for half in self.half_free:
            self.half_owner[half] = None
        self.half_free = []
        if self.presented_killed:
            self.presented = None
            self.presented_killed = False
            self.offer.popleft()

        # release after a cycle of busy low, raise on time
        for slot in range(SLOTS):
            if self.kill_release >> slot & 1:
                self.kill &= ~(1 << slot)
                job = self.slot_job[slot]
                if job is not None:
                    job.state = "killed"
                    self.slot_job[slot] = None
        self.kill_release = 0
        for slot, cycle in list(self.kill_at.items()):
            if cycle <= self.cycle:
                del self.kill_at[slot]
                if self.slot_job[slot] is not None:
                    self.raise_kill(slot)
        self.dut.job_kill.value = self.kill

    def parser_holds(self, slot):
        if self.presented_killed or self.half_free:
            return True
        if self.prep is not None and self.prep[0].slot == slot:
            return True
        return any(item[0].slot == slot for item in self.offer)

    def planned_kills(self):
        for job in self.jobs:
            if job.state != "running" or job.kill_after is None or job.slot in self.kill_at:
                continue
            if self.kill >> job.slot & 1:
                continue
            kind, amount = job.kill_after
            due = ((kind == "cycles" and self.cycle - job.first_cycle >= amount)
                   or (kind == "commands" and job.sent >= amount)
                   or (kind == "tokens" and job.tokens >= amount))
            if due:
                self.kill_at[job.slot] = self.cycle

    # cycle

    def drive(self):
        dut = self.dut
        self.planned_kills()
        self.drive_kill()
        self.start_job()
        dut.job_width.value = sum(code << (2 * slot) for slot, code in enumerate(self.widths))
        dut.job_signed.value = sum(sign << slot for slot, sign in enumerate(self.signs))
        dut.job_count.value = sum(count << (32 * slot) for slot, count in enumerate(self.counts))

        # run buffer data, one cycle after the read
        if self.read_data is not None:
            dut.rb_rd_data.value = self.read_data
            self.read_data = None
        else:
            dut.rb_rd_data.value = self.rng.getrandbits(64 * LANES)

        self.drive_step(self.prepare())
        self.drive_command()
        ready = self.ready(self)
        dut.dv_ready.value = int(ready)
        self.stall_cycles += not ready

    def sample(self):
        dut = self.dut

        # run command taken
        if int(dut.rc_valid.value) and int(dut.rc_ready.value):
            job, command = self.presented
            self.kill_places["on the port, ready"] += self.presented_killed
            if not self.kill >> job.slot & 1:
                self.offer.popleft()
                self.presented = None
                command.taken = True
                job.sent += 1
                job.accepts.append(self.cycle)
                self.accepted += 1

        # buffer reads and releases
        if int(dut.rb_rd_en.value):
            half = int(dut.rb_rd_half.value)
            group = int(dut.rb_rd_group.value)
            owner = self.half_owner[half]
            if owner is not None:
                job, command = owner
                assert command.half == half and command.taken, (
                    f"{job.label}: half {half} read before its command was taken")
                assert group == command.groups_read, (
                    f"{job.label}: group {group} of half {half} read, want {command.groups_read}")
                command.groups_read += 1
            self.read_data = self.buffer[half][group]
            release = int(dut.rb_release.value)
            if owner is not None:
                last = group == (owner[1].length - 1) // 16
                assert release == last, f"{owner[0].label}: release {release} with group {group} of half {half}"
                if release:
                    assert int(dut.rb_release_half.value) == half
                    self.half_owner[half] = None

        self.most_queued = max(self.most_queued, int(dut.credit_used_q.value))

        # decoded values
        if int(dut.dv_valid.value) and int(dut.dv_ready.value):
            self.token()

        # errors
        if int(dut.dec_err_valid.value):
            self.error()

        # teardown, and no busy slot after a job has ended
        busy = int(dut.dec_busy.value)
        for slot, cycle in self.idle_checks:
            if cycle == self.cycle and self.slot_job[slot] is None:
                assert not busy >> slot & 1, f"slot {slot} busy one cycle after its end of job"
        self.idle_checks = [(slot, cycle) for slot, cycle in self.idle_checks if cycle > self.cycle]
        for slot in range(SLOTS):
            if (self.kill >> slot & 1 and not busy >> slot & 1 and slot not in self.kill_at
                    and not self.parser_holds(slot)):
                self.kill_release |= 1 << slot

    def token(self):
        dut = self.dut
        slot = int(dut.dv_slot.value)
        if self.kill >> slot & 1:
            return
        job = self.slot_job[slot]
        assert job is not None and job.state == "running", f"token for slot {slot}, which has no job"
        row = int(dut.dv_row.value)
        count = int(dut.dv_count.value)
        if int(dut.dv_eoj.value):
            assert job.error is None, f"{job.label}: end of job after a fault, want {job.error}"
            assert count == 0 and row == job.count == job.next_row == len(job.words), (
                f"{job.label}: end of job at row {row} count {count}, "
                f"want row {job.count} after {job.next_row} values")
            job.state = "done"
            self.slot_job[slot] = None
            self.idle_checks.append((slot, self.cycle + 1))
            return
        assert row == job.next_row, f"{job.label}: row {row}, want {job.next_row}"
        assert 1 <= count <= LANES, f"{job.label}: {count} values in a token"
        limit = job.fault_row if job.error is not None else len(job.words)
        assert row + count <= min(limit, job.count), (
            f"{job.label}: rows {row} to {row + count - 1} reach past {min(limit, job.count)}")
        data = int(dut.dv_data.value)
        for lane in range(count):
            got = data >> (64 * lane) & MASK64
            want = job.words[row + lane]
            assert got == want, f"{job.label}: value {row + lane} is {got:#x}, want {want:#x}"
        job.next_row += count
        job.tokens += 1
        self.values += count

    def error(self):
        dut = self.dut
        slot = int(dut.dec_err_slot.value)
        got = (int(dut.dec_err_code.value), int(dut.dec_err_soff.value), int(dut.dec_err_doff.value))
        job = self.slot_job[slot]
        assert job is not None, f"error {got} for slot {slot}, which has no job"
        assert job.error is not None, f"{job.label}: error {got} on a clean job"
        assert got == job.error, f"{job.label}: error {got}, want {job.error}"
        if job.error_seen is None and not self.kill >> slot & 1 and slot not in self.kill_at:
            self.kill_at[slot] = self.cycle + self.rng.randint(*self.kill_delay)
        job.error_seen = got

    async def run(self, max_cycles=200000):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.drive()
            await ReadOnly()
            self.sample()
            self.cycle += 1
            if all(job.state in ("done", "killed") for job in self.jobs) and not self.kill:
                break
            assert self.cycle < max_cycles, f"time-out, jobs left: {self.left()}"

        # idle afterwards
        for _ in range(4):
            await FallingEdge(dut.clk)
            dut.rc_valid.value = 0
            dut.pt_wr_valid.value = 0
            dut.job_kill.value = 0
            dut.dv_ready.value = 1
        await ReadOnly()
        assert int(dut.dec_busy.value) == 0, f"busy {int(dut.dec_busy.value):#x} after the last job"
        assert not int(dut.dv_valid.value), "token left over"
        assert not int(dut.rb_rd_en.value), "buffer read after the last job"
        assert self.half_owner == [None] * HALVES, "a run buffer half was never released"
        for job in self.jobs:
            if job.error is not None and job.kill_after is None:
                assert job.error_seen is not None, f"{job.label}: error {job.error} not reported"

    def left(self):
        return ", ".join(f"{job.label} ({job.state}, {job.next_row} rows)"
                         for job in self.jobs if job.state not in ("done", "killed"))
