# =============================================================================
# reg_rules.py : jobs of the register rules case
# =============================================================================

import os

import thm_model
import top_cases as tc
from fixedpoint import hexfield

CASE = "reg_rules"

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------
# The testbench task in dv/tb_top/tb_top_regs.svh rings these jobs in the
# order below and relies on it. Descriptors marked posted are not in the
# memory image. The testbench writes them into their slot from
# top_post.txt, in file order, over the descriptor that ran there before.
#
#   name  ring  slot  tasks  posted
#   A0    0     0     2      no
#   A1    0     1     2      no
#   A2    0     0     2      yes
#   A3    0     0     2      yes
#   B0    1     0     8      no
#   B1    1     1     2      no
#   B2    1     2     2      no
#   B3    1     3     2      no
#   B4    1     4     2      no

JOBS = (
    ("A0", 0, 0, [(10, 10)], False),
    ("A1", 0, 1, [(20, 20)], False),
    ("A2", 0, 0, [(30, 30)], True),
    ("A3", 0, 0, [(40, 40)], True),
    ("B0", 1, 0, [(50, 53)], False),
    ("B1", 1, 1, [(60, 60)], False),
    ("B2", 1, 2, [(70, 70)], False),
    ("B3", 1, 3, [(80, 80)], False),
    ("B4", 1, 4, [(90, 90)], False),
)

TAG_BASE = 0x4E000000

# -----------------------------------------------------------------------------
# Register fields and timing of the interface chapter
# -----------------------------------------------------------------------------
# Cycles from a handshake at the ports to its effect (sections 4.1, 4.5 and
# 4.7). The testbench adds them to the cycles it sees at the ports.
TIMING = (
    ("read_value", 1),      # a read returns the value of this cycle
    ("entry_test", 3),      # entry's write response to irq, by the threshold test
    ("entry_start", 4),     # entry's write response to a timer count of zero
    ("head_start", 2),      # C_HEAD write to a timer count of zero
    ("count_write", 2),     # IRQ_COUNT write to irq, by the threshold test
    ("timer_write", 1),     # IRQ_TIMER write to its first comparison
    ("expiry", 1),          # timer expiry to irq
    ("status_clear", 1),    # IRQ_STATUS write of one to irq low
    ("perf_clear", 2),      # PERF_CLEAR write to counters at zero
    ("write_response", 1),  # register write taken to BVALID
    ("read_response", 2),   # read accepted to RVALID
)

ALL_ONES = 0xFFFFFFFF
MULTIPLIERS = 96 + 96 + 16 + 20 + 8

# Register map (section 4.2) in the order of the field test: offset, access,
# bits of the fields, and the read of the fields after the test's write.
# Index fields that are checked take ones above the field and zero in it,
# because ones in the field would be refused.
FIELDS = (
    (0x000, "RO", 0xFFFFFFFF, 0x544D0101),
    (0x004, "RW", 0x00000007, 0x00000003),
    (0x008, "RO", 0x0000000F, 0),
    (0x00C, "W1C", 0x00000007, 0),
    (0x010, "W1C", 0x00000003, 0),
    (0x014, "RW", 0x00000003, 0x00000003),
    (0x018, "RW", 0x0000FFFF, 0x0000FFFF),
    (0x01C, "RW", 0x00FFFFFF, 0x00FFFFFF),
    (0x080, "RW", 0xFFFFFFC0, 0xFFFFFFC0),
    (0x084, "RW", 0x000000FF, 0x000000FF),
    (0x088, "RW", 0x0000FFFF, 0x0000FFFF),
    (0x08C, "RO", 0x0000FFFF, 0),
    (0x090, "index", 0x0000FFFF, 0),
) + tuple(
    (ring + offset, access, mask, value)
    for ring in tc.REG_RING
    for offset, access, mask, value in (
        (0x00, "RW", 0xFFFFFF80, 0xFFFFFF80),
        (0x04, "RW", 0x000000FF, 0x000000FF),
        (0x08, "RW", 0x0000FFFF, 0x0000FFFF),
        (0x0C, "RO", 0x0000FFFF, 0),
        (0x10, "index", 0x0000FFFF, 0),
        (0x14, "RW", 0x00000001, 0),
    )
) + ((0x12C, "RO", 0xFFFFFFFF, MULTIPLIERS),)

# IRQ_COUNT written while this many completions wait, and the values written
UNACKNOWLEDGED = 3
COUNT_STEPS = (4, 3, 2, 0, 0xFFFF)


def field_writes():
    """Write data, strobes and expected read of each register of the map."""
    rows = []
    for address, access, mask, value in FIELDS:
        data = ALL_ONES & ~mask if access == "index" else ALL_ONES
        rows.append((address, data, 0xF, value & mask))
    return rows


def count_steps():
    """Whether each IRQ_COUNT write sets IRQ_STATUS.CPL (section 4.5)."""
    return [(value, int(UNACKNOWLEDGED >= max(value, 1))) for value in COUNT_STEPS]


def build(case):
    placed = []
    for number, (name, ring, slot, ranges, posted) in enumerate(JOBS):
        allocation = tc.Slot(case.rng, [2], tc.prbs_of(ranges), tc.DMRS_2_11)
        bases = tc.job_bases(case)
        allocation.write(case.memory, bases["y"], bases["chan"])
        desc = case.descriptor(TAG_BASE + number, 0, allocation.orders, ranges, allocation.mask, (0, 13), bases)
        address = tc.RING_BASE[ring] + 128 * slot
        if not posted:
            case.memory.write(address, thm_model.encode_descriptor(desc))
        placed.append((name, ring, slot, address, desc, posted))
    return placed


# -----------------------------------------------------------------------------
# Model run
# -----------------------------------------------------------------------------

def run_model(case, placed):
    memory = thm_model.Memory()
    for address, content in case.memory.beats.items():
        memory.beats[address] = bytearray(content)
    counter = [0]
    results = []
    for name, ring, slot, address, desc, posted in placed:
        memory.write(address, thm_model.encode_descriptor(desc))
        results.append(thm_model.run_job(memory, ring, slot, address, counter))
    return results


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def write_files(args, case, placed, results):
    tc.write_image(args.out, case)

    posts = [(address, thm_model.encode_descriptor(desc)) for _, _, _, address, desc, posted in placed if posted]
    with open(os.path.join(args.out, "top_post.txt"), "w") as handle:
        handle.write("%x\n" % len(posts))
        for address, data in posts:
            handle.write("%s %s %s\n" % (hexfield(address, 40), hexfield(int.from_bytes(data[:64], "little"), 512),
                                         hexfield(int.from_bytes(data[64:], "little"), 512)))

    tc.write_expected(args.out, results)

    lines = ["t %s %d" % item for item in TIMING]
    lines += ["r %s %s %x %s" % (hexfield(address, 12), hexfield(data, 32), strb, hexfield(want, 32))
              for address, data, strb, want in field_writes()]
    lines += ["c %s %d" % (hexfield(value, 16), rise) for value, rise in count_steps()]
    with open(os.path.join(args.out, "top_rules.txt"), "w") as handle:
        handle.write("%x\n" % len(lines))
        handle.write("".join(line + "\n" for line in lines))


# -----------------------------------------------------------------------------
# Generator
# -----------------------------------------------------------------------------
# The register program holds only the closing reads. Every other access is
# made by the testbench task, which needs the port timing.

def generate(args, rng):
    case = tc.Case(rng)
    placed = build(case)
    case.read(tc.REG_RING[0] + tc.REG_HEAD, 1)
    case.read(tc.REG_RING[1] + tc.REG_HEAD, 5)
    case.read(tc.REG_ERR, 0)

    results = run_model(case, placed)
    for (name, ring, slot, _, _, _), job in zip(placed, results):
        if job["status"] != thm_model.ST_DONE:
            raise SystemExit("%s: the model does not complete the job" % name)
        print("%s ring %d slot %d %-9s tasks %d" % (name, ring, slot, tc.STATUS_NAMES[job["status"]],
                                                   len(job["tasks"])))
    write_files(args, case, placed, results)


def register(name):
    """Returns the generator of the case, or None for another name."""
    return generate if name == CASE else None
