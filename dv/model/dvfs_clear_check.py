#!/usr/bin/env python3
"""Check domain error flags, their clears and DVFS_ERR against the handshake engines (post script)."""

import argparse
import sys
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

import dvfs_ref as dv  # noqa: E402
import lat_ref as ref  # noqa: E402
from run_tests import parse_regs_header  # noqa: E402

DVFS_ERR = 5
IRQ_BITS = 0x7FF
SHOW = 25
BEFORE_ALL = -(10**9)

# Phases in which the specification allows a second timeout
PHASES = ("Rise", "Fall", "Low")

# Clear cases the test must place, for regulators and PLLs alike unless named
REQUIRED = [
    ("regulator", "write without a clear in the first error cycle, lane off"),
    ("regulator", "write without a clear in the first error cycle, bit zero"),
    ("regulator", "DVFS_ERR cleared in its set cycle"),
    ("regulator", "DVFS_ERR cleared one cycle after its set"),
    ("regulator", "flag falling as another rises"),
    ("PLL", "write without a clear in the first error cycle, lane off"),
    ("PLL", "DVFS_ERR cleared in its set cycle"),
    ("PLL", "flag falling as another rises"),
    ("regulator", "clear in the timeout cycle above P0"),
    ("PLL", "clear in the timeout cycle above P0"),
] + [(kind, f"{case}, {phase}") for kind in ("regulator", "PLL") for phase in PHASES
     for case in ("clear one cycle before the error", "clear in the timeout cycle",
                  "clear in the first error cycle")]


def track(initial):
    line = dv.Track(initial)
    line.cycles[0] = BEFORE_ALL
    return line


def lanes_of(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)


class Checker:
    def __init__(self, variant, path):
        self.variant = variant
        self.nf, self.nv, _ = ref.build_sizes(variant)
        _, self.registers = parse_regs_header(variant=variant)
        self.vf = self.registers["DVFS_VF"]["reset"]
        self.problems = []
        self.cases = defaultdict(int)
        self.read_log(path)

    def fail(self, text):
        self.problems.append(text)
        if len(self.problems) <= SHOW:
            print(f"  MISMATCH {text}", flush=True)

    def addr(self, name):
        if name not in self.registers:
            raise SystemExit(f"register {name} is not in the header")
        return self.registers[name]["addr"]

    def read_log(self, path):
        """Ports, transfers and o_irq by timebase cycle, for the one reset segment of the test."""
        lines = []
        end = None
        for number, raw in enumerate(open(path, errors="replace"), 1):
            fields = raw.split()
            if not fields:
                continue
            try:
                if fields[0] == "END":
                    end = int(fields[1])
                elif fields[0] in ("RST", "VREG", "PLL", "WR", "RD", "IRQ"):
                    lines.append((int(fields[1]), number, fields))
            except (ValueError, IndexError):
                raise SystemExit(f"bench.log:{number}: cannot parse '{raw.strip()}'")
        if end is None:
            raise SystemExit("bench.log has no END line, the simulation did not finish")
        lines.sort()
        releases = [tick for tick, _, f in lines if f[0] == "RST" and f[2] == "1"]
        if len(releases) != 1:
            raise SystemExit(f"the check covers one reset segment, the log has {len(releases)} releases")
        release = releases[0]
        self.end = end - release
        self.vreq = defaultdict(lambda: track((0, 0)))
        self.vack = defaultdict(lambda: track(0))
        self.preq = defaultdict(lambda: track((0, 0)))
        self.pack = defaultdict(lambda: track(0))
        self.irq = None
        self.writes = []
        self.reads = []
        for tick, number, f in lines:
            cycle = tick - release
            try:
                if f[0] == "VREG":
                    self.vreq[int(f[2])].set(cycle, (int(f[3]), int(f[4], 16)))
                    self.vack[int(f[2])].set(cycle, int(f[5]))
                elif f[0] == "PLL":
                    self.preq[int(f[2])].set(cycle, (int(f[3]), int(f[4], 16)))
                    self.pack[int(f[2])].set(cycle, int(f[5]))
                elif f[0] == "WR" and int(f[6]) == 0:
                    self.writes.append((cycle, int(f[2], 16) & ~3, int(f[3], 16), int(f[4], 16)))
                elif f[0] == "RD":
                    # the setup phase is the cycle before the access phase
                    self.reads.append((cycle - 1, int(f[2], 16) & ~3, int(f[3], 16), int(f[5])))
                elif f[0] == "IRQ":
                    if self.irq is None:
                        self.irq = track(0)
                    self.irq.set(cycle, int(f[2]))
            except (ValueError, IndexError):
                raise SystemExit(f"bench.log:{number}: cannot parse '{' '.join(f)}'")

    def register(self, name):
        """Value of a direct register by cycle, in force from the cycle after the access phase."""
        reg = self.registers[name]
        line = track(reg["reset"][0])
        for cycle, addr, data, strb in self.writes:
            if addr == reg["addr"]:
                mask = lanes_of(strb) & reg["bits"]
                line.set(cycle + 1, (line.values[-1] & ~mask) | (data & mask))
        return line

    def pstate(self, pll, code):
        """P-state of a request code in the reset table, which the test never rewrites."""
        codes = [(word >> (0 if pll else 8)) & 0xFF for word in self.vf]
        return codes.index(code) if code in codes else None

    def held_pstate(self, pll, index, cycle):
        """P-state of the last request of an engine that rose at or before a cycle."""
        codes = [code for rise, _, code in self.engines[(pll, index)].requests if rise <= cycle]
        return self.pstate(pll, codes[-1]) if codes else None

    def word(self, pll, index):
        return f"DVFS_{'PLL' if pll else 'VREG'}_ERR_{'LO' if index < 32 else 'HI'}"

    def clears(self, pll, index):
        """Access cycles of the writes that raise the engine's error clear."""
        addr = self.addr(self.word(pll, index))
        bit = index % 32
        return sorted(cycle for cycle, a, data, strb in self.writes
                      if a == addr and data >> bit & 1 and strb >> (bit // 8) & 1)

    def build_engines(self):
        gap = self.register("DVFS_REQ_GAP")
        timeouts = (self.register("DVFS_VREG_TIMEOUT"), self.register("DVFS_PLL_TIMEOUT"))
        self.engines = {}
        for pll, count, req, ack in ((0, self.nv, self.vreq, self.vack),
                                     (1, self.nf, self.preq, self.pack)):
            for index in range(count):
                self.engines[(pll, index)] = dv.Engine(
                    f"{'PLL' if pll else 'regulator'} {index}", dv.seen_ack(ack[index]),
                    dv.request_intervals(req[index]), self.clears(pll, index),
                    lambda c, t=timeouts[pll]: t.at(c) & 0xFFFF, lambda c: gap.at(c) & 0xFFFF,
                    self.end)
        errors = 0
        for engine in self.engines.values():
            for text in engine.problems:
                self.fail(text)
            errors += len([start for start, _ in engine.errors if start <= self.end])
        print(f"dvfs_clear_check: {len(self.engines)} engines replayed, {errors} errors", flush=True)

    def rises(self):
        """Cycles in which some flag is high and was low in the cycle before."""
        out = defaultdict(list)
        for key, engine in self.engines.items():
            for start, _ in engine.errors:
                if 0 <= start <= self.end:
                    out[start].append(key)
        return out

    def check_flags(self):
        """Every read of an error word against the flags of its setup-phase cycle."""
        words = {}
        for pll, count in ((0, self.nv), (1, self.nf)):
            for half in ("LO", "HI"):
                words[self.addr(f"DVFS_{'PLL' if pll else 'VREG'}_ERR_{half}")] = (pll, half, count)
        compared = 0
        for cycle, addr, value, err in self.reads:
            if addr not in words:
                continue
            pll, half, count = words[addr]
            name = f"DVFS_{'PLL' if pll else 'VREG'}_ERR_{half}"
            if err:
                self.fail(f"{name} read set up in cycle {cycle} answered PSLVERR")
                continue
            want = 0
            for index in range(count):
                if (index >= 32) == (half == "HI") and self.engines[(pll, index)].in_error(cycle):
                    want |= 1 << (index % 32)
            compared += 1
            if value != want:
                self.fail(f"{name} read set up in cycle {cycle}: 0x{value:08x}, expected 0x{want:08x}")
        print(f"dvfs_clear_check: {compared} error-word reads compared", flush=True)

    def check_irq(self):
        """IRQ_STATUS.DVFS_ERR on every read and o_irq in every cycle."""
        rises = self.rises()
        status_addr = self.addr("IRQ_STATUS")
        clears = {cycle for cycle, addr, data, strb in self.writes
                  if addr == status_addr and strb & 1 and data >> DVFS_ERR & 1}
        status = track(0)
        value = 0
        for cycle in sorted(set(rises) | clears):
            if cycle in rises:
                value = 1
            elif cycle in clears:
                value = 0
            status.set(cycle + 1, value)
        for cycle in clears:
            if cycle in rises:
                for pll, _ in rises[cycle]:
                    self.cases[("PLL" if pll else "regulator", "DVFS_ERR cleared in its set cycle")] += 1
            if cycle - 1 in rises:
                for pll, _ in rises[cycle - 1]:
                    self.cases[("PLL" if pll else "regulator", "DVFS_ERR cleared one cycle after its set")] += 1

        compared = 0
        for cycle, addr, data, err in self.reads:
            if addr != status_addr:
                continue
            if err:
                self.fail(f"IRQ_STATUS read set up in cycle {cycle} answered PSLVERR")
                continue
            compared += 1
            if data >> DVFS_ERR & 1 != status.at(cycle):
                self.fail(f"IRQ_STATUS read set up in cycle {cycle}: DVFS_ERR {data >> DVFS_ERR & 1}, "
                          f"expected {status.at(cycle)}")

        # o_irq is the enabled status of the same cycle, with only DVFS_ERR enabled
        enable = self.register("IRQ_ENABLE")
        values = {v & IRQ_BITS for v in enable.values[1:]}
        irq_compared = 0
        if self.irq is None:
            self.fail("o_irq was not logged")
        elif values != {1 << DVFS_ERR}:
            self.fail(f"IRQ_ENABLE was written with {sorted(values)}, the o_irq check needs exactly 0x20")
        else:
            points = sorted(set(self.irq.cycles[1:]) | set(status.cycles[1:]) | set(enable.cycles[1:]))
            first = self.irq.cycles[1]
            for cycle in points:
                if cycle < first or cycle > self.end:
                    continue
                want = status.at(cycle) & (enable.at(cycle) >> DVFS_ERR & 1)
                irq_compared += 1
                if self.irq.at(cycle) != want:
                    self.fail(f"o_irq is {self.irq.at(cycle)} in cycle {cycle}, expected {want}")
        print(f"dvfs_clear_check: {compared} IRQ_STATUS reads compared, {len(rises)} DVFS_ERR sets, "
              f"o_irq compared at {irq_compared} changes", flush=True)

    def classify(self):
        """Count the clear cases that the writes placed against the errors."""
        rises = self.rises()
        words = defaultdict(list)
        for (pll, index) in self.engines:
            words[self.addr(self.word(pll, index))].append((pll, index))
        for cycle, addr, data, strb in self.writes:
            for pll, index in words.get(addr, []):
                kind = "PLL" if pll else "regulator"
                engine = self.engines[(pll, index)]
                bit = index % 32
                starts = [start for start, _ in engine.errors]
                strobed = strb >> (bit // 8) & 1
                one = data >> bit & 1
                if cycle in starts and not (one and strobed):
                    why = "bit zero" if strobed else "lane off"
                    self.cases[(kind, f"write without a clear in the first error cycle, {why}")] += 1
                if not (one and strobed):
                    continue
                if cycle + 2 in starts:
                    self.cases[(kind, f"clear one cycle before the error, "
                                      f"{engine.state_at(cycle + 1)}")] += 1
                if cycle + 1 in starts:
                    phase = engine.state_at(cycle)
                    pstate = self.held_pstate(pll, index, cycle)
                    self.cases[(kind, f"clear in the timeout cycle, {phase}")] += 1
                    print(f"dvfs_clear_check: {kind} {index} cleared in the cycle of its second "
                          f"timeout in {phase}, cycle {cycle}, last request at P{pstate}")
                    if pstate is None:
                        self.fail(f"{kind} {index}: the request before cycle {cycle} has a code "
                                  f"outside the table")
                    elif pstate > 0:
                        self.cases[(kind, "clear in the timeout cycle above P0")] += 1
                if cycle in starts:
                    self.cases[(kind, f"clear in the first error cycle, {engine.state_at(cycle - 1)}")] += 1
                if engine.in_error(cycle) and any(key != (pll, index) for key in rises.get(cycle + 1, [])):
                    for other, _ in rises[cycle + 1]:
                        self.cases[("PLL" if other else "regulator", "flag falling as another rises")] += 1

    def check_cases(self):
        for key in REQUIRED:
            count = self.cases.get(key, 0)
            print(f"dvfs_clear_check: {key[0]}, {key[1]}: {count}")
            if count == 0:
                self.fail(f"no {key[0]} case of '{key[1]}' was placed")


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
    vf = checker.addr("DVFS_VF")
    if any(vf <= addr < vf + 4 * len(checker.vf) for _, addr, _, _ in checker.writes):
        raise SystemExit("the test wrote DVFS_VF, the P-state of a code is taken from the reset table")
    checker.build_engines()
    checker.check_flags()
    checker.check_irq()
    checker.classify()
    checker.check_cases()
    if checker.problems:
        print(f"dvfs_clear_check: {len(checker.problems)} failures")
        print("dvfs_clear_check: FAIL")
        return 1
    print("dvfs_clear_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
