#!/usr/bin/env python3
"""Stimulus of spec_cap_reset_run, capping runs cut by reset (pre script)."""

import json
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_check  # noqa: E402
import ep_program as ep  # noqa: E402
import lat_ref as ref  # noqa: E402
import plant as plant_model  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
RESET_EPOCH = 3
CAP_RESULT = ep_check.CAP_START + 32
FIRST_GRANT = EPOCH + CAP_RESULT
PROBE_CYCLE = 1000

# Fast limit above the bench's power and floors above the first grant, so that a kept
# integrator or a kept floor sum changes the first grant after reset
FAST_LIMIT = 52000
FLOOR_TOTAL = 48000
ACTIVITY = 500

# Reads placed around the first grant, as (first setup cycle, registers). Reads of one
# list are two cycles apart, so the lists alternate in parity and together read the
# grant in the cycle before and in the cycle of its update.
READ_LISTS = [
    (FIRST_GRANT - 3, ["RESULT_STATUS", "CAP_GRANT_MW", "RESULT_STATUS", "CAP_GRANT_MW"]),
    (FIRST_GRANT - 4, ["CAP_GRANT_MW", "RESULT_STATUS", "CAP_GRANT_MW", "RESULT_STATUS"]),
    (FIRST_GRANT - 5, ["CAP_GRANT_MW", "CAP_GRANT_MW", "RESULT_STATUS", "CAP_GRANT_MW",
                       "RESULT_STATUS"]),
]

# Epoch cycle and length of each reset, a run in progress and the run's result cycle
RESETS = [(310, 2), (CAP_RESULT, 1), (310, 1), (CAP_RESULT, 3), (310, 4), (CAP_RESULT, 2)]


def settings(prog):
    """Estimator weights, fast limit and floors, committed before the boundary of epoch 1."""
    case = plant_model.load_case()
    plant = plant_model.Plant(case, plant_model.vf_reset(prog.hdr))
    cal = plant_model.calibration(plant)
    prog.activity(-1, ACTIVITY)
    for q in range(ref.NPSTATE):
        for e in range(ref.NEVENT):
            prog.write("EST_WEIGHT", cal["weight"][q][e], 8 * q + e)
    prog.write("EST_DYN_SCALE", cal["dyn_scale"])
    prog.write("LIM_FAST_MW", FAST_LIMIT)
    prog.write("LIM_ENABLE", 1)
    for k in range(prog.na):
        prog.write("ALLOC_FLOOR_MW", FLOOR_TOTAL // prog.na, k)
    prog.commit()
    if prog.cursor >= EPOCH:
        raise SystemExit(f"spec_cap_reset_program: settings run to cycle {prog.cursor}, past "
                         f"the boundary of epoch 1")


def segment(prog, number, last):
    """One segment from reset: settings, the probe, the placed reads and two epochs."""
    prog.lines = []
    prog.at(0)
    settings(prog)
    prog.at(PROBE_CYCLE)
    prog.add("PROBE")
    first, names = READ_LISTS[number % len(READ_LISTS)]
    prog.at(first)
    prog.add("READS " + " ".join(names))
    ep.run_epochs(prog, 1, RESET_EPOCH if last else RESET_EPOCH - 1)
    return sorted(prog.lines), first, names


def main():
    args = ep.program_args("spec_cap_reset_program", __doc__)
    if args is None:
        return 1
    prog = ep.Program(args.variant, args.seed)
    text = []
    plan = []
    for number in range(len(RESETS) + 1):
        last = number == len(RESETS)
        lines, first, names = segment(prog, number, last)
        text += [f"{cycle} {line}\n" for cycle, _, line in lines]
        entry = {"reads_from": first, "reads": names}
        if last:
            text.append(f"{max(c for c, _, _ in lines) + 1} END\n")
            plan.append(entry)
            break
        offset, length = RESETS[number]
        at = RESET_EPOCH * EPOCH + offset
        text.append(f"{at} RESET {length} FIXED\n")
        entry.update({"reset_cycle": at, "reset_len": length, "epoch_cycle": offset})
        plan.append(entry)
    case = Path(args.case_dir)
    (case / "program.txt").write_text("".join(text))
    meta = {"variant": args.variant, "seed": args.seed, "test": args.test,
            "first_grant": FIRST_GRANT, "segments": plan, "check": {"chain": True}}
    (case / "program.json").write_text(json.dumps(meta, indent=1))
    print(f"spec_cap_reset_program: {len(plan)} segments, resets at epoch cycles "
          f"{[r for r, _ in RESETS]} of epoch {RESET_EPOCH}, reads from cycles "
          f"{[p['reads_from'] for p in plan]}, {len(text)} lines written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
