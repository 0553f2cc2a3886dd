#!/usr/bin/env python3
"""Check timeouts and the request gap written inside a phase against the handshake engines (post script)."""

import argparse
import bisect
import sys
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import dvfs_ref as dv  # noqa: E402
import lat_ref as ref  # noqa: E402
from run_tests import parse_regs_header  # noqa: E402

SHOW = 25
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


class Line(dv.Track):
    """Register value by cycle, with the length of a phase under the value in force."""

    def length(self, entry):
        """Cycles of a phase entered in a cycle, when every cycle compares the count so far with
        the value in force in it (Handshake engine: read in the cycle that uses them)."""
        index = bisect.bisect_right(self.cycles, entry) - 1
        cycle = entry
        while True:
            value = max(self.values[index], 1)
            stop = self.cycles[index + 1] - 1 if index + 1 < len(self.cycles) else None
            end = max(cycle, entry + value - 1)
            if stop is None or end <= stop:
                return end - entry + 1
            index += 1
            cycle = self.cycles[index]


class Segment:
    """Ports, writes and reads of one stretch from a reset release to the next reset."""

    def __init__(self, number, release, stop):
        self.number = number
        self.release = release
        self.end = stop - release
        self.vreq = defaultdict(lambda: dv.Track((0, 0)))
        self.preq = defaultdict(lambda: dv.Track((0, 0)))
        self.vack = defaultdict(lambda: dv.Track(0))
        self.pack = defaultdict(lambda: dv.Track(0))
        self.writes = []


class Checker:
    def __init__(self, variant, path):
        self.nf, self.nv, _ = ref.build_sizes(variant)
        _, self.registers = parse_regs_header(variant=variant)
        self.problems = []
        self.cases = defaultdict(int)
        self.below = None
        self.segments = self.read_log(path)

    def fail(self, text):
        self.problems.append(text)
        if len(self.problems) <= SHOW:
            print(f"  MISMATCH {text}", flush=True)

    def read_log(self, path):
        lines = []
        end = None
        for number, raw in enumerate(open(path, errors="replace"), 1):
            fields = raw.split()
            if not fields:
                continue
            try:
                if fields[0] == "MARK" and BELOW_MARK in raw:
                    self.below = raw.split(BELOW_MARK)[1].replace(",", " ").split()
                if fields[0] == "END":
                    end = int(fields[1])
                elif fields[0] in ("RST", "VREG", "PLL", "WR"):
                    lines.append((int(fields[1]), number, fields))
            except (ValueError, IndexError):
                raise SystemExit(f"bench.log:{number}: cannot parse '{raw.strip()}'")
        if end is None:
            raise SystemExit("bench.log has no END line, the simulation did not finish")
        if self.below is None:
            raise SystemExit(f"bench.log has no line '{BELOW_MARK}'")
        lines.sort()
        releases = [tick for tick, _, f in lines if f[0] == "RST" and f[2] == "1"]
        falls = [tick for tick, _, f in lines if f[0] == "RST" and f[2] == "0"]
        segments = []
        for number, release in enumerate(releases):
            later = [tick for tick in falls if tick > release]
            segments.append(Segment(number, release, (later[0] - 1) if later else end))
        if not segments:
            raise SystemExit("bench.log has no reset release")

        # An acknowledge held through reset counts from cycle 0, which the reset gap covers,
        # and requests and writes count from cycle 0
        for tick, number, f in lines:
            try:
                for seg in segments:
                    cycle = tick - seg.release
                    if cycle > seg.end:
                        continue
                    if f[0] in ("VREG", "PLL"):
                        req, ack = (seg.vreq, seg.vack) if f[0] == "VREG" else (seg.preq, seg.pack)
                        index = int(f[2])
                        ack[index].set(max(cycle, 0), int(f[5]))
                        if cycle >= 0:
                            req[index].set(cycle, (int(f[3]), int(f[4], 16)))
                    elif f[0] == "WR" and int(f[6]) == 0 and cycle >= 0:
                        seg.writes.append((cycle, int(f[2], 16) & ~3, int(f[3], 16),
                                           int(f[4], 16)))
            except (ValueError, IndexError):
                raise SystemExit(f"bench.log:{number}: cannot parse '{' '.join(f)}'")
        return segments

    def addr(self, name):
        if name not in self.registers:
            raise SystemExit(f"register {name} is not in the header")
        return self.registers[name]["addr"]

    def register(self, seg, name):
        """A direct register of one segment, in force from the cycle after the access phase."""
        reg = self.registers[name]
        line = Line(reg["reset"][0])
        for cycle, addr, data, strb in seg.writes:
            if addr == reg["addr"]:
                mask = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1) & reg["bits"]
                line.set(cycle + 1, (line.at(cycle + 1) & ~mask) | (data & mask))
        return line

    def clears(self, seg, pll, index):
        addr = self.addr(f"DVFS_{'PLL' if pll else 'VREG'}_ERR_{'LO' if index < 32 else 'HI'}")
        bit = index % 32
        return sorted(cycle for cycle, a, data, strb in seg.writes
                      if a == addr and data >> bit & 1 and strb >> (bit // 8) & 1)

    def replay(self, seg):
        lines = {name: self.register(seg, name) for name in TIMINGS}
        enable = self.register(seg, "DVFS_CTRL")
        seg.lines = lines
        seg.engines = {}
        for pll, count, req, ack in ((0, self.nv, seg.vreq, seg.vack),
                                     (1, self.nf, seg.preq, seg.pack)):
            timeout = lines["DVFS_PLL_TIMEOUT" if pll else "DVFS_VREG_TIMEOUT"]
            for index in range(count):
                engine = dv.Engine(
                    f"segment {seg.number}: {'PLL' if pll else 'regulator'} {index}",
                    dv.seen_ack(ack[index]), dv.request_intervals(req[index]),
                    self.clears(seg, pll, index),
                    lambda c, t=timeout: t.length(c), lambda c: lines["DVFS_REQ_GAP"].length(c),
                    seg.end)
                seg.engines[(pll, index)] = engine
                for text in engine.problems:
                    self.fail(text)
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
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", choices=["rail", "ivr"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case-dir", required=True)
    parser.add_argument("--test", default="")
    args = parser.parse_args()
    path = Path(args.case_dir) / "bench.log"
    if not path.exists():
        raise SystemExit(f"{path} is missing")
    checker = Checker(args.variant, path)
    for seg in checker.segments:
        checker.replay(seg)
        checker.classify(seg)
    checker.check_cases()
    if checker.problems:
        print(f"dvfs_phase_check: {len(checker.problems)} failures")
        print("dvfs_phase_check: FAIL")
        return 1
    print("dvfs_phase_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
