#!/usr/bin/env python3
"""Check the PLL-yield test against the models (post script)."""

import argparse
import json
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import dvfs_check  # noqa: E402
import dvfs_ref as dv  # noqa: E402
import ep_check  # noqa: E402
import ep_log  # noqa: E402
import regs_header  # noqa: E402

EPOCH = dvfs_check.EPOCH
FREQUENCY = 1

RAISE_BEFORE_VOLTAGE = re.compile(r"PLL (?P<f>\d+) start in cycle (?P<start>\d+): raises to "
                                  r"P(?P<q>\d+) before regulator (?P<d>\d+) acknowledged a "
                                  r"voltage for it")


class CycleTable(list):
    """VF table in force in one cycle, tagged with that cycle."""

    def __init__(self, entries, cycle):
        super().__init__(entries)
        self.cycle = cycle


class PairedChecker(dvfs_check.DvfsChecker):
    """Sequencer checks for a VF table in which P-states share a frequency code.

    The PLL port carries only the code, so a shared code is resolved to the
    one P-state that the start rules allow in the cycle of the start, and
    its acknowledge to the index of the request it answers. A code that no
    rule decides is reported and never guessed.
    """

    def __init__(self, log, chain, hdr, variant, case):
        self.early_raises = 0
        super().__init__(log, chain, hdr, variant, case)
        self.resolved = {}
        self.shared = 0
        self.yields = {}
        self.target_runs = None

    def table(self, cycle):
        return CycleTable(super().table(cycle), cycle)

    def fail(self, text):
        # The shared checks expect a PLL raise only after the voltage of its new P-state is
        # acknowledged, which holds only for strictly rising frequency codes. With a shared
        # code the start rules let the raise go once the acknowledged voltage carries that
        # frequency, so that condition is checked here instead.
        match = RAISE_BEFORE_VOLTAGE.fullmatch(text)
        if match:
            f, start, q, d = (int(match.group(name)) for name in ("f", "start", "q", "d"))
            table = dvfs_check.DvfsChecker.table(self, start)
            held = self.vstate[d][0].at(start)
            if table[q][FREQUENCY] <= table[held][FREQUENCY]:
                self.early_raises += 1
                return
            text += (f" (frequency {table[q][FREQUENCY]:#04x} above {table[held][FREQUENCY]:#04x}"
                     f" of the acknowledged P{held})")
        super().fail(text)

    def lookup(self, table, code, field):
        matches = [q for q in range(dv.NPSTATE) if table[q][field] == code]
        if field != FREQUENCY or len(matches) < 2:
            return matches[0] if matches else None
        return self.resolved.get((getattr(table, "cycle", None), code))

    def record(self, f, cycle, code, q):
        key = (cycle, code)
        if key in self.resolved and self.resolved[key] != q:
            self.fail(f"PLL {f} in cycle {cycle}: code {code:#04x} stands for "
                      f"P{self.resolved[key]} on another PLL and P{q} here")
            q = None
        self.resolved[key] = q

    def choices(self, f, cycle):
        if self.target_runs is None:
            self.target_runs = self.targets()
        targets = self.target_runs
        boot = self.reg("DVFS_BOOT_PSTATE", cycle) & 0xF
        return [boot if t is None else t[f] for t in
                dv.target_choices(targets, cycle, dvfs_check.TARGET_FROM, dvfs_check.TARGET_TO)]

    def resolve(self):
        """Index of every PLL start and acknowledge whose code two P-states share."""
        for f, engine in enumerate(self.pll):
            events = [(s + 1, 0, s, code) for s, code in engine.starts]
            events += [(a + 1, 1, a, code) for a, code, _ in engine.acks]
            events += [(e, 2, e, None) for e, _ in engine.errors]
            held = 0
            mode = "boot"
            current = None
            for _, kind, cycle, code in sorted(events):
                if kind == 2:
                    mode = "fresh"
                    continue
                table = dvfs_check.DvfsChecker.table(self, cycle)
                matches = [q for q in range(dv.NPSTATE) if table[q][FREQUENCY] == code]
                if kind == 0:
                    if len(matches) < 2:
                        current = matches[0] if matches else None
                        continue
                    self.shared += 1
                    if mode == "boot":
                        wanted = {self.reg("DVFS_BOOT_PSTATE", cycle) & 0xF}
                    elif mode == "fresh":
                        wanted = {min(t, held) for t in self.choices(f, cycle)}
                    else:
                        wanted = set(self.choices(f, cycle)) - {held}
                    hits = [q for q in matches if q in wanted]
                    current = hits[0] if len(hits) == 1 else None
                    if current is None:
                        self.fail(f"PLL {f} start in cycle {cycle} ({mode} mode): code "
                                  f"{code:#04x} is shared by P{matches[0]} to P{matches[-1]}, "
                                  f"and the start rules allow {sorted(wanted)}")
                        continue
                    self.record(f, cycle, code, current)
                    continue
                if current is not None and table[current][FREQUENCY] == code:
                    q = current
                elif len(matches) == 1:
                    q = matches[0]
                else:
                    self.fail(f"PLL {f} acknowledge in cycle {cycle}: code {code:#04x} is "
                              f"shared by P{matches[0]} to P{matches[-1]} and answers no "
                              f"start that the rules decide")
                    continue
                if len(matches) > 1:
                    self.record(f, cycle, code, q)
                held = q
                mode = "normal"

    def build_engines(self):
        super().build_engines()
        self.resolve()
        self.fstate = [dv.bounds(e, self.table, FREQUENCY, 0xFF, max) for e in self.pll]
        print(f"dvfs_yield_check: {self.shared} PLL starts on a shared frequency code resolved "
              f"through the start rules", flush=True)

    def count_yields(self):
        """PLL starts held back one cycle by a start of their regulator.

        The PLL is Idle in the regulator's start cycle with the same targets
        and no command waiting. The regulator start can only lower the
        ceiling, so a PLL start that is valid in the next cycle was due in
        that one as well.
        """
        for d, engine in enumerate(self.vreg):
            for start, _ in engine.starts:
                for f in range(d * self.f_per_v, (d + 1) * self.f_per_v):
                    pll = self.pll[f]
                    if start + 1 not in {s for s, _ in pll.starts}:
                        continue
                    if pll.state_at(start) != dv.IDLE or self.ps_waiting(f, start):
                        continue
                    if not self.reg("DVFS_CTRL", start) & 1:
                        continue
                    if self.choices(f, start) != self.choices(f, start + 1):
                        continue
                    epoch = start // EPOCH
                    self.yields[epoch] = self.yields.get(epoch, 0) + 1
        total = sum(self.yields.values())
        print(f"dvfs_yield_check: {total} PLL starts yielded to a regulator start, by epoch "
              f"{dict(sorted(self.yields.items()))}", flush=True)
        return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", required=True, choices=["rail", "ivr"])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--case-dir", required=True)
    parser.add_argument("--test", required=True)
    args = parser.parse_args()

    case = Path(args.case_dir)
    meta = json.loads((case / "program.json").read_text())
    hdr = regs_header.load(args.variant)
    print(f"dvfs_yield_check: reading {case / 'bench.log'}", flush=True)
    log = ep_log.BenchLog(case / "bench.log", args.variant)
    chain = ep_check.Checker(log, hdr, meta, args.variant)

    # Epoch chain against the reference model, which gives every allocator target
    chain.check_alignment()
    if log.errors:
        chain.fail(f"bench reported {len(log.errors)} errors, first: {log.errors[0]}")
    if not chain.epochs:
        chain.fail("no epoch results in the log")
    else:
        chain.check_result_status()
        chain.check_reset_status()
        chain.check_estimator()
        chain.check_averager()
        chain.check_cap()
        chain.check_alloc()
        chain.check_dvfs_bounds()

    # The sequencer checks look codes up through the resolver
    checker = PairedChecker(log, chain, hdr, args.variant, case)
    dv.index_of = checker.lookup
    checker.build_engines()
    checker.check_landings()
    checker.check_starts()
    checker.check_prompt_starts()
    checker.check_status()
    kinds = checker.check_vf_writes()
    checker.check_settled(meta)
    checker.count_yields()
    print(f"dvfs_yield_check: {checker.early_raises} PLL raises inside a frequency pair started "
          f"with the acknowledged voltage already carrying their frequency", flush=True)

    # The stimulus must have reached every case it is written for
    table = [tuple(entry) for entry in checker.table(chain.epochs[-1] * EPOCH)] \
        if chain.epochs else []
    if table != ep_log.vf_table({"DVFS_VF": meta["table"]}):
        checker.fail("the paired VF table was not in force at the end of the run")
    for epoch in meta["pair_epochs"]:
        if not checker.yields.get(epoch):
            checker.fail(f"no PLL start yielded to its regulator in epoch {epoch}, where "
                         f"targets move inside a frequency pair")
    if checker.counts.get("errors", 0) < 2:
        checker.fail(f"the faults of {meta['faults']} did not put a regulator and a PLL in error")
    if not checker.counts.get("regulator_fresh") or not checker.counts.get("pll_fresh"):
        checker.fail("no regulator or no PLL started afresh after the errors were cleared")
    if checker.shared == 0:
        checker.fail("no PLL start used a shared frequency code")
    if checker.counts.get("landings", 0) == 0:
        checker.fail("no P-state landing was checked")
    if kinds["served"] < dv.NPSTATE - 1 or kinds["enabled"] == 0:
        checker.fail(f"the table writes were not decided as planned {kinds}")

    failures = len(chain.failures) + len(checker.problems)
    print(f"dvfs_yield_check: {chain.checked} epoch-chain values compared, {failures} failures")
    if failures:
        print("dvfs_yield_check: FAIL")
        return 1
    print("dvfs_yield_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
