#!/usr/bin/env python3
"""Check the first grant after every reset of spec_cap_reset_run (post script)."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_check  # noqa: E402
import ep_log  # noqa: E402
import lat_ref as ref  # noqa: E402
import post  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
SHOW = 25

# The estimator and averager results of epoch 1 arrive in epoch cycles 292 and 293, long
# before the first grant, and the allocator's only after it
STATUS_BEFORE = 0x3
STATUS_AFTER = 0x7


def placed_reads(lines):
    """(setup cycle, register, element, value, PSLVERR) of every placed read of a segment."""
    out = []
    for raw in lines:
        fields = raw.split()
        if fields[:1] == ["RAT"]:
            out.append((int(fields[1]), fields[2], int(fields[3]), int(fields[4], 16),
                        int(fields[5])))
    return out


def first_grant(checker, integ, floor_sum):
    """Grant of the capping run of epoch 1 from an integrator and a floor sum."""
    start = EPOCH + ep_check.CAP_START
    regs = checker.regs.at(start)
    log = checker.log
    avg = {"fast_mw": checker.result(1, "AVG_FAST_MW"),
           "short_mw": checker.result(1, "AVG_SHORT_MW"),
           "long_mw": checker.result(1, "AVG_LONG_MW")}
    cur = [log.latest(log.cur[r], start) for r in range(ref.NRAIL)]
    therm = [log.latest(log.therm[k], start) for k in range(ref.NCLUSTER)]
    cap = ref.CapCtrl()
    cap.integ = integ
    return cap.update(avg, cur, therm, floor_sum, ep_log.cap_cfg(regs),
                      ep_log.ct_cfg(regs))["grant_mw"]


def main():
    args, case, meta, hdr = ep_check.post_args("spec_cap_reset_check", __doc__)
    plan = meta["segments"]
    grant_cycle = meta["first_grant"]
    failures = []

    def fail(text):
        failures.append(text)
        if len(failures) <= SHOW:
            print(f"  MISMATCH {text}", flush=True)

    # Check every segment from reset with the epoch chain
    checkers = ep_check.check_segments(case / "bench.log", hdr, meta, args.variant,
                                       quiet=True)
    failures += [text for checker in checkers for text in checker.failures]
    segments = ep_log.read_segments(case / "bench.log", args.variant)
    if len(checkers) != len(plan):
        fail(f"{len(checkers)} segments in the log, the program has {len(plan)}")

    read_cycles = {"CAP_GRANT_MW": set(), "RESULT_STATUS": set()}
    previous = None
    for number, (checker, (lines, log)) in enumerate(zip(checkers, segments)):
        label = f"segment {number}: "
        want = plan[number] if number < len(plan) else {}
        if "reset_cycle" in want and log.reset_cycle != want["reset_cycle"]:
            fail(f"{label}reset in cycle {log.reset_cycle}, planned in {want['reset_cycle']}")
        if 1 not in log.results or 2 not in log.results:
            fail(f"{label}the results of epochs 1 and 2 were not read")
            continue

        # Model grant of the first run, from I = 0 and a floor sum of 0
        grant = first_grant(checker, 0, 0)
        if grant == 0:
            fail(f"{label}the model's first grant is 0, so a read cannot show its update")
        reads = placed_reads(lines)
        if len(reads) != len(want.get("reads", [])):
            fail(f"{label}{len(reads)} placed reads in the log, the program has "
                 f"{len(want.get('reads', []))}")
        for cycle, name, _, value, slverr in reads:
            if slverr:
                fail(f"{label}{name} read in cycle {cycle} answered PSLVERR")
                continue
            if name == "CAP_GRANT_MW":
                expected = grant if cycle >= grant_cycle else 0
            elif name == "RESULT_STATUS" and cycle != grant_cycle:
                expected = STATUS_AFTER if cycle > grant_cycle else STATUS_BEFORE
            else:
                continue
            read_cycles[name].add(cycle)
            if value != expected:
                fail(f"{label}{name} read in cycle {cycle}: {value:#x}, expected "
                     f"{expected:#x}")
        print(f"spec_cap_reset_check: {label}first grant {grant} mW in cycle {grant_cycle} "
              f"from I = 0 and a floor sum of 0, {len(reads)} placed reads", flush=True)

        # A kept integrator or floor sum must give another first grant
        if previous is not None:
            integ, floor_sum = previous
            kept_integ = first_grant(checker, integ, 0)
            kept_floor = first_grant(checker, 0, floor_sum)
            print(f"spec_cap_reset_check: {label}an integrator of {integ} kept through the "
                  f"reset would grant {kept_integ} mW, a floor sum of {floor_sum} mW "
                  f"{kept_floor} mW", flush=True)
            if integ == 0 or kept_integ == grant:
                fail(f"{label}the grant does not tell a kept integrator ({integ}) from I = 0")
            if floor_sum == 0 or kept_floor == grant:
                fail(f"{label}the grant does not tell a kept floor sum ({floor_sum} mW) "
                     f"from 0")
        lo = checker.result(2, "CAP_INTEG_LO")
        hi = checker.result(2, "CAP_INTEG_HI")
        floor_sum = checker.result(2, "ALLOC_FLOOR_SUM_MW")
        if lo is not None and hi is not None and floor_sum is not None:
            previous = (ep_check.signed((hi << 32) | lo, 64), floor_sum)

    # The reads together place the update of the grant in its own cycle
    for name, cycles in (("CAP_GRANT_MW", (grant_cycle - 1, grant_cycle)),
                         ("RESULT_STATUS", (grant_cycle - 1, grant_cycle + 1))):
        missing = [c for c in cycles if c not in read_cycles[name]]
        if missing:
            fail(f"{name} was not read in cycles {missing}")
    kinds = sorted({p["epoch_cycle"] for p in plan if "epoch_cycle" in p})
    print(f"spec_cap_reset_check: {len(checkers)} segments, resets at epoch cycles {kinds} of "
          f"epoch 3, {len(failures)} failures", flush=True)
    return post.verdict("spec_cap_reset_check", failures)


if __name__ == "__main__":
    sys.exit(main())
