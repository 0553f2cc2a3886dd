#!/usr/bin/env python3
"""Check timeouts and the request gap written inside a phase against the handshake engines (post script)."""

import bisect
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import dvfs_ref as dv  # noqa: E402
import post  # noqa: E402

TIMINGS = ("DVFS_REQ_GAP", "DVFS_VREG_TIMEOUT", "DVFS_PLL_TIMEOUT")

# Kinds of write that the test must place in each phase, and where the end of that phase is
# seen at the ports
RAISE = "raised"
LOWER = "lowered above the elapsed count"
BELOW = "lowered to or below the elapsed count"
LAST = "raised in force in the last cycle"
LATE = "written in the last cycle"
REQUIRED = {
    "Rise": (RAISE, LOWER, LAST, LATE),
    "Fall": (RAISE, LOWER, LAST, LATE),
    "Low": (RAISE, LOWER),
    "Gap after a timeout": (RAISE, LAST, LATE),
    "Gap after a clear": (RAISE, LOWER, LATE),
    "Gap after reset": (LAST, LATE),
}

# Phases of the writes below the elapsed count, as the test names them in its progress line
BELOW_PHASES = {"rise": ("Rise",), "fall": ("Fall",), "low": ("Low",),
                "gap": ("Gap after a timeout", "Gap after a clear"), "reset": ("Gap after reset",)}
BELOW_MARK = "writes below the elapsed count in:"


class Checker(post.PortChecker):
    def __init__(self, variant, path):
        super().__init__(variant)
        self.cases = defaultdict(int)
        self.segments, marks = post.read_stretches(path)
        self.below = None
        for mark in marks:
            if BELOW_MARK in mark:
                self.below = mark.split(BELOW_MARK)[1].replace(",", " ").split()
        if self.below is None:
            raise SystemExit(f"bench.log has no line '{BELOW_MARK}'")

    def replay(self, seg):
        seg.lines = {name: self.register(seg, name) for name in TIMINGS}
        enable = self.register(seg, "DVFS_CTRL")
        seg.engines = self.engines_of(seg, f"segment {seg.number}: ")
        seg.prompt = {}
        self.check_prompt(seg, enable)
        errors = sum(len(e.errors) for e in seg.engines.values())
        print(f"dvfs_phase_check: segment {seg.number}, cycles 0 to {seg.end}: "
              f"{len(seg.engines)} engines replayed, {len(seg.writes)} writes, {errors} errors, "
              f"{len(seg.prompt)} prompt starts checked", flush=True)

    def idle_entry(self, engine, rise):
        """The cycle in which the engine last entered Idle before a rise, or None."""
        entries = [(c, s) for c, s in engine.states if c < rise]
        return entries[-1][0] if entries and entries[-1][1] == dv.IDLE else None

    def check_prompt(self, seg, enable):
        """The boot request of every PLL and the first request after a clear start in the
        first Idle cycle, because every condition of those starts holds in this test."""
        for (pll, index), engine in seg.engines.items():
            rises = [r for r, _, _ in engine.requests if r <= seg.end]
            due = []
            if pll and rises:
                due.append(("boot", rises[0]))
            for _, stop in engine.errors:
                later = [r for r in rises if stop is not None and r > stop]
                if later:
                    due.append(("fresh", later[0]))
            for kind, rise in due:
                entry = self.idle_entry(engine, rise)
                if entry is None:
                    continue
                if not enable.at(entry) & 1:
                    self.fail(f"{engine.name}: {kind} start of cycle {rise - 1} with the sequencer "
                              f"disabled")
                    continue
                seg.prompt[(pll, index, rise)] = kind
                if rise != entry + 1:
                    self.fail(f"{engine.name}: Idle from cycle {entry}, {kind} request rose in "
                              f"cycle {rise}, expected {entry + 1}")

    def checked_end(self, seg, key, engine, end):
        """Whether a port event that the checks compare shows the end of a phase."""
        state = engine.state_at(end)
        if state == dv.RISE:
            return any(r <= end and f == end + 1 for r, f, _ in engine.requests)
        for cycle, later in engine.states:
            if cycle <= end:
                continue
            if later in (dv.GAP, dv.LOW):
                continue
            if later == dv.RISE:
                return cycle in engine.predicted and any(r == cycle for r, _, _ in engine.requests)
            if later == dv.IDLE:
                return (key[0], key[1], cycle + 1) in seg.prompt
            return False
        return False

    def phase_name(self, engine, entry, state):
        if state != dv.GAP:
            return state
        before = [s for c, s in engine.states if c < entry]
        if not before:
            return "Gap after reset"
        return "Gap after a clear" if before[-1] == dv.ERROR else "Gap after a timeout"

    def classify(self, seg):
        """Every timing write against every engine phase that it meets."""
        groups = defaultdict(list)
        for cycle, addr, data, strb in seg.writes:
            names = [n for n in TIMINGS if self.registers[n]["addr"] == addr]
            if not names:
                continue
            name = names[0]
            line = seg.lines[name]
            old, new = line.at(cycle), line.at(cycle + 1)
            for key, engine in seg.engines.items():
                if name == "DVFS_VREG_TIMEOUT" and key[0] or name == "DVFS_PLL_TIMEOUT" and not key[0]:
                    continue
                state = engine.state_at(cycle)
                if (state == dv.GAP) != (name == "DVFS_REQ_GAP") or state not in dv.BUSY_STATES:
                    continue
                starts = [c for c, _ in engine.states]
                index = bisect.bisect_right(starts, cycle) - 1
                entry = starts[index]
                end = starts[index + 1] - 1 if index + 1 < len(starts) else None
                if end is None:
                    continue
                timed = state == dv.GAP or end in engine.timeouts
                if not timed:
                    continue
                if end == cycle:
                    kind = LATE
                elif new > old:
                    kind = LAST if cycle + 1 == entry + max(old, 1) - 1 else RAISE
                elif new < old:
                    kind = BELOW if cycle + 1 - entry + 1 >= new else LOWER
                else:
                    continue
                phase = self.phase_name(engine, entry, state)
                seen = self.checked_end(seg, key, engine, end)
                groups[(cycle, name, old, new, phase, kind, entry, end, seen)].append(engine.name)
                if seen:
                    self.cases[(phase, kind)] += 1
        for (cycle, name, old, new, phase, kind, entry, end, seen), names in groups.items():
            others = f" and {len(names) - 1} more" if len(names) > 1 else ""
            print(f"dvfs_phase_check: segment {seg.number}, {names[0].split(': ')[1]}{others}: "
                  f"{phase} from cycle {entry}, {name} {old} to {new} written in cycle {cycle} "
                  f"({kind}), ends in cycle {end}, with the value at entry "
                  f"{entry + max(old, 1) - 1}{'' if seen else ', not shown at the ports'}")

    def check_cases(self):
        required = {phase: list(kinds) for phase, kinds in REQUIRED.items()}
        for name in self.below:
            if name == "none":
                continue
            if name not in BELOW_PHASES:
                self.fail(f"unknown phase '{name}' in the line '{BELOW_MARK}'")
                continue
            for phase in BELOW_PHASES[name]:
                required[phase].append(BELOW)
        for phase, kinds in required.items():
            for kind in kinds:
                count = self.cases.get((phase, kind), 0)
                print(f"dvfs_phase_check: {phase}, {kind}: {count}")
                if not count:
                    self.fail(f"no write {kind} in {phase} was shown at the ports")


def main():
    args = post.arguments(__doc__)
    checker = Checker(args.variant, post.bench_log(args))
    for seg in checker.segments:
        checker.replay(seg)
        checker.classify(seg)
    checker.check_cases()
    return checker.verdict("dvfs_phase_check")


if __name__ == "__main__":
    sys.exit(main())
