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
