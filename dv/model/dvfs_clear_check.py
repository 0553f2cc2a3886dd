#!/usr/bin/env python3
"""Check domain error flags, their clears and DVFS_ERR against the handshake engines (post script)."""

import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import post  # noqa: E402

DVFS_ERR = 5
IRQ_BITS = 0xFFF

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


class Checker(post.PortChecker):
    def __init__(self, variant, path):
        super().__init__(variant)
        self.vf = self.registers["DVFS_VF"]["reset"]
        self.cases = defaultdict(int)
        stretches, _ = post.read_stretches(path)
        if len(stretches) != 1:
            raise SystemExit(f"the check covers one reset segment, the log has "
                             f"{len(stretches)} releases")
        self.seg = stretches[0]
        self.end = self.seg.end
        self.writes = self.seg.writes
        self.reads = self.seg.reads
        self.irq = self.seg.irq

    def pstate(self, pll, code):
        """P-state of a request code in the reset table, which the test never rewrites."""
        codes = [(word >> (0 if pll else 8)) & 0xFF for word in self.vf]
        return codes.index(code) if code in codes else None

    def held_pstate(self, pll, index, cycle):
        """P-state of the last request of an engine that rose at or before a cycle."""
        codes = [code for rise, _, code in self.engines[(pll, index)].requests if rise <= cycle]
        return self.pstate(pll, codes[-1]) if codes else None

    def build_engines(self):
        self.engines = self.engines_of(self.seg)
        errors = sum(len([start for start, _ in engine.errors if start <= self.end])
                     for engine in self.engines.values())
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
        status = post.track(0)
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
        enable = self.register(self.seg, "IRQ_ENABLE")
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
            words[self.addr(post.error_word(pll, index))].append((pll, index))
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
    args = post.arguments(__doc__)
    checker = Checker(args.variant, post.bench_log(args))
    vf = checker.addr("DVFS_VF")
    if any(vf <= addr < vf + 4 * len(checker.vf) for _, addr, _, _ in checker.writes):
        raise SystemExit("the test wrote DVFS_VF, the P-state of a code is taken from the reset table")
    checker.build_engines()
    checker.check_flags()
    checker.check_irq()
    checker.classify()
    checker.check_cases()
    return checker.verdict("dvfs_clear_check")


if __name__ == "__main__":
    sys.exit(main())
