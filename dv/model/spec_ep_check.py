#!/usr/bin/env python3
"""Check a directed estimator, averager or capping test against the model and the specification (post script)."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_check  # noqa: E402
import ep_log  # noqa: E402
import lat_ref as ref  # noqa: E402
import post  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
MW_MAX = (1 << 20) - 1
LIMIT_MASK = (1 << ref.NLIMIT) - 1


class SpecChecker(ep_check.Checker):
    """The epoch-loop checks, keeping the model's capping run of every epoch."""

    def check_cap(self):
        runs = []
        original = ref.CapCtrl

        class Recording(original):
            def update(self, avg, cur, therm, floor_sum, cfg, ct_cfg):
                out = super().update(avg, cur, therm, floor_sum, cfg, ct_cfg)
                runs.append((out, cfg))
                return out

        ref.CapCtrl = Recording
        try:
            flags = super().check_cap()
        finally:
            ref.CapCtrl = original
        self.cap_runs = dict(zip(self.epochs, runs))
        return flags

    def integ(self, epoch):
        lo = self.result(epoch, "CAP_INTEG_LO")
        hi = self.result(epoch, "CAP_INTEG_HI")
        if lo is None or hi is None:
            return None
        return ep_check.signed((hi << 32) | lo, 64)

    # Capping controller

    def spec_no_limit(self, wanted):
        """With LIM_ENABLE 0 in force, e is 8388607 and the binding index 31."""
        epochs = [e for e in self.epochs
                  if self.regs.at(e * EPOCH + ep_check.CAP_START)["LIM_ENABLE"][0] & LIMIT_MASK == 0]
        for epoch in epochs:
            self.compare(f"epoch {epoch} CAP_STATUS binding index with no limit enabled",
                         self.result(epoch, "CAP_STATUS") & 0x1F, 31)
            self.compare(f"epoch {epoch} CAP_HEADROOM with no limit enabled",
                         self.result(epoch, "CAP_HEADROOM"), 8388607)
        sat = sum(1 for e in epochs if self.cap_runs[e][0]["sat_hi"])
        held = sum(1 for e in epochs if not self.cap_runs[e][0]["sat_hi"])
        print(f"spec_ep_check: {len(epochs)} runs with no limit enabled, {sat} saturated high "
              f"and {held} inside the range", flush=True)
        if len(epochs) < wanted:
            self.fail(f"only {len(epochs)} runs with no limit enabled, {wanted} planned")
        if sat == 0 or held == 0:
            self.fail("the runs with no limit enabled did not reach both a saturated and an "
                      "unsaturated grant")

    def spec_ties(self, phases):
        """Each planned tie reached in the model, with the lowest index binding at the design."""
        kinds = set()
        for key, (kind, bind) in sorted(phases.items(), key=lambda item: int(item[0])):
            for epoch in (int(key), int(key) + 1):
                if epoch not in self.cap_runs:
                    self.fail(f"epoch {epoch}: no capping run for the {kind} tie")
                    continue
                out, cfg = self.cap_runs[epoch]
                enabled = [i for i in range(ref.NLIMIT) if cfg["limit_en"] >> i & 1]
                low = [i for i in enabled if out["heads"][i] == out["headroom"]]
                reached = {
                    "positive": out["headroom"] > 0 and len(low) >= 2,
                    "negative": out["headroom"] < 0 and len(low) >= 2,
                    "scaled": len(low) >= 2 and len({self.diff(epoch, i) for i in low}) > 1,
                    "zero": out["headroom"] == 0 and len(low) >= 3,
                    "top": out["headroom"] == ref.HEADROOM_MAX and len(low) >= 2,
                    "single_top": out["headroom"] == ref.HEADROOM_MAX and enabled == [bind],
                    "bottom": out["headroom"] == ref.HEADROOM_MIN and len(low) >= 2,
                }[kind]
                print(f"spec_ep_check: epoch {epoch} {kind} tie: e {out['headroom']} at "
                      f"limits {low} of enabled {enabled}", flush=True)
                if not reached:
                    self.fail(f"epoch {epoch}: the {kind} tie was not reached in the model "
                              f"(e {out['headroom']}, lowest at {low})")
                    continue
                kinds.add(kind)
                self.compare(f"epoch {epoch} CAP_STATUS binding index of the {kind} tie",
                             self.result(epoch, "CAP_STATUS") & 0x1F, bind)
                self.compare(f"epoch {epoch} CAP_HEADROOM of the {kind} tie",
                             ep_check.signed(self.result(epoch, "CAP_HEADROOM"), 32),
                             out["headroom"])
        print(f"spec_ep_check: tie kinds reached {sorted(kinds)}", flush=True)

    def diff(self, epoch, index):
        """Unscaled difference of a limit, for telling a scaled tie from an equal one."""
        start = epoch * EPOCH + ep_check.CAP_START
        regs = self.regs.at(start)
        if index < 3:
            window = ("AVG_FAST_MW", "AVG_SHORT_MW", "AVG_LONG_MW")[index]
            limit = ("LIM_FAST_MW", "LIM_SHORT_MW", "LIM_LONG_MW")[index]
            return regs[limit][0] - self.result(epoch, window)
        if index < 7:
            rail = index - 3
            return regs["CT_CUR_LIMIT"][rail] - self.log.latest(self.log.cur[rail], start)
        cluster = index - 7
        return regs["CT_THERM_LIMIT"][cluster] - self.log.latest(self.log.therm[cluster], start)

    def spec_cap_example(self, epoch):
        """The worked example of the capping controller, with the values typed from it."""
        before = epoch - 1
        self.compare(f"epoch {before} CAP_INTEG before the example", self.integ(before),
                     150000 * 4096)
        self.compare(f"epoch {before} ALLOC_FLOOR_SUM_MW before the example",
                     self.result(before, "ALLOC_FLOOR_SUM_MW"), 20000)
        self.compare(f"epoch {epoch} AVG_FAST_MW of the example",
                     self.result(epoch, "AVG_FAST_MW"), 190000)
        self.compare(f"epoch {epoch} CAP_HEADROOM of the example",
                     self.result(epoch, "CAP_HEADROOM"), 10000)
        self.compare(f"epoch {epoch} CAP_GRANT_MW of the example",
                     self.result(epoch, "CAP_GRANT_MW"), 155000)
        self.compare(f"epoch {epoch} CAP_INTEG of the example", self.integ(epoch), 624640000)
        self.compare(f"epoch {epoch} CAP_STATUS of the example",
                     self.result(epoch, "CAP_STATUS"), 0)
        print(f"spec_ep_check: capping example run in epoch {epoch}: grant "
              f"{self.result(epoch, 'CAP_GRANT_MW')} mW, integrator {self.integ(epoch)}",
              flush=True)

    # Estimator

    def spec_est_example(self, epoch, change_cycle):
        """The worked examples of the estimator, with the values typed from them."""
        report = self.vrep(epoch)[0]
        want = {"old_idx": 2, "new_idx": 5, "n_old": change_cycle}
        seen = {k: report[k] for k in want}
        print(f"spec_ep_check: voltage report of core 0 counted in epoch {epoch}: {report}",
              flush=True)
        if seen != want:
            self.fail(f"epoch {epoch}: the stimulus did not reach the example's voltage "
                      f"report {want}, the log gives {seen}")
        present = sum(self.log.present_at(epoch * EPOCH))
        self.compare(f"epoch {epoch} present cores", present, ref.NCORE)
        self.compare(f"epoch {epoch} EST_DYN_MW of the example", self.result(epoch, "EST_DYN_MW"),
                     488)
        # every table entry 1000 gives leak_core 1000, and 64 cores at leak_scale 0x400 give 1000 mW
        self.compare(f"epoch {epoch} EST_LEAK_MW of the example",
                     self.result(epoch, "EST_LEAK_MW"), 1000)
        self.compare(f"epoch {epoch} EST_TOTAL_MW of the example",
                     self.result(epoch, "EST_TOTAL_MW"), 1488)

    def spec_est_leak(self, expected):
        """Leakage of 64 present cores at the planned voltage and thermal codes."""
        for key, want in sorted(expected.items(), key=lambda item: int(item[0])):
            epoch = int(key)
            base = epoch * EPOCH
            codes = {self.log.latest(self.log.therm[k], base) for k in range(ref.NCLUSTER)}
            vcodes = {r["vcode"] for r in self.vrep(epoch)}
            present = sum(self.log.present_at(base))
            if codes != {want["therm"]} or vcodes != {want["vcode"]} or present != ref.NCORE:
                self.fail(f"epoch {epoch}: the stimulus did not reach thermal code "
                          f"{want['therm']:#x} and voltage code {want['vcode']:#x} on every "
                          f"core (thermal {sorted(codes)}, voltage {sorted(vcodes)}, "
                          f"{present} present)")
            self.compare(f"epoch {epoch} EST_LEAK_MW at v {want['vcode']:#x} t {want['therm']:#x}",
                         self.result(epoch, "EST_LEAK_MW"), want["leak"])
            self.compare(f"epoch {epoch} EST_TOTAL_MW", self.result(epoch, "EST_TOTAL_MW"),
                         want["leak"])
        print(f"spec_ep_check: leakage compared with the formula on {len(expected)} epochs",
              flush=True)

    def spec_est_saturation(self, expected):
        """Every planned epoch against the specification's rules, and each saturation reached."""
        reached = {"dyn": 0, "leak": 0, "total": 0, "dyn_edge": 0}
        for key, want in sorted(expected.items(), key=lambda item: int(item[0])):
            epoch = int(key)
            for name, field in (("EST_DYN_MW", "dyn"), ("EST_LEAK_MW", "leak"),
                                ("EST_TOTAL_MW", "total")):
                self.compare(f"epoch {epoch} {name}", self.result(epoch, name), want[field])
            reached["dyn"] += want["dyn_raw"] > MW_MAX
            reached["leak"] += want["leak_raw"] > MW_MAX
            reached["total"] += (want["total_raw"] > MW_MAX and want["dyn_raw"] <= MW_MAX
                                 and want["leak_raw"] <= MW_MAX)
            reached["dyn_edge"] += want["dyn_raw"] == MW_MAX
        print(f"spec_ep_check: {len(expected)} planned epochs, saturations reached {reached}",
              flush=True)
        for name, count in reached.items():
            if count == 0:
                self.fail(f"no planned epoch reaches the {name} case")

    # Throttle tree P-state lane

    def spec_arbiter(self, retry_pll=None):
        """Every P-state landing against the round-robin arbiter fed from the PLL acknowledges.

        A PLL acknowledge first high at the port in cycle p is seen in p + 2,
        so the command request is high from p + 3, and a command granted in
        cycle g lands in g + 3 at the cores it addresses.
        """
        nreq = self.na
        requests = []
        for f in range(nreq):
            ack = self.log.pack[f]
            for cycle, value in zip(ack.cycles[1:], ack.values[1:]):
                level, code = self.log.preq[f].at(cycle)
                if value != 1 or level != 1:
                    continue
                table = ep_log.vf_table(self.regs.at(cycle))
                index = [q for q in range(ref.NPSTATE) if table[q][1] == code]
                if not index:
                    self.fail(f"PLL {f} acknowledged code {code} at cycle {cycle}, not in the table")
                    continue
                requests.append((cycle + 3, f, index[0]))
        requests.sort()

        # replay the arbiter, one grant a cycle from the pointer
        expected = []
        pending = {}
        pointer = 0
        position = 0
        cycle = requests[0][0] if requests else 0
        cases = {"waited": 0, "not_lowest": 0, "repeat": 0, "largest": 0, "retry_waiting": 0}
        codes = [0] * ref.NCORE
        while position < len(requests) or pending:
            while position < len(requests) and requests[position][0] == cycle:
                _, f, q = requests[position]
                position += 1
                if f in pending and retry_pll is not None:
                    # a retry seen while the command waits leaves that command in place
                    cases["retry_waiting"] += 1
                    continue
                if f in pending:
                    self.fail(f"PLL {f} acknowledged again at cycle {cycle - 3} before its "
                              f"command was granted")
                pending[f] = (q, cycle)
            if not pending:
                cycle = requests[position][0]
                continue
            cases["largest"] = max(cases["largest"], len(pending))
            grant = next((pointer + k) % nreq for k in range(nreq)
                         if (pointer + k) % nreq in pending)
            q, since = pending.pop(grant)
            cases["waited"] += since < cycle
            cases["not_lowest"] += any(f < grant for f in pending)
            cores = range(4 * grant, 4 * grant + 4) if nreq == 16 else [grant]
            cases["repeat"] += all(codes[c] == q for c in cores)
            mask = 0
            for c in cores:
                codes[c] = q
                mask |= 1 << c
            expected.append((cycle + 3, mask, "".join(f"{c:x}" for c in codes)))
            pointer = (grant + 1) % nreq
            cycle += 1

        seen = [(c, m, text) for c, m, text in self.log.pstate_landings]
        for number, (want, got) in enumerate(zip(expected, seen)):
            if not self.compare(f"P-state landing {number} (cycle, update mask, codes)", got, want):
                break
        self.compare("P-state landings in the run", len(seen), len(expected))
        print(f"spec_ep_check: {len(expected)} P-state commands replayed through the arbiter "
              f"from {len(requests)} PLL acknowledges, {cases}", flush=True)
        wanted = ("waited", "not_lowest", "repeat") if retry_pll is None else \
            ("waited", "repeat", "retry_waiting")
        for name in wanted:
            if cases[name] == 0:
                self.fail(f"no command reached the {name} case")
        if retry_pll is not None:
            self.spec_retry_landings(retry_pll, seen)

    def spec_retry_landings(self, f, seen):
        """The retried PLL locked twice at one P-state, and its cores saw one update."""
        ack = self.log.pack[f]
        rises = [c for c, v in zip(ack.cycles[1:], ack.values[1:])
                 if v == 1 and self.log.preq[f].at(c)[0] == 1]
        cores = range(4 * f, 4 * f + 4) if self.na == 16 else [f]
        mask = sum(1 << c for c in cores)
        updates = [c for c, m, _ in seen if m & mask]
        print(f"spec_ep_check: PLL {f} acknowledged its request in port cycles {rises}, its "
              f"cores updated in cycles {updates}", flush=True)
        if len(rises) != 2:
            self.fail(f"PLL {f} acknowledged {len(rises)} requests, the retry needs two")
        self.compare(f"P-state updates at the cores of PLL {f}", len(updates), 1)
        if len(rises) == 2 and updates:
            # seen two cycles after the port, granted three cycles before the landing
            self.compare(f"retry of PLL {f} seen before the grant of its command",
                         rises[1] + 2 < updates[0] - 3, True)

    # Averager

    def spec_shift0(self, wanted):
        """With a shift of 0 in force, the window is the epoch power exactly."""
        seen = {"short": 0, "long": 0}
        for epoch in self.epochs:
            regs = self.regs.at(epoch * EPOCH + ep_check.AVG_CYCLE)
            power = self.result(epoch, "EST_TOTAL_MW")
            for window in seen:
                if regs[f"AVG_{window.upper()}_SHIFT"][0] & 0xF == 0:
                    seen[window] += 1
                    self.compare(f"epoch {epoch} AVG_{window.upper()}_MW at shift 0",
                                 self.result(epoch, f"AVG_{window.upper()}_MW"), power)
        print(f"spec_ep_check: runs at shift 0 {seen}", flush=True)
        for window, count in seen.items():
            if count < wanted[window]:
                self.fail(f"only {count} runs of the {window} window at shift 0, "
                          f"{wanted[window]} planned")


def main():
    args, case, meta, hdr = ep_check.post_args("spec_ep_check", __doc__)
    segments = ep_log.read_segments(case / "bench.log", args.variant)
    checker = SpecChecker(segments[0][1], hdr, meta, args.variant)
    if len(segments) != 1:
        checker.fail(f"{len(segments)} reset segments in the log, the program has one")
    ep_check.check_case(checker, meta, args.variant)
    spec = meta["spec"]
    if not checker.epochs or not hasattr(checker, "cap_runs"):
        checker.fail("no epoch was checked")
    elif "no_limit_epochs" in spec:
        checker.spec_no_limit(spec["no_limit_epochs"])
    elif "tie_phases" in spec:
        checker.spec_ties(spec["tie_phases"])
    elif "cap_example_epoch" in spec:
        checker.spec_cap_example(spec["cap_example_epoch"])
    elif "est_example_epoch" in spec:
        checker.spec_est_example(spec["est_example_epoch"], spec["est_change_cycle"])
    elif "est_leak_expected" in spec:
        checker.spec_est_leak(spec["est_leak_expected"])
    elif "est_expected" in spec:
        checker.spec_est_saturation(spec["est_expected"])
    elif "arbiter" in spec:
        checker.spec_arbiter()
    elif "retry_pll" in spec:
        checker.spec_arbiter(spec["retry_pll"])
    elif "shift0_epochs" in spec:
        checker.spec_shift0(spec["shift0_epochs"])
    else:
        checker.fail(f"no specification check for {sorted(spec)}")
    print(f"spec_ep_check: {checker.checked} values compared, {len(checker.failures)} failures")
    return post.verdict("spec_ep_check", len(checker.failures))


if __name__ == "__main__":
    sys.exit(main())
