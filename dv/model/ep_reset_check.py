#!/usr/bin/env python3
"""Check each reset segment of ep_alloc_reset against the model (post script)."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_check  # noqa: E402
import lat_ref as ref  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
STATUS_SOURCES = 0x7FC
# The epoch schedule has the allocator done by epoch cycle 700
PUBLISH_BY = 700
SHOW = 25


def measured_publish(log):
    """Epoch cycle of the publish, one cycle before the first interrupt rise after cycle 0."""
    rises = [c for c, v in zip(log.irq.cycles, log.irq.values) if v == 1 and c > 0]
    return (rises[0] - 1) % EPOCH if rises else None


def main():
    args, case, meta, hdr = ep_check.post_args("ep_reset_check", __doc__)
    plan = meta["segments"]
    failures = []

    def fail(text):
        failures.append(text)
        if len(failures) <= SHOW:
            print(f"  MISMATCH {text}", flush=True)

    # Check every segment from reset with the epoch chain
    checkers = ep_check.check_segments(case / "bench.log", hdr, meta, args.variant,
                                       quiet=True)
    failures += [text for checker in checkers for text in checker.failures]
    if len(checkers) != len(plan) + 1:
        fail(f"{len(checkers)} segments in the log, the program has {len(plan) + 1}")

    # Take the schedule from the floor-limit interrupt of segment 0
    publish = measured_publish(checkers[0].log)
    shift = 0
    if publish is None:
        fail("no floor-limit interrupt in segment 0, the publish cycle is not known")
        publish = meta["publish_cycle"]
    else:
        shift = publish - meta["publish_cycle"]
        grant = meta["grant_cycle"] + shift
        print(f"ep_reset_check: the allocator publishes at epoch cycle {publish}, so its "
              f"grant is at epoch cycle {grant}, {shift:+d} cycles from the planned "
              f"{meta['grant_cycle']}, and the resets placed from the grant move with it",
              flush=True)
        if publish > PUBLISH_BY:
            fail(f"the allocator publishes at epoch cycle {publish}, after {PUBLISH_BY}")

    grant_offsets = set()
    promoted = 0
    compared = 0
    for number, checker in enumerate(checkers):
        log = checker.log
        before = len(checker.failures)

        # Targets and interrupt sources stay at reset until the first result of the segment
        first_result = EPOCH + publish
        target_reads = 0
        for cycle, name, elem, value in log.reads:
            if name == "ALLOC_TARGET" and cycle < first_result:
                target_reads += 1
                checker.compare(f"cycle {cycle} ALLOC_TARGET[{elem}] before the first result",
                                value, 0)
            if name == "IRQ_STATUS" and cycle < EPOCH + ep_check.EST_CYCLE:
                checker.compare(f"cycle {cycle} IRQ_STATUS sources other than telemetry "
                                f"before the first result", value & STATUS_SOURCES, 0)
        if target_reads < 2 * checker.na:
            checker.fail(f"only {target_reads} target reads before the first result")

        # The reset must fall where the program put it, moved with the schedule
        if number < len(plan):
            want = plan[number]
            moved = shift if want["placed"] == "grant" else 0
            checker.compare(f"first reset cycle ({want['placed']} placement)",
                            log.reset_cycle, want["reset_cycle"] + moved)
            grant_offsets.add(want["grant_offset"])
        if checker.cases:
            promoted += checker.cases["promoted"]
        compared += checker.checked
        failures += checker.failures[before:]

    for needed in (0, 320):
        if needed not in grant_offsets:
            fail(f"no reset at grant offset {needed}")
    offsets = sorted(grant_offsets) or [None]
    print(f"ep_reset_check: {len(checkers)} segments, resets at {len(grant_offsets)} grant "
          f"offsets from {offsets[0]} to {offsets[-1]}, {promoted} runs with "
          f"promotion, {compared} values compared, {len(failures)} failures", flush=True)
    if promoted == 0:
        fail("no allocator run promoted, so the rotation pointer was never seen")
    if failures:
        print("ep_reset_check: FAIL")
        return 1
    print("ep_reset_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
