#!/usr/bin/env python3
"""Check the PLL-yield test against the models (post script)."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import dvfs_check  # noqa: E402
import dvfs_ref as dv  # noqa: E402
import ep_log  # noqa: E402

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
    _, meta, chain, checker, _, kinds = dvfs_check.run("dvfs_yield_check", PairedChecker, __doc__)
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

    return dvfs_check.verdict("dvfs_yield_check", chain, checker)


if __name__ == "__main__":
    sys.exit(main())
