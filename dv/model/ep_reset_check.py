#!/usr/bin/env python3
"""Check each reset segment of ep_alloc_reset against the model (post script)."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_check  # noqa: E402
import lat_ref as ref  # noqa: E402
import post  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
STATUS_SOURCES = 0x7FC
# the epoch schedule has the grant by epoch cycle 362 and the allocator done by 700
GRANT_BY = 362
PUBLISH_BY = 700
SHOW = 25


def seen_cycle(log, after):
    """Epoch cycle of the event shown by the first o_irq rise after a cycle, one cycle before it."""
    rises = [c for c, v in zip(log.irq.cycles, log.irq.values) if v == 1 and c > after]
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

    # Take the grant and publish cycles from the interrupts of segment 0
    seen = {}
    shift = {"fixed": 0, "grant": 0, "publish": 0}
    for name, source in (("grant", "capping saturation"), ("publish", "floor-limit")):
        planned = meta[f"{name}_cycle"]
        seen[name] = seen_cycle(checkers[0].log, meta["watch"][name])
        if seen[name] is None:
            fail(f"no {source} interrupt in segment 0, the {name} cycle is not known")
            seen[name] = planned
        shift[name] = seen[name] - planned
        print(f"ep_reset_check: the {source} interrupt shows the {name} at epoch cycle "
              f"{seen[name]}, {shift[name]:+d} cycles from the planned {planned}, and the "
              f"resets placed from the {name} move with it", flush=True)
    publish = seen["publish"]
    run = publish - seen["grant"]
    if seen["grant"] > GRANT_BY:
        fail(f"the grant comes at epoch cycle {seen['grant']}, after {GRANT_BY}")
    if publish > PUBLISH_BY:
        fail(f"the allocator publishes at epoch cycle {publish}, after {PUBLISH_BY}")
    if run != ep_check.ALLOC_CYCLES:
        fail(f"the allocator publishes {run} cycles after its grant, the specification "
             f"has {ep_check.ALLOC_CYCLES}")

    grant_offsets = set()
    publish_offsets = set()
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
            checker.compare(f"first reset cycle ({want['placed']} placement)",
                            log.reset_cycle, want["reset_cycle"] + shift[want["placed"]])
            grant_offsets.add(want["grant_offset"])
            if want["placed"] == "publish":
                publish_offsets.add(want["grant_offset"] - ep_check.ALLOC_CYCLES)
        if checker.cases:
            promoted += checker.cases["promoted"]
        compared += checker.checked
        failures += checker.failures[before:]

    if 0 not in grant_offsets:
        fail("no reset in the grant cycle")
    if 0 not in publish_offsets:
        fail("no reset placed in the publish cycle")
    offsets = sorted(grant_offsets) or [None]
    print(f"ep_reset_check: {len(checkers)} segments, resets at {len(grant_offsets)} grant "
          f"offsets from {offsets[0]} to {offsets[-1]}, {promoted} runs with "
          f"promotion, {compared} values compared, {len(failures)} failures", flush=True)
    if promoted == 0:
        fail("no allocator run promoted, so the rotation pointer was never seen")
    return post.verdict("ep_reset_check", failures)


if __name__ == "__main__":
    sys.exit(main())
