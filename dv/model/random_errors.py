# =============================================================================
# random_errors.py : random mixes with bus errors, wraps and resets
# =============================================================================

import os

import numpy as np

import random_jobs as rj
import thm_model
import top_cases as tc
from fixedpoint import hexfield
from formats import COV_BYTES, COV_OFFSET, WHITE_BYTES

MAX_TASKS = 12
PHASES = 4
SEED_BASE = 1000
ABORT_SEED_BASE = 2000
ABORT_CYCLES_PER_TASK = 100
HOLD_CYCLES = 4000
HOLD_CYCLES_PER_TASK = 500

# Register program operations beyond those of the other cases
OP_DESCRIPTOR = 5
OP_WAIT_ROOM = 6
OP_RESET_MARK = 7

REG_IRQ_COUNT = 0x018
REG_IRQ_TIMER = 0x01C
REG_ABORT = 0x14

# Injected faults
FAULT_READ = 1
FAULT_WRITE = 2
FAULT_FIRST_READ = 3
FAULT_LATER_READS = 4

# Outcome of a job in top_err.txt
OUT_NONE = 0
OUT_READ = 1
OUT_WRITE = 2
OUT_FETCH = 3

FIRST_PASS_FAULTS = ("desc", "chan", "y", "write")
FEEDBACK_FAULTS = ("desc", "prior_both", "prior_first", "prior_second", "hhy", "write")
# A precoder job carries a fault more often than the others, and three of
# five of its faults fall on a beat of a channel record
PRECODER_FAULT_SHARE = 0.6
PRECODER_FAULTS = ("desc", "chan", "chan", "chan", "write")


# -----------------------------------------------------------------------------
# Drawn jobs
# -----------------------------------------------------------------------------

def draw_allocation(rng):
    while True:
        mask = rj.draw_mask(rng)
        window = rj.draw_window(rng, mask)
        if window is None:
            continue
        ranges = rj.draw_ranges(rng)[:int(rng.integers(1, 4))]
        if 1 <= rj.task_count(mask, window, ranges) <= MAX_TASKS:
            return mask, window, ranges


class Job:
    def __init__(self, ring, desc, fault=None, source=None):
        self.ring = ring
        self.desc = desc
        self.fault = fault
        self.source = source
        self.fetch_beat = None
        self.rerun = False


class ErrorMix:
    """Jobs on two small job rings and a small completion ring, so that all
    three wrap several times. Software waits for room before it writes a
    descriptor, and writes each descriptor just ahead of its doorbell."""

    def __init__(self, case, rng, number, aborts=False, irc_share=0.0, prec_share=0.0):
        self.case = case
        self.rng = rng
        self.aborts = aborts
        self.irc_share = irc_share
        self.prec_share = prec_share
        self.fault_share = 0.6 if aborts else 0.4
        self.tag = 0x7E000000 | number << 16
        self.sources = []
        self.jobs = []
        self.entries = []
        self.ring_size = [int(rng.integers(3, 7)), int(rng.integers(3, 7))]
        self.cpl_size = int(rng.integers(3, 6))
        self.tail = [0, 0]
        self.since_reset = 0
        self.stats = {"wraps": 0, "faults": 0, "aborts": 0, "held": 0}

    def next_tag(self):
        self.tag += 1
        return self.tag

    def setup(self):
        case = self.case
        case.write(tc.REG_C_BASE_LO, tc.CPL_BASE & 0xFFFFFFFF)
        case.write(tc.REG_C_BASE_HI, tc.CPL_BASE >> 32)
        case.write(tc.REG_C_SIZE, self.cpl_size)
        for ring in (0, 1):
            case.write(tc.REG_RING[ring] + tc.REG_BASE_LO, tc.RING_BASE[ring] & 0xFFFFFFFF)
            case.write(tc.REG_RING[ring] + tc.REG_BASE_HI, tc.RING_BASE[ring] >> 32)
            case.write(tc.REG_RING[ring] + tc.REG_SIZE, self.ring_size[ring])
        case.write(tc.REG_CTRL, 3)
        self.tail = [0, 0]
        self.since_reset = 0

    # Jobs

    def first_pass(self, ring, fault):
        case = self.case
        rng = self.rng
        irc = rj.draw_irc(rng, self.irc_share)
        mask, window, ranges = draw_allocation(rng)
        slot = rj.draw_slot(rng, rj.draw_orders(rng), ranges, mask, irc)
        bases = tc.job_bases(case)
        slot.write(case.memory, bases["y"], bases["chan"])
        desc = case.descriptor(self.next_tag(), 0, slot.orders, ranges, mask, window, bases, irc=irc)
        job = Job(ring, desc, fault)
        if fault is None:
            job.source = rj.Source(slot, ranges, window, bases, ring, irc)
        return job

    def feedback(self, ring, fault):
        case = self.case
        rng = self.rng
        if self.sources and rng.random() < 0.6:
            source = self.sources[int(rng.integers(0, len(self.sources)))]
        else:
            source = rj.earlier_slot(case, rng, self.next_tag(), rj.draw_irc(rng, self.irc_share))
        bases = tc.job_bases(case)
        bases["chan"] = source.bases["chan"]
        bases["mf"] = source.bases["mf"]
        while True:
            ranges = rj.draw_subset(rng, source.ranges)
            window = rj.draw_window(rng, source.slot.mask, source.window)
            if window is None:
                continue
            count = rj.task_count(source.slot.mask, window, ranges)
            if 1 <= count <= MAX_TASKS:
                break
        floor = rj.FLOORS[int(rng.integers(0, len(rj.FLOORS)))]
        desc = case.descriptor(self.next_tag(), 1, source.slot.orders, ranges, source.slot.mask, window, bases,
                               floor=floor, irc=source.irc)
        plan = thm_model.plan_job(desc)
        case.memory.write(bases["prior"], source.slot.priors(rng, plan, float(rng.uniform(0.5, 4.0)),
                                                             rng.random() < 0.1))
        return Job(ring, desc, fault)

    def precoder(self, ring):
        rng = self.rng
        fault = None
        if rng.random() < PRECODER_FAULT_SHARE:
            fault = PRECODER_FAULTS[int(rng.integers(0, len(PRECODER_FAULTS)))]
        job = Job(ring, rj.precoder_descriptor(self.case, rng, self.next_tag(), MAX_TASKS), fault)
        if fault is not None:
            self.place_read_fault(job)
            self.stats["faults"] += 1
        return job

    def draw_job(self, ring, in_reset_phase):
        rng = self.rng
        # Without precoder jobs no number is drawn, so the earlier mixes
        # keep their jobs
        if self.prec_share > 0 and rng.random() < self.prec_share:
            return self.precoder(ring)
        feedback = rng.random() < 0.35
        fault = None
        if rng.random() < self.fault_share:
            kinds = FEEDBACK_FAULTS if feedback else FIRST_PASS_FAULTS
            if in_reset_phase:
                kinds = [kind for kind in kinds if kind not in ("prior_first", "prior_second")]
            fault = kinds[int(rng.integers(0, len(kinds)))]
        job = self.feedback(ring, fault) if feedback else self.first_pass(ring, fault)
        if job.desc["irc"] and fault in ("chan", "hhy") and rng.random() < 0.5:
            # the covariance half of an IRC channel record, or the whitened
            # Gram record that an IRC feedback job reads in its place
            job.fault = fault = "cov" if fault == "chan" else "record"
        if fault is not None:
            self.place_read_fault(job)
            self.stats["faults"] += 1
        return job

    # Faults on the reads of one task of the job. Write faults are placed
    # after the model has run, on a beat that the job writes.

    def place_read_fault(self, job):
        rng = self.rng
        case = self.case
        if job.fault in ("desc", "write"):
            return
        plan = thm_model.plan_job(job.desc)
        task = plan["tasks"][int(rng.integers(0, len(plan["tasks"])))]
        if job.fault == "chan":
            address = task["chan_addr"] + 64 * int(rng.integers(0, task["nl"] + 1))
            case.faults.append((FAULT_READ, address))
        elif job.fault == "cov":
            address = task["chan_addr"] + COV_OFFSET + 64 * int(rng.integers(0, COV_BYTES // 64))
            case.faults.append((FAULT_READ, address))
        elif job.fault == "record":
            address = task["white_addr"] + 64 * int(rng.integers(0, WHITE_BYTES // 64))
            case.faults.append((FAULT_READ, address))
        elif job.fault == "y":
            symbol = task["symbols"][int(rng.integers(0, len(task["symbols"])))]
            subcarrier = 12 * task["prb"] + int(rng.integers(0, 12))
            case.faults.append((FAULT_READ, job.desc["y"][0] + 64 * (thm_model.NSC * symbol + subcarrier)))
        elif job.fault == "hhy":
            beats = 32 * task["nre"] // 64
            case.faults.append((FAULT_READ, task["mfa"] + 64 * int(rng.integers(0, beats))))
        else:
            first = task["prior_addr"]
            last = first + task["nre"] * task["bpr"]
            inside = list(range((first + 63) // 64 * 64, last - 63, 64))
            kind = {"prior_both": FAULT_READ, "prior_first": FAULT_FIRST_READ,
                    "prior_second": FAULT_LATER_READS}[job.fault]
            if not inside:
                # A beat shared with a neighbouring task has no defined read
                # order, so only a fault on every read is placed there.
                inside = [first // 64 * 64]
                kind = FAULT_READ
                job.fault = "prior_both"
            case.faults.append((kind, inside[int(rng.integers(0, len(inside)))]))

    # Software side of the rings

    def submit(self, job):
        """Waits for room at the ring's tail and writes the descriptor
        there. The doorbell is written separately."""
        case = self.case
        ring = job.ring
        slot = self.tail[ring]
        case.program.append((OP_WAIT_ROOM, tc.REG_RING[ring] + tc.REG_HEAD, slot))
        if job.fault == "desc":
            job.fetch_beat = int(self.rng.integers(0, 2))
        self.entries.append((tc.RING_BASE[ring] + 128 * slot, job))
        case.program.append((OP_DESCRIPTOR, 0, len(self.entries) - 1))
        self.jobs.append((ring, slot, job))
        self.tail[ring] = (slot + 1) % self.ring_size[ring]
        if self.tail[ring] == 0:
            self.stats["wraps"] += 1
        self.since_reset += 1

    def ring(self, jobs, gap):
        """Writes descriptors and doorbells of both rings in steps of one to
        three, with idle time, coalescing changes and short spells with
        CTRL.ENABLE clear between them."""
        case = self.case
        rng = self.rng
        pending = {0: [job for job in jobs if job.ring == 0], 1: [job for job in jobs if job.ring == 1]}
        while pending[0] or pending[1]:
            ring = int(rng.choice([r for r in (0, 1) if pending[r]]))
            # Descriptors written ahead of a doorbell need room without it
            step = min(len(pending[ring]), int(rng.integers(1, 4)), self.ring_size[ring] - 1)
            for job in pending[ring][:step]:
                self.submit(job)
            pending[ring] = pending[ring][step:]
            if rng.random() < 0.7:
                case.idle(int(rng.integers(0, gap)))
            case.write(tc.REG_RING[ring] + tc.REG_TAIL, self.tail[ring])
            self.register_events()

    def register_events(self):
        case = self.case
        rng = self.rng
        if rng.random() < 0.25:
            case.write(REG_IRQ_COUNT, int(rng.integers(0, self.cpl_size + 1)))
        if rng.random() < 0.25:
            case.write(REG_IRQ_TIMER, 0 if rng.random() < 0.3 else int(rng.integers(20, 2000)))
        if rng.random() < 0.15:
            case.write(tc.REG_CTRL, 2)
            case.idle(int(rng.integers(100, 3000)))
            case.write(tc.REG_CTRL, 3)

    def phase(self, reset, hold=False):
        case = self.case
        rng = self.rng
        first_job = len(self.jobs)
        made = [self.draw_job(int(rng.integers(0, 2)), reset) for _ in range(int(rng.integers(4, 9)))]
        self.ring(made, 2000)
        if reset:
            # Reset while the phase runs. The jobs listed so far that have
            # not completed by then are dropped, and the phase runs again
            # on rings programmed afresh.
            case.idle(int(rng.integers(200, 2500)))
            case.program.append((OP_RESET_MARK, 0, len(self.jobs)))
            case.reset(int(rng.integers(1, 17)))
            self.setup()
            again = []
            for job in made:
                copy = Job(job.ring, job.desc, job.fault)
                copy.fetch_beat = job.fetch_beat
                copy.rerun = True
                again.append(copy)
            self.ring(again, 1000)
        aborted = self.abort(made) if self.aborts and not reset else []
        if hold:
            self.hold(first_job)
        case.wait_completions(self.since_reset)
        for ring in aborted:
            case.read(tc.REG_RING[ring] + REG_ABORT, 0)
        self.sources += [job.source for job in made
                         if job.source is not None and not reset and job.ring not in aborted]

    def hold(self, first_job):
        """Idles for 4,000 cycles plus 500 per task of the phase, with no
        entry acknowledged. A phase rings at least four jobs, so the
        completion ring of at most five entries fills and retirement
        stalls. The random delays of the testbench's software fill it only
        now and then. A completion write fault armed before the hold keeps
        every entry back until it ends, which is why each phase without the
        reset holds."""
        tasks = sum(len(thm_model.plan_job(job.desc)["tasks"]) for _, _, job in self.jobs[first_job:])
        cycles = HOLD_CYCLES + HOLD_CYCLES_PER_TASK * tasks
        self.case.idle(cycles)
        self.stats["held"] += cycles

    def abort(self, made):
        """Aborts none, one or both rings after the phase's last doorbell, and
        rings up to two more jobs behind each abort. The abort comes up to
        ABORT_CYCLES_PER_TASK cycles per task of the ring's jobs in the phase
        after that doorbell, so it often meets jobs that have met a fault."""
        case = self.case
        rng = self.rng
        draw = rng.random()
        aborted = [] if draw < 0.2 else [int(rng.integers(0, 2))] if draw < 0.75 else [0, 1]
        aborted = [ring for ring in aborted if any(job.ring == ring for job in made)]
        for ring in aborted:
            tasks = sum(len(thm_model.plan_job(job.desc)["tasks"]) for job in made if job.ring == ring)
            case.idle(int(rng.integers(0, max(100, ABORT_CYCLES_PER_TASK * tasks))))
            case.write(tc.REG_RING[ring] + REG_ABORT, 1)
            if rng.random() < 0.2:
                case.idle(int(rng.integers(0, 50)))
                case.write(tc.REG_RING[ring] + REG_ABORT, 1)
        for ring in aborted:
            behind = [self.draw_job(ring, False) for _ in range(int(rng.integers(0, 3)))]
            self.ring(behind, 400)
            self.stats["aborts"] += 1
        return aborted


# -----------------------------------------------------------------------------
# Model run and files
# -----------------------------------------------------------------------------

def run_model(case, mix):
    counted = {address: "first" if kind == FAULT_FIRST_READ else "later"
               for kind, address in case.faults if kind in (FAULT_FIRST_READ, FAULT_LATER_READS)}
    memory = thm_model.Memory(read_faults=[address for kind, address in case.faults if kind == FAULT_READ],
                              counted=counted)
    for address, content in case.memory.beats.items():
        memory.beats[address] = bytearray(content)
    counter = [0]
    results = []
    for ring, slot, job in mix.jobs:
        address = tc.RING_BASE[ring] + 128 * slot
        memory.write(address, thm_model.encode_descriptor(job.desc))
        failing = address + 64 * job.fetch_beat if job.fetch_beat is not None else None
        if failing is not None:
            memory.read_faults.add(failing)
        results.append(thm_model.run_job(memory, ring, slot, address, counter))
        if failing is not None:
            memory.read_faults.discard(failing)
    return results


def place_write_faults(case, mix, results):
    rng = mix.rng
    for (ring, slot, job), result in zip(mix.jobs, results):
        if job.fault != "write" or not result["tasks"] or job.rerun:
            continue
        task = result["tasks"][int(rng.integers(0, len(result["tasks"])))]
        address = task["writes"][int(rng.integers(0, len(task["writes"])))][0]
        case.faults.append((FAULT_WRITE, address))


def outcomes(case, mix, results):
    """Expected error of every job, with the first task that meets it. A
    job may meet a fault placed for another, such as a matched-filter beat
    that two feedback jobs read, so the outcome comes from the model."""
    failed_writes = {address for kind, address in case.faults if kind == FAULT_WRITE}
    out = []
    for (ring, slot, job), result in zip(mix.jobs, results):
        if result["status"] == thm_model.ST_FETCH_ERR:
            out.append((OUT_FETCH, 0))
            continue
        write_task = None
        for number, entry in enumerate(result["tasks"]):
            if any(address in failed_writes for address, _, _ in entry["writes"]):
                write_task = number
                break
        if result["status"] == thm_model.ST_READ_ERR:
            if write_task is not None:
                raise SystemExit("ring %d slot %d meets both a read and a write fault" % (ring, slot))
            out.append((OUT_READ, result["first_failed"]))
        elif write_task is not None:
            out.append((OUT_WRITE, write_task))
        else:
            out.append((OUT_NONE, 0))
    return out


def write_files(args, case, mix, results, out):
    tc.write_image(args.out, case)
    with open(os.path.join(args.out, "top_desc.txt"), "w") as handle:
        handle.write("%x\n" % len(mix.entries))
        for address, job in mix.entries:
            data = thm_model.encode_descriptor(job.desc)
            fail = 0 if job.fetch_beat is None else job.fetch_beat + 1
            handle.write("%s %x %s %s\n" % (hexfield(address, 40), fail,
                                            hexfield(int.from_bytes(data[:64], "little"), 512),
                                            hexfield(int.from_bytes(data[64:], "little"), 512)))
    with open(os.path.join(args.out, "top_err.txt"), "w") as handle:
        handle.write("%x\n" % len(out))
        for kind, first in out:
            handle.write("%x %s\n" % (kind, hexfield(first, 16)))
    tc.write_expected(args.out, results)


def generate(args, number, aborts=False, irc_share=0.0, prec_share=0.0):
    rng = np.random.default_rng((ABORT_SEED_BASE if aborts else SEED_BASE) + number)
    case = tc.Case(rng)
    mix = ErrorMix(case, rng, number, aborts, irc_share, prec_share)
    mix.setup()
    reset_phase = int(rng.integers(1, PHASES))
    # Every phase without the reset holds the completion ring, so that it
    # fills whatever the timing of the block
    for phase in range(PHASES):
        mix.phase(phase == reset_phase, hold=phase != reset_phase)
    for ring in (0, 1):
        case.read(tc.REG_RING[ring] + tc.REG_HEAD, mix.tail[ring])
    case.read(tc.REG_ERR, 0)

    results = run_model(case, mix)
    place_write_faults(case, mix, results)
    out = outcomes(case, mix, results)
    if prec_share > 0:
        failed = sum(1 for (_, _, job), (kind, _) in zip(mix.jobs, out) if job.desc.get("prec") and kind == OUT_READ)
        if failed < 2:
            raise SystemExit("%s: %d precoder jobs meet a failed channel beat, expected two or more"
                             % (args.case, failed))
    write_files(args, case, mix, results, out)

    names = ("none", "read", "write", "fetch")
    for (ring, slot, job), result, (kind, first) in zip(mix.jobs, results, out):
        print("ring %d slot %d %-9s tasks %2d fault %-12s outcome %s from task %d" % (
            ring, slot, tc.STATUS_NAMES[result["status"]], len(result["tasks"]), job.fault or "-",
            names[kind], first))
    print("%s: ring sizes %d and %d, completion ring %d, %d jobs, %d tasks, %d faults, %d wraps, %d aborts%s" % (
        args.case, mix.ring_size[0], mix.ring_size[1], mix.cpl_size, len(mix.jobs),
        sum(len(result["tasks"]) for result in results), len(case.faults), mix.stats["wraps"],
        mix.stats["aborts"], ", ring held %d cycles" % mix.stats["held"] if mix.stats["held"] else ""))


def register(name):
    """Returns the generator of rnd_err_N or rnd_err_abort_N for any positive
    N, or None. The mix depends on the name alone, whatever the seed of the
    command line."""
    prefix, _, number = name.rpartition("_")
    if prefix in ("rnd_err", "rnd_err_abort") and number.isdigit() and int(number) > 0:
        return lambda args, rng: generate(args, int(number), prefix == "rnd_err_abort")
    if prefix in ("rnd_irc_err", "rnd_irc_err_abort") and number.isdigit() and int(number) > 0:
        return lambda args, rng: generate(args, int(number), prefix == "rnd_irc_err_abort", rj.IRC_SHARE)
    if prefix == "rnd_prec_err" and number.isdigit() and int(number) > 0:
        return lambda args, rng: generate(args, int(number), False, rj.IRC_SHARE, rj.PREC_SHARE)
    return None
