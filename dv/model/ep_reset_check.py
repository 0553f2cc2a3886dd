#!/usr/bin/env python3
"""Check each reset segment of ep_alloc_reset against the model (post script)."""

import contextlib
import io
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_check  # noqa: E402
import ep_log  # noqa: E402
import lat_ref as ref  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
STATUS_SOURCES = 0x7FC
SHOW = 25


def split_segments(path):
    """Lines of the log cut at every reset release, with the release and reset ticks of each."""
    segments = [[]]
    released = False
    for raw in open(path, errors="replace"):
        fields = raw.split()
        if fields[:1] == ["RST"] and fields[2] == "1":
            if released:
                segments.append([])
            released = True
        segments[-1].append(raw)
    ends = []
    for lines in segments:
        release = None
        reset = None
        for line in lines:
            fields = line.split()
            if fields[:1] != ["RST"]:
                continue
            if fields[2] == "1":
                release = int(fields[1])
            elif release is not None and reset is None:
                reset = int(fields[1])
        ends.append((release, reset))
    return segments, ends


def main():
    args, case, meta, hdr = ep_check.post_args("ep_reset_check", __doc__)
    plan = meta["segments"]
    failures = []

    def fail(text):
        failures.append(text)
        if len(failures) <= SHOW:
            print(f"  MISMATCH {text}", flush=True)

    segments, ends = split_segments(case / "bench.log")
    if len(segments) != len(plan) + 1:
        fail(f"{len(segments)} segments in the log, the program has {len(plan) + 1}")

    # Place the sweep against the allocator's own publish cycle
    publish = None
    grant_offsets = set()
    promoted = 0
    compared = 0
    for number, lines in enumerate(segments):
        path = case / f"segment_{number:03d}.log"
        path.write_text("".join(lines))
        log = ep_log.BenchLog(path, args.variant)
        path.unlink()
        checker = ep_check.Checker(log, hdr, meta, args.variant)
        buffer = io.StringIO()
        with contextlib.redirect_stdout(buffer):
            checker.check_alignment()
            if log.errors:
                checker.fail(f"bench reported {len(log.errors)} errors, first: {log.errors[0]}")
            if not checker.epochs:
                checker.fail("no epoch results in the segment")
            else:
                checker.check_result_status()
                checker.check_reset_status()
                checker.check_estimator()
                checker.check_averager()
                checker.check_cap()
                cases = checker.check_alloc()
                checker.check_dvfs_bounds()
                promoted += cases["promoted"]

        # Targets and interrupt sources stay at reset until the first result of the segment
        first_result = EPOCH + meta["publish_cycle"]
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

        # The reset must fall where the program put it
        release, reset = ends[number]
        if number < len(plan):
            want = plan[number]
            seen = None if reset is None or release is None else reset - release
            checker.compare(f"first reset cycle of segment {number}", seen,
                            want["reset_cycle"])
            grant_offsets.add(want["grant_offset"])

        # The floor-limit interrupt of segment 0 shows the publish cycle
        if number == 0:
            rises = [c for c, v in zip(log.irq.cycles, log.irq.values) if v == 1 and c > 0]
            if rises:
                publish = (rises[0] - 1) % EPOCH
        compared += checker.checked
        for text in checker.failures:
            fail(f"segment {number}: {text}")

    if publish is None:
        fail("no floor-limit interrupt in segment 0, the publish cycle is not known")
    else:
        grant = publish - (meta["publish_cycle"] - meta["grant_cycle"])
        print(f"ep_reset_check: the allocator publishes at epoch cycle {publish}, so its "
              f"grant is at epoch cycle {grant}", flush=True)
        if publish != meta["publish_cycle"]:
            fail(f"the resets were placed for a publish at epoch cycle "
                 f"{meta['publish_cycle']}, the design publishes at {publish}")
    for needed in (0, 320):
        if needed not in grant_offsets:
            fail(f"no reset at grant offset {needed}")
    print(f"ep_reset_check: {len(segments)} segments, resets at {len(grant_offsets)} grant "
          f"offsets from {min(grant_offsets)} to {max(grant_offsets)}, {promoted} runs with "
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
