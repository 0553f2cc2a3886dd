#!/usr/bin/env python3
"""Stimulus of ep_alloc_reset, epoch-loop segments cut by reset (pre script)."""

import json
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_check  # noqa: E402
import ep_program as ep  # noqa: E402
import lat_ref as ref  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
GRANT_CYCLE = ep_check.ALLOC_START
PUBLISH_CYCLE = ep_check.PUBLISH_CYCLE
RESET_EPOCH = 3
LAST_EPOCHS = 4
FLOOR_LIMIT_BIT = 4
CAP_SAT_BITS = 0xC
FLOOR_TOTAL = 320000
# segment 0 shows the grant on o_irq from this cycle, in the epoch before its reset
GRANT_WATCH = RESET_EPOCH * EPOCH + 100
PUBLISH_FROM = 300


def reset_offsets():
    """Planned epoch cycles of the resets, as (cycle, offset from the grant, placement)."""
    before = [20, 150, 277, 292, 293, 294, 310]
    grant = list(range(-1, 4))
    search = [8, 40, 64, 100, 127, 128, 129, 131, 132, 160, 200, 227, 228]
    # walks, remainder promotion and pricing of both builds lie in this band
    walk = list(range(229, 269))
    publish = [280, 300] + list(range(316, 324)) + [330, 400]
    offsets = sorted(set(grant + search + walk + publish))

    # Let the bench move the resets by the grant and publish cycles it sees at o_irq
    placed = {c: "FIXED" for c in before}
    placed.update({GRANT_CYCLE + o: "PUBLISH" if o >= PUBLISH_FROM else "GRANT"
                   for o in offsets})
    return [(c, c - GRANT_CYCLE, placed[c]) for c in sorted(placed)]


def watch_grant(prog):
    """Clear the interrupt and let the capping controller's saturation show the next grant.

    The floors of segment 0 sum above the top of the grant range once the allocator has
    published them, so the bottom of the range meets the top and every later grant
    saturates on one side.
    """
    prog.at(GRANT_WATCH)
    prog.write("IRQ_STATUS", CAP_SAT_BITS | 1 << FLOOR_LIMIT_BIT)
    prog.write("IRQ_ENABLE", CAP_SAT_BITS)
    prog.add(f"WATCH GRANT {GRANT_CYCLE}")


def segment(prog, number, last):
    """Settings that differ from segment to segment, so stale state shows."""
    rng = prog.rng
    na = prog.na
    prog.lines = []
    prog.at(0)
    if number == 0:
        prog.add(f"WATCH PUBLISH {PUBLISH_CYCLE}")

    # Read the targets in cycle 0, before anything can have published
    prog.add("TARGETS", 3 * na)
    gated = set(rng.sample(range(ref.NCORE), rng.choice([0, 2, 5]))) if number else set()
    for core in range(ref.NCORE):
        prog.add(f"GATE {core} {int(core in gated)}")
    prog.activity(-1, rng.randrange(300, 1001))
    extra = {"LIM_FAST_MW": rng.randrange(90000, 170001, 500)}
    if number == 0:
        # floors above the budget set the floor-limit interrupt on the first result
        prog.write("IRQ_ENABLE", 1 << FLOOR_LIMIT_BIT)
        for k in range(na):
            prog.write("ALLOC_FLOOR_MW", FLOOR_TOTAL // na, k)
    else:
        for k in rng.sample(range(na), min(na, 12)):
            if number % 2:
                prog.write("ALLOC_WEIGHT", rng.randrange(256), k)
            prog.write("ALLOC_CEIL_MW", rng.choice([3000, 9000, 20000, 0xFFFF]), k)
            prog.write("ALLOC_FLOOR_MW", rng.choice([0, 0, 500, 2000]), k)
    ep.setup_tables(prog, extra)

    # Read the targets again before the first run of the segment publishes
    prog.at(EPOCH + 100)
    prog.add("TARGETS", 3 * na)
    if number == 0:
        watch_grant(prog)
    ep.run_epochs(prog, 1, LAST_EPOCHS if last else reset_epoch(number) - 1)
    return sorted(prog.lines)


def reset_epoch(number):
    """Epoch of the reset that ends a segment, one later in segment 0 to see the grant."""
    return RESET_EPOCH + 1 if number == 0 else RESET_EPOCH


def main():
    args = ep.program_args("ep_reset_program", __doc__)
    if args is None:
        return 1
    prog = ep.Program(args.variant, args.seed)
    offsets = reset_offsets()
    text = []
    plan = []
    for number in range(len(offsets) + 1):
        last = number == len(offsets)
        lines = segment(prog, number, last)
        text += [f"{cycle} {line}\n" for cycle, _, line in lines]
        if last:
            end = max(cycle for cycle, _, _ in lines) + 1
            text.append(f"{end} END\n")
            break
        cycle, offset, placed = offsets[number]
        length = prog.rng.choice([1, 1, 2, 3, 4])
        at = reset_epoch(number) * EPOCH + cycle
        text.append(f"{at} RESET {length} {placed}\n")
        plan.append({"reset_cycle": at, "reset_len": length, "epoch_cycle": cycle,
                     "grant_offset": offset, "placed": placed.lower()})
    case = Path(args.case_dir)
    (case / "program.txt").write_text("".join(text))
    meta = {"variant": args.variant, "seed": args.seed, "test": args.test,
            "grant_cycle": GRANT_CYCLE, "publish_cycle": PUBLISH_CYCLE,
            "watch": {"publish": 0, "grant": GRANT_WATCH},
            "floor_limit_bit": FLOOR_LIMIT_BIT, "segments": plan,
            "check": {"chain": True}}
    (case / "program.json").write_text(json.dumps(meta, indent=1))
    placed = {kind: sum(1 for p in plan if p["placed"] == kind)
              for kind in ("fixed", "grant", "publish")}
    print(f"ep_reset_program: {len(plan) + 1} segments, resets from grant offset "
          f"{plan[0]['grant_offset']} to {plan[-1]['grant_offset']}, {placed['grant']} of "
          f"them placed from the grant (epoch cycle {GRANT_CYCLE} planned), "
          f"{placed['publish']} from the publish ({PUBLISH_CYCLE} planned) and "
          f"{placed['fixed']} at fixed epoch cycles, {len(text)} lines written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
