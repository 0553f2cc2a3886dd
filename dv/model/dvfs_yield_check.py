#!/usr/bin/env python3
"""Check the PLL-yield test against the models (post script)."""

import argparse
import json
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


class PairedChecker(dvfs_check.DvfsChecker):
    """Sequencer checks for a VF table in which P-states share a frequency code."""

    def __init__(self, log, chain, hdr, variant, case):
        super().__init__(log, chain, hdr, variant, case)
        self.yields = {}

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

    checker = PairedChecker(log, chain, hdr, args.variant, case)
    checker.build_engines()
    checker.check_landings()
    checker.check_starts()
    checker.check_prompt_starts()
    checker.check_status()
    kinds = checker.check_vf_writes()
    checker.check_settled(meta)
    checker.count_yields()
    print(f"dvfs_yield_check: {checker.counts.get('early_raises', 0)} PLL raises inside a "
          f"frequency pair started with the acknowledged voltage already carrying their "
          f"frequency", flush=True)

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
    if sum(domain.shared for domain in checker.fstate) == 0:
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
