#!/usr/bin/env python3
"""Check the bench log of an epoch-loop test against the model (post script)."""

import contextlib
import io
import json
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_log  # noqa: E402
import lat_ref as ref  # noqa: E402
import post  # noqa: E402
import regs_header  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
EST_CYCLE = 292
AVG_CYCLE = 293
CAP_START = AVG_CYCLE
ALLOC_START = CAP_START + 32
ALLOC_CYCLES = 320
PUBLISH_CYCLE = ALLOC_START + ALLOC_CYCLES
# The capping run's valid falls at one fixed epoch cycle from 325 to 333,
# because the averager updates from one cycle after the estimate of cycle 292
# up to cycle 301 and the capping controller answers 32 cycles after its
# start. The allocator publishes 320 cycles after the grant and by epoch
# cycle 682.
CAP_SET_FIRST = 325
CAP_SET_LAST = 333
FLOOR_SET_LAST = 682
# IRQ_STATUS reads the run bits set from A + 33 and t0 + 321, by the setup phase
CAP_READ_FIRST = CAP_START + 33
FLOOR_READ_FIRST = ALLOC_START + ALLOC_CYCLES + 1
IRQ_CAP_BITS = 0x0C
IRQ_FLOOR_BIT = 0x10
IRQ_RUN_BITS = IRQ_CAP_BITS | IRQ_FLOOR_BIT
SETTLE_BAND = 0.02
SETTLE_EPOCHS = 40
FAST_OVERSHOOT = 0.05
SHOW_LIMIT = 25


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Checker:
    def __init__(self, log, hdr, meta, variant, label=""):
        self.log = log
        self.label = label
        self.hdr = hdr
        self.meta = meta
        self.variant = variant
        _, self.nv, self.na = ref.build_sizes(variant)
        self.failures = []
        self.checked = 0
        self.regs = ep_log.RegisterModel(hdr)
        horizon = (max(log.results) + 1) * EPOCH if log.results else EPOCH
        self.regs.replay(log.writes, horizon)
        self.vidx = {}
        self.vcode = {}
        for d in range(self.nv):
            self.vidx[d], self.vcode[d] = log.voltage_timeline(
                d, lambda cycle: ep_log.vf_table(self.regs.at(cycle)))
        self.epochs = sorted(e for e in log.results if e >= 1)
        self.vreps = {}
        self.alloc_runs = {}
        self.cap_runs = {}
        self.floor_limits = {}

    def fail(self, text):
        self.failures.append(self.label + text)
        if len(self.failures) <= SHOW_LIMIT:
            print(f"  MISMATCH {self.label}{text}", flush=True)

    def compare(self, what, seen, expected):
        self.checked += 1
        if seen != expected:
            self.fail(f"{what}: expected {expected}, seen {seen}")
            return False
        return True

    def result(self, epoch, name, elem=0):
        value = self.log.results[epoch].get((name, elem))
        if value is None:
            self.fail(f"epoch {epoch}: no read of {name}[{elem}] in the log")
        return value

    # Alignment and completeness

    def check_alignment(self):
        strobes = self.log.epoch_strobes
        if not strobes:
            self.fail("no epoch strobe at the core ports in the log")
            return
        bad = [c for c, mask in strobes if c % EPOCH != 3 or mask != (1 << 64) - 1]
        if bad:
            self.fail(f"epoch strobe not at every core in epoch cycle 3, first at "
                      f"cycle {bad[0]}; the sampled cycles are not the timebase")
        if self.log.resets != 1:
            self.fail(f"{self.log.resets} reset releases in the log, the checks "
                      f"need exactly one")
        if self.log.end_cycle is None:
            self.fail("the program did not reach its end")
        for line in self.log.unparsed[:5]:
            self.fail(f"unparsed log line {line}")
        print(f"ep_check: {len(strobes)} epoch strobes at epoch cycle 3, "
              f"{len(self.epochs)} epochs of results", flush=True)

    def check_result_status(self):
        """Nothing before the first estimate, every unit once it has run."""
        first = EPOCH + EST_CYCLE
        early = [(c, v) for c, n, _, v in self.log.reads if n == "RESULT_STATUS" and c < first]
        late = [(c, v) for c, n, _, v in self.log.reads if n == "RESULT_STATUS"
                and c >= EPOCH + 700]
        if not early:
            self.fail("RESULT_STATUS was not read before the first estimate")
        for cycle, value in early:
            self.compare(f"cycle {cycle} RESULT_STATUS before any result", value, 0)
        for cycle, value in late:
            self.compare(f"cycle {cycle} RESULT_STATUS", value, 0xF)
        for cycle, name, _, value in self.log.reads:
            if name == "EST_TOTAL_MW" and cycle < first:
                self.compare(f"cycle {cycle} EST_TOTAL_MW before any result", value, 0)

    def check_reset_status(self):
        """Results and status words read before the first result hold their reset state."""
        first = EPOCH + EST_CYCLE
        cap = ref.CapCtrl()
        avg = ref.Averager().outputs()
        alloc = ref.Allocator(self.variant)
        integ = cap.integ & ((1 << 64) - 1)
        expected = {
            "RESULT_STATUS": 0, "EST_TOTAL_MW": 0, "EST_DYN_MW": 0, "EST_LEAK_MW": 0,
            "AVG_FAST_MW": avg["fast_mw"], "AVG_SHORT_MW": avg["short_mw"],
            "AVG_LONG_MW": avg["long_mw"], "CAP_GRANT_MW": cap.grant,
            "CAP_INTEG_LO": integ & 0xFFFFFFFF, "CAP_INTEG_HI": integ >> 32,
            "CAP_HEADROOM": cap.headroom & 0xFFFFFFFF,
            "CAP_STATUS": cap.bind | (int(cap.sat_hi) << 8) | (int(cap.sat_lo) << 9),
            "ALLOC_FLOOR_SUM_MW": alloc.floor_sum, "ALLOC_STATUS": int(alloc.floor_limit),
        }
        _, _, missing, oos = self.log.epoch_beats(0)
        seen = set()
        for cycle, name, _, value in self.log.reads:
            if cycle >= first:
                continue
            if name in expected:
                want = expected[name]
            elif name in ("TLM_MISSING_LO", "TLM_MISSING_HI", "TLM_OOS_LO",
                          "TLM_OOS_HI", "IRQ_STATUS"):
                miss = sum(1 << core for at, core, _ in missing if at + 1 < cycle)
                out = sum(1 << core for at, core in oos if at + 1 < cycle)
                want = {"TLM_MISSING_LO": miss & 0xFFFFFFFF, "TLM_MISSING_HI": miss >> 32,
                        "TLM_OOS_LO": out & 0xFFFFFFFF, "TLM_OOS_HI": out >> 32,
                        "IRQ_STATUS": int(miss != 0) | (int(out != 0) << 1)}[name]
                if name == "IRQ_STATUS":
                    value &= 0x3
            else:
                continue
            self.compare(f"cycle {cycle} {name} before the first result", value, want)
            seen.add(name)
        absent = sorted(set(expected) - seen)
        if absent:
            self.fail(f"not read before the first result: {', '.join(absent)}")
        print(f"ep_check: {len(seen)} result and status registers read in epoch 0 "
              f"against the model's reset state (binding index {cap.bind})", flush=True)

    # Estimator

    def vrep(self, epoch):
        """Voltage reports loaded at the boundary that starts an epoch."""
        if epoch in self.vreps:
            return self.vreps[epoch]
        ended = epoch - 1
        first = ended * EPOCH
        reps = []
        for d in range(self.nv):
            old = self.vidx[d].at(first)
            new = self.vidx[d].at(first + EPOCH - 1)
            n_old = EPOCH
            for cycle, _ in self.vidx[d].changes(first + 1, first + EPOCH - 1):
                n_old = cycle - first
                break
            code = self.vcode[d].at(first + EPOCH - 1)
            if code is None:
                code = ep_log.vf_table(self.regs.at(first + EPOCH - 1))[0][0]
            reps.append({"old_idx": old, "new_idx": new, "n_old": n_old,
                         "vcode": code})
        self.vreps[epoch] = reps
        return reps

    def estimate(self, epoch):
        base = epoch * EPOCH
        counts, absent, missing, oos = self.log.epoch_beats(epoch)
        present = self.log.present_at(base)
        therm = [self.log.latest(self.log.therm[k], base) for k in range(16)]
        cfg = ep_log.est_cfg(self.regs.at(base + 1))
        out = ref.estimate(self.variant, counts, self.vrep(epoch), present,
                           therm, cfg)
        out.update(absent=absent, missing=missing, oos=oos)
        return out

    def check_estimator(self):
        changes = 0
        for epoch in self.epochs:
            model = self.estimate(epoch)
            ok = True
            for name, key in (("EST_TOTAL_MW", "total_mw"), ("EST_DYN_MW", "dyn_mw"),
                              ("EST_LEAK_MW", "leak_mw")):
                seen = self.result(epoch, name)
                if seen is not None:
                    ok &= self.compare(f"epoch {epoch} {name}", seen, model[key])
            if not ok:
                print(f"    epoch {epoch} voltage reports {self.vrep(epoch)}", flush=True)
            changes += sum(1 for r in self.vrep(epoch) if r["n_old"] != EPOCH)
        print(f"ep_check: estimator compared on {len(self.epochs)} epochs, "
              f"{changes} voltage reports with a change mid-epoch", flush=True)
        return changes

    # Averager

    def check_averager(self):
        avg = ref.Averager()
        for epoch in range(1, max(self.epochs) + 1):
            if epoch not in self.log.results:
                self.fail(f"epoch {epoch}: results were not read, the averager "
                          f"chain cannot be followed")
                return
            power = self.result(epoch, "EST_TOTAL_MW")
            regs = self.regs.at(epoch * EPOCH + AVG_CYCLE)
            out = avg.update(power & ref.MW_MAX, regs["AVG_SHORT_SHIFT"][0] & 0xF,
                             regs["AVG_LONG_SHIFT"][0] & 0xF)
            for name, key in (("AVG_FAST_MW", "fast_mw"), ("AVG_SHORT_MW", "short_mw"),
                              ("AVG_LONG_MW", "long_mw")):
                self.compare(f"epoch {epoch} {name}", self.result(epoch, name), out[key])
        print(f"ep_check: averager compared on {max(self.epochs)} epochs", flush=True)

    # Capping controller

    def check_cap(self):
        cap = ref.CapCtrl()
        floor_sum = 0
        flags = {"sat_hi": 0, "sat_lo": 0}
        for epoch in self.epochs:
            start = epoch * EPOCH + CAP_START
            regs = self.regs.at(start)
            avg = {"fast_mw": self.result(epoch, "AVG_FAST_MW"),
                   "short_mw": self.result(epoch, "AVG_SHORT_MW"),
                   "long_mw": self.result(epoch, "AVG_LONG_MW")}
            cur = [self.log.latest(self.log.cur[r], start) for r in range(4)]
            therm = [self.log.latest(self.log.therm[k], start) for k in range(16)]
            if epoch - 1 in self.log.results:
                floor_sum = self.result(epoch - 1, "ALLOC_FLOOR_SUM_MW")
            if epoch - 1 in self.log.results and epoch > 1:
                lo = self.result(epoch - 1, "CAP_INTEG_LO")
                hi = self.result(epoch - 1, "CAP_INTEG_HI")
                cap.integ = signed((hi << 32) | lo, 64)
            out = cap.update(avg, cur, therm, floor_sum, ep_log.cap_cfg(regs),
                             ep_log.ct_cfg(regs))
            self.compare(f"epoch {epoch} CAP_GRANT_MW", self.result(epoch, "CAP_GRANT_MW"),
                         out["grant_mw"])
            lo = self.result(epoch, "CAP_INTEG_LO")
            hi = self.result(epoch, "CAP_INTEG_HI")
            if lo is not None and hi is not None:
                self.compare(f"epoch {epoch} CAP_INTEG", signed((hi << 32) | lo, 64),
                             out["integ"])
            head = self.result(epoch, "CAP_HEADROOM")
            if head is not None:
                self.compare(f"epoch {epoch} CAP_HEADROOM", signed(head, 32), out["headroom"])
            status = self.result(epoch, "CAP_STATUS")
            if status is not None:
                expected = out["bind"] | (out["sat_hi"] << 8) | (out["sat_lo"] << 9)
                self.compare(f"epoch {epoch} CAP_STATUS", status, expected)
            flags["sat_hi"] += out["sat_hi"]
            flags["sat_lo"] += out["sat_lo"]
            self.cap_runs[epoch] = out
        print(f"ep_check: capping controller compared on {len(self.epochs)} epochs "
              f"({flags['sat_hi']} saturated high, {flags['sat_lo']} low)", flush=True)
        return flags

    # Allocator

    def alloc_levels(self, epoch):
        """Price level of every voltage domain in the grant cycle, None for level 0."""
        return None

    def check_alloc(self):
        alloc = ref.Allocator(self.variant)
        seen_cases = {"floor_limit": 0, "gated": 0, "manual": 0, "promoted": 0,
                      "lowered": 0}
        last = 0
        for epoch in self.epochs:
            # one run an epoch from epoch 1, so the pointer counts epochs
            while last < epoch - 1:
                alloc.pointer = (alloc.pointer + 1) % self.na
                last += 1
            start = epoch * EPOCH + ALLOC_START
            regs = self.regs.at(start)
            present = self.log.present_at(start)
            budget = self.result(epoch, "CAP_GRANT_MW")
            if budget is None:
                continue
            info = alloc.run(budget, present, ep_log.alloc_cfg(regs), self.alloc_levels(epoch))
            self.alloc_runs[epoch] = (info, present, regs)
            self.floor_limits[epoch] = int(alloc.floor_limit)
            last = epoch
            for k in range(self.na):
                self.compare(f"epoch {epoch} ALLOC_TARGET[{k}]",
                             self.result(epoch, "ALLOC_TARGET", k), info["target"][k])
            self.compare(f"epoch {epoch} ALLOC_FLOOR_SUM_MW",
                         self.result(epoch, "ALLOC_FLOOR_SUM_MW"), alloc.floor_sum)
            self.compare(f"epoch {epoch} ALLOC_STATUS", self.result(epoch, "ALLOC_STATUS"),
                         int(alloc.floor_limit))
            seen_cases["floor_limit"] += int(alloc.floor_limit)
            seen_cases["gated"] += int(not all(present))
            seen_cases["manual"] += int(bool(regs["ALLOC_MANUAL"][0] & 1))
            seen_cases["promoted"] += int(any(info.get("candidate", [])) and
                                          info["target"] != info.get("lowered"))
            seen_cases["lowered"] += int(info.get("lowered") not in (None, info.get("quant")))
        print(f"ep_check: allocator compared on {len(self.epochs)} epochs {seen_cases}",
              flush=True)
        return seen_cases

    # Run interrupt bits

    def check_irq_flags(self):
        """CAP_SAT_HI, CAP_SAT_LO and FLOOR_LIMIT of every epoch against the model's runs.

        Each epoch clears the three bits before the capping run and reads them
        after the allocator has published. Even epochs enable only the capping
        bits and odd epochs only the floor limit, so o_irq rises once, in the
        cycle after the bit is set, exactly when the model's flag of the
        enabled source is high, and falls in the cycle after the next clear.
        """
        status_addr = self.hdr.addr("IRQ_STATUS")
        enable_addr = self.hdr.addr("IRQ_ENABLE")
        clears = [w["cycle"] for w in self.log.writes if w["addr"] == status_addr
                  and not w["slverr"] and w["data"] & IRQ_RUN_BITS == IRQ_RUN_BITS]
        enables = [(w["cycle"], w["data"]) for w in self.log.writes
                   if w["addr"] == enable_addr and not w["slverr"]]
        reads = [(c, v) for c, n, _, v in self.log.reads if n == "IRQ_STATUS"]
        irq = self.log.irq
        rises = {"cap": [], "floor": []}
        counts = {"sat_hi": 0, "sat_lo": 0, "floor": 0, "clear": 0}
        compared = 0
        prev_high = 0
        for epoch in self.epochs:
            base = epoch * EPOCH
            if epoch not in self.cap_runs or epoch not in self.floor_limits:
                continue
            hi = self.cap_runs[epoch]["sat_hi"]
            lo = self.cap_runs[epoch]["sat_lo"]
            floor = self.floor_limits[epoch]
            mine = [c for c in clears if base <= c < base + CAP_SET_FIRST]
            if len(mine) != 1:
                self.fail(f"epoch {epoch}: {len(mine)} clears of the run bits before the "
                          f"capping run, the test needs one")
                continue
            clear = mine[0]
            later = [c for c in clears if c > clear]
            until = later[0] if later else (self.log.end_cycle or base + EPOCH)
            after = [(c, v) for c, v in reads if base + FLOOR_SET_LAST < c < until]
            if not after:
                self.fail(f"epoch {epoch}: IRQ_STATUS was not read after the publish")
                continue
            for cycle, value in after:
                compared += 1
                self.compare(f"epoch {epoch} IRQ_STATUS run bits read at cycle {cycle}",
                             value & IRQ_RUN_BITS,
                             (hi << 2) | (lo << 3) | (floor << 4))
            counts["sat_hi"] += hi
            counts["sat_lo"] += lo
            counts["floor"] += floor
            counts["clear"] += int(not (hi or lo or floor))

            # o_irq over the epoch, with the enable written after the clear
            enable = [v for c, v in enables if clear < c < base + CAP_SET_FIRST]
            if not enable:
                self.fail(f"epoch {epoch}: no IRQ_ENABLE write after the clear")
                continue
            enable = enable[-1] & 0xFFF
            if enable == IRQ_CAP_BITS:
                kind, flag = "cap", hi or lo
            elif enable == IRQ_FLOOR_BIT:
                kind, flag = "floor", floor
            else:
                self.fail(f"epoch {epoch}: IRQ_ENABLE 0x{enable:x} enables no single source")
                continue
            # the bit set in the last epoch holds o_irq up to the clear
            if irq.at(clear) != prev_high:
                self.fail(f"epoch {epoch}: o_irq {irq.at(clear)} in the access phase of the "
                          f"clear at cycle {clear}, expected {prev_high}")
            if irq.at(clear + 1) != 0:
                self.fail(f"epoch {epoch}: o_irq still high in cycle {clear + 1}, the cycle "
                          f"after the clear")
            prev_high = int(bool(flag))
            moves = irq.changes(clear + 2, until)
            ups = [c for c, v in moves if v == 1]
            downs = [c for c, v in moves if v == 0]
            if downs:
                self.fail(f"epoch {epoch}: o_irq fell at cycle {downs[0]} without a clear")
            if flag and len(ups) != 1:
                self.fail(f"epoch {epoch}: {len(ups)} rises of o_irq with the {kind} flag "
                          f"high in the model, expected one")
            elif not flag and ups:
                self.fail(f"epoch {epoch}: o_irq rose at cycle {ups[0]} with the {kind} flag "
                          f"low in the model")
            elif flag:
                rises[kind].append((epoch, ups[0] - base))

        # each bit is set at one fixed epoch cycle inside the window the schedule allows
        cap_cycles = sorted({c for _, c in rises["cap"]})
        floor_cycles = sorted({c for _, c in rises["floor"]})
        print(f"ep_check: run interrupt bits compared in {compared} reads, {counts}, o_irq "
              f"rises at epoch cycles {cap_cycles} (capping) and {floor_cycles} (floor limit)",
              flush=True)
        if len(cap_cycles) > 1 or len(floor_cycles) > 1:
            self.fail("the run interrupt bits are not set at one fixed epoch cycle")
        for cycle in cap_cycles:
            if not CAP_SET_FIRST + 1 <= cycle <= CAP_SET_LAST + 1:
                self.fail(f"o_irq rises at epoch cycle {cycle} for a capping bit, outside "
                          f"{CAP_SET_FIRST + 1} to {CAP_SET_LAST + 1}")
        low = (cap_cycles[0] - 1 if cap_cycles else CAP_SET_FIRST) + ALLOC_CYCLES
        for cycle in floor_cycles:
            if not low + 1 <= cycle <= FLOOR_SET_LAST + 1:
                self.fail(f"o_irq rises at epoch cycle {cycle} for the floor limit, outside "
                          f"{low + 1} to {FLOOR_SET_LAST + 1}")
        for name, seen in counts.items():
            if seen == 0:
                self.fail(f"no epoch covered the run-bit case {name}")
        if not rises["cap"] or not rises["floor"]:
            self.fail("o_irq did not rise for both the capping and the floor-limit bits")

    def check_irq_first_reads(self):
        """IRQ_STATUS read in the first cycle that returns each run bit set, or in the cycle before.

        The bits are cleared at epoch cycle 150, so a read in the cycle before
        the first one must return them clear, and a read in the first one must
        return the model's flags of the epoch's runs.
        """
        status_addr = self.hdr.addr("IRQ_STATUS")
        planned = {int(epoch): cycles for epoch, cycles in
                   self.meta.get("irq_first_reads", {}).items()}
        if not planned:
            self.fail("the program placed no IRQ_STATUS read at the first set cycles")
            return
        reads = {}
        for cycle, addr, value in self.log.timed_reads:
            if addr == status_addr:
                reads[cycle] = value
        cover = {(name, when): 0 for name in ("sat_hi", "sat_lo", "floor")
                 for when in ("before", "first")}
        compared = 0
        for epoch in self.epochs:
            if epoch not in planned:
                continue
            if epoch not in self.cap_runs or epoch not in self.floor_limits:
                self.fail(f"epoch {epoch}: no model run to compare the IRQ_STATUS reads with")
                continue
            base = epoch * EPOCH
            flags = {"sat_hi": self.cap_runs[epoch]["sat_hi"],
                     "sat_lo": self.cap_runs[epoch]["sat_lo"],
                     "floor": self.floor_limits[epoch]}
            for offset in planned[epoch]:
                if base + offset not in reads:
                    self.fail(f"epoch {epoch}: no IRQ_STATUS read set up in epoch cycle {offset}")
                    continue
                cap_set = offset >= CAP_READ_FIRST
                floor_set = offset >= FLOOR_READ_FIRST
                expected = ((flags["sat_hi"] and cap_set) << 2 |
                            (flags["sat_lo"] and cap_set) << 3 |
                            (flags["floor"] and floor_set) << 4)
                compared += 1
                self.compare(f"epoch {epoch} IRQ_STATUS run bits read in epoch cycle {offset}",
                             reads[base + offset] & IRQ_RUN_BITS, expected)
                names = ("sat_hi", "sat_lo") if offset < FLOOR_READ_FIRST - 1 else ("floor",)
                first = offset in (CAP_READ_FIRST, FLOOR_READ_FIRST)
                for name in names:
                    if flags[name]:
                        cover[(name, "first" if first else "before")] += 1
        print(f"ep_check: IRQ_STATUS read in {compared} of the cycles at and before "
              f"{CAP_READ_FIRST} and {FLOOR_READ_FIRST}, epochs with the flag high {cover}",
              flush=True)
        for (name, when), seen in cover.items():
            if seen == 0:
                self.fail(f"no epoch with the {name} flag high was read in the cycle "
                          f"{'of' if when == 'first' else 'before'} its first set read")

    # Gating inside the allocator run

    def check_gate_in_run(self):
        """Show that the targets compared in check_alloc could tell a late core count.

        For each cycle of the run other than its first, the model is run again
        with the gating of that cycle. The stimulus must change the targets
        for every such cycle in at least one epoch, so that a run taking its
        core counts there would fail the comparison with the design.
        """
        probes = {"t0 - 1": -1, "t0 + 1": 1, "t0 + 40": 40, "t0 + 160": 160,
                  "t0 + 319": ALLOC_CYCLES - 1}
        telling = {name: 0 for name in probes}
        changes = 0
        for epoch, (info, present, regs) in self.alloc_runs.items():
            start = epoch * EPOCH + ALLOC_START
            changes += len(self.log.pg.changes(start + 1, start + ALLOC_CYCLES - 1))
            budget = self.result(epoch, "CAP_GRANT_MW")
            cfg = ep_log.alloc_cfg(regs)
            for name, offset in probes.items():
                other = self.log.present_at(start + offset)
                if other == present:
                    continue
                alloc = ref.Allocator(self.variant)
                alloc.pointer = info["pointer"]
                late = alloc.run(budget, other, cfg)
                if late["target"] != info["target"]:
                    telling[name] += 1
        print(f"ep_check: {changes} gating changes inside the allocator runs, epochs whose "
              f"targets a core count from another cycle would change: {telling}", flush=True)
        for name, count in telling.items():
            if count == 0:
                self.fail(f"no epoch's targets would change with the core counts of {name}")

    # Telemetry status

    def check_tlm_status(self):
        missing_at = []
        oos_at = []
        end = self.log.end_cycle or 0
        for epoch in range(0, end // EPOCH + 1):
            _, _, missing, oos = self.log.epoch_beats(epoch)
            # an epoch cut off by the end of the log has no missing beats
            missing = [m for m in missing if m[0] < end]
            oos = [o for o in oos if o[0] < end]
            missing_at += [(cycle + 1, core) for cycle, core, _ in missing]
            oos_at += [(cycle + 1, core) for cycle, core in oos]
        reads = [(c, n, e, v) for c, n, e, v in self.log.reads
                 if n in ("TLM_MISSING_LO", "TLM_MISSING_HI", "TLM_OOS_LO", "TLM_OOS_HI",
                          "IRQ_STATUS")]
        if not reads:
            self.fail("no telemetry status read in the log")
        for cycle, name, _, value in reads:
            near = [c for c, _ in missing_at + oos_at if abs(c - cycle) <= 4]
            if near:
                self.fail(f"status read at cycle {cycle} too close to a beat error")
                continue
            miss = 0
            for at, core in missing_at:
                if at < cycle:
                    miss |= 1 << core
            out = 0
            for at, core in oos_at:
                if at < cycle:
                    out |= 1 << core
            expected = {"TLM_MISSING_LO": miss & 0xFFFFFFFF, "TLM_MISSING_HI": miss >> 32,
                        "TLM_OOS_LO": out & 0xFFFFFFFF, "TLM_OOS_HI": out >> 32}
            if name == "IRQ_STATUS":
                self.compare(f"cycle {cycle} IRQ_STATUS telemetry bits", value & 0x3,
                             int(miss != 0) | (int(out != 0) << 1))
            else:
                self.compare(f"cycle {cycle} {name}", value, expected[name])
        gated_valid = 0
        for cycle, beats in self.log.beats.items():
            slot = ref.slot_of_cycle(cycle % EPOCH)
            if slot and slot[0] in beats and self.log.gated(slot[0], cycle):
                gated_valid += 1
        print(f"ep_check: {len(missing_at)} missing and {len(oos_at)} out-of-slot beats "
              f"against {len(reads)} status reads, {gated_valid} valid beats from a "
              f"gated core in its own slot", flush=True)
        if gated_valid == 0:
            self.fail("no gated core drove a valid in its own slot")

        # the level interrupt follows the first enabled telemetry error
        enable_at = [w["cycle"] + 1 for w in self.log.writes
                     if w["addr"] == self.hdr.addr("IRQ_ENABLE") and not w["slverr"]
                     and w["data"] & 0x3]
        pulses = sorted(c for c, _ in missing_at + oos_at)
        if enable_at and pulses:
            first = max(enable_at[0], pulses[0] + 1)
            rises = [c for c, v in zip(self.log.irq.cycles, self.log.irq.values) if v == 1]
            falls = [c for c, v in zip(self.log.irq.cycles[1:], self.log.irq.values[1:])
                     if v == 0]
            self.compare("cycle o_irq first rises", rises[0] if rises else None, first)
            if falls:
                self.fail(f"o_irq fell at cycle {falls[0]} with no status clear")
        else:
            self.fail("no interrupt enable or no telemetry error to check o_irq with")
        return len(missing_at), len(oos_at)

    # Windows

    def check_windows(self):
        reads = [(c, n, v) for c, n, _, v in self.log.reads if n.startswith("WIN_")]
        if not reads:
            self.fail("no window read in the log")
            return
        values = {}
        for cycle, name, value in reads:
            values[name] = (cycle, value)
            group = "SHORT" if "SHORT" in name else "LONG"
            kind = "LAST" if "LAST" in name else "NEXT"
            if not name.endswith("_HI"):
                continue
            lo_cycle, lo = values[name[:-3] + "_LO"]
            seen = (value << 32) | lo
            bounds = [b for b in self.regs.boundaries[group] if b < lo_cycle]
            if kind == "LAST":
                expected = bounds[-1] if bounds else 0
            else:
                later = [b for b in self.regs.boundaries[group] if b >= lo_cycle]
                expected = later[0] if later else None
            self.compare(f"cycle {lo_cycle} {name[:-3]}", seen, expected)
        print(f"ep_check: {len(reads)} window reads, short boundaries "
              f"{self.regs.boundaries['SHORT'][:12]}, long {self.regs.boundaries['LONG'][:8]}",
              flush=True)

    # DVFS rules seen at the ports

    def check_one_change(self):
        worst = 0
        early = []
        for d in range(self.nv):
            timeline = self.vidx[d]
            per_epoch = {}
            for cycle, value in zip(timeline.cycles[1:], timeline.values[1:]):
                per_epoch.setdefault(cycle // EPOCH, []).append((cycle, value))
            for epoch, changes in per_epoch.items():
                worst = max(worst, len(changes))
                if len(changes) > 1:
                    self.fail(f"regulator {d}: {len(changes)} voltage changes in epoch "
                              f"{epoch} at cycles {[c for c, _ in changes]}")
                for cycle, value in changes:
                    before = timeline.at(cycle - 1)
                    if value > before and cycle % EPOCH < 512:
                        early.append((d, epoch, cycle % EPOCH))
        print(f"ep_check: at most {worst} voltage change per regulator per epoch, "
              f"raises early in an epoch {early[:4]}", flush=True)
        return early

    def request_index(self, d, cycle, code):
        """P-state of a regulator request that rises in a cycle with a code."""
        table = ep_log.vf_table(self.regs.at(cycle))
        index = [q for q in range(ref.NPSTATE) if table[q][0] == code]
        return index[0] if index else 0

    def check_dvfs_bounds(self):
        """No PLL request above the table frequency of its regulator's low bound."""
        f_per_v = self.na // self.nv
        low_bound = {}
        for d in range(self.nv):
            events = []
            req = self.log.vreq[d]
            for (cycle, (level, code)), before in zip(
                    list(zip(req.cycles, req.values))[1:], req.values[:-1]):
                if level == 1 and before[0] == 0:
                    events.append((cycle, 0, self.request_index(d, cycle, code)))
            for cycle, value in zip(self.vidx[d].cycles[1:], self.vidx[d].values[1:]):
                events.append((cycle, 1, value))
            bound = ep_log.Timeline(0)
            current = 0
            for cycle, kind, index in sorted(events):
                current = min(current, index) if kind == 0 else index
                bound.set(cycle, current)
            low_bound[d] = bound
        self.low_bound = low_bound
        requests = 0
        for f in range(self.na):
            d = f // f_per_v
            req = self.log.preq[f]
            rises = [(c, code) for (c, (level, code)), before in
                     zip(list(zip(req.cycles, req.values))[1:], req.values[:-1])
                     if level == 1 and before[0] == 0]
            for cycle, code in rises:
                requests += 1
                table = ep_log.vf_table(self.regs.at(cycle))
                ceiling = table[low_bound[d].at(cycle)][1]
                if code > ceiling:
                    self.fail(f"PLL {f} requested code {code} at cycle {cycle} above "
                              f"{ceiling}, the table frequency of regulator {d}'s "
                              f"low bound")
        print(f"ep_check: {requests} PLL requests checked against the low bound of "
              f"their regulator", flush=True)

    def check_vf_falling(self):
        """Show that the falling VF table made the ceiling differ from a monotonic reading.

        check_dvfs_bounds holds every PLL request under vf[vlb].fcode. With a
        table whose codes fall, a lower index can carry a higher frequency,
        so a ceiling taken as the highest frequency at or below the low bound
        is higher. The run must start PLL requests at such a low bound and
        leave PLLs whose target lies between the two ceilings.
        """
        f_per_v = self.na // self.nv
        starts = 0
        waiting = 0
        for f in range(self.na):
            d = f // f_per_v
            req = self.log.preq[f]
            for (cycle, (level, _)), before in zip(list(zip(req.cycles, req.values))[1:],
                                                    req.values[:-1]):
                if level != 1 or before[0] != 0:
                    continue
                table = ep_log.vf_table(self.regs.at(cycle))
                vlb = self.low_bound[d].at(cycle)
                if table[vlb][1] < max(table[q][1] for q in range(vlb + 1)):
                    starts += 1
        for epoch in self.epochs:
            cycle = epoch * EPOCH + EPOCH - 24
            table = ep_log.vf_table(self.regs.at(cycle))
            for f in range(self.na):
                target = self.result(epoch, "ALLOC_TARGET", f)
                if target is None:
                    continue
                vlb = self.low_bound[f // f_per_v].at(cycle)
                monotonic = max(table[q][1] for q in range(vlb + 1))
                if table[vlb][1] < table[target][1] <= monotonic:
                    waiting += 1
        print(f"ep_check: {starts} PLL requests started at a low bound below a lower index's "
              f"frequency, {waiting} PLL-epochs whose target only a monotonic reading of the "
              f"table would allow", flush=True)
        if starts == 0 or waiting == 0:
            self.fail("the falling VF table never set the ceiling apart from a monotonic one")

    def check_cap_story(self):
        """Clamp held at the top, floor clamp under an exceeded limit, recovery."""
        held_top = 0
        at_floor = []
        for epoch in self.epochs:
            regs = self.regs.at(epoch * EPOCH + CAP_START)
            hi = min(regs["CAP_MAX_MW"][0], regs["LIM_FAST_MW"][0])
            lo_word = self.result(epoch, "CAP_INTEG_LO")
            hi_word = self.result(epoch, "CAP_INTEG_HI")
            integ = signed((hi_word << 32) | lo_word, 64)
            head = signed(self.result(epoch, "CAP_HEADROOM"), 32)
            grant = self.result(epoch, "CAP_GRANT_MW")
            status = self.result(epoch, "CAP_STATUS")
            floor_sum = self.result(epoch - 1, "ALLOC_FLOOR_SUM_MW") \
                if epoch - 1 in self.log.results else 0
            if integ == hi << 12 and head > 0:
                held_top += 1
            if floor_sum > 0 and grant == floor_sum and status >> 9 & 1 and head < 0:
                at_floor.append(epoch)
        recovered = [e for e in self.epochs if at_floor and e > at_floor[-1]
                     and self.result(e, "CAP_GRANT_MW") > self.result(e - 1, "ALLOC_FLOOR_SUM_MW")
                     and signed(self.result(e, "CAP_HEADROOM"), 32) > 0
                     and not self.result(e, "CAP_STATUS") >> 9 & 1]
        print(f"ep_check: integrator held at the top clamp in {held_top} epochs, grant at "
              f"the floor sum with the limit exceeded in epochs {at_floor}, recovered in "
              f"epochs {recovered[:4]}", flush=True)
        if held_top < 2:
            self.fail("the integrator was not held at its top clamp for two epochs")
        if not at_floor:
            self.fail("no epoch had every domain at its floor with the limit exceeded")
        if not recovered:
            self.fail("the loop did not leave the floor clamp after the load drop")

    def check_floor_recovery(self, drop_epoch):
        """Floor clamp under an exceeded limit, then a prompt exit after the load falls."""
        at_floor = []
        for epoch in self.epochs:
            if epoch - 1 not in self.log.results:
                continue
            floor_sum = self.result(epoch - 1, "ALLOC_FLOOR_SUM_MW")
            grant = self.result(epoch, "CAP_GRANT_MW")
            status = self.result(epoch, "CAP_STATUS")
            head = signed(self.result(epoch, "CAP_HEADROOM"), 32)
            integ = signed((self.result(epoch, "CAP_INTEG_HI") << 32) |
                           self.result(epoch, "CAP_INTEG_LO"), 64)
            if not (floor_sum > 0 and grant == floor_sum and status >> 9 & 1 and head < 0):
                continue
            at_floor.append(epoch)
            if integ < floor_sum << 12:
                self.fail(f"epoch {epoch}: integrator {integ} wound below the floor clamp")
            info, present, regs = self.alloc_runs[epoch]
            n = ref.domain_cores(self.variant, present)
            floors = ep_log.alloc_cfg(regs)["floor_mw"]
            above = [k for k in range(self.na) if n[k] and info["alloc"][k] != floors[k]]
            if above:
                self.fail(f"epoch {epoch}: the stimulus left domains {above[:6]} above "
                          f"their floor")
        before = [e for e in at_floor if e <= drop_epoch]
        positive = [e for e in self.epochs if e > drop_epoch
                    and signed(self.result(e, "CAP_HEADROOM"), 32) > 0]
        print(f"ep_check: grant at the floor sum with the limit exceeded in epochs "
              f"{at_floor}, headroom positive again from epoch "
              f"{positive[0] if positive else None}", flush=True)
        if len(before) < 3:
            self.fail("fewer than three epochs at the floor clamp before the load fell")
        if not positive:
            self.fail("the headroom never turned positive after the load fell")
            return
        first = positive[0]
        grant = self.result(first, "CAP_GRANT_MW")
        floor_sum = self.result(first - 1, "ALLOC_FLOOR_SUM_MW")
        status = self.result(first, "CAP_STATUS")
        print(f"ep_check: in epoch {first} the grant is {grant} mW against the floor sum "
              f"{floor_sum} mW, low saturation {status >> 9 & 1}", flush=True)
        # anti-windup: the first positive headroom must lift the grant off the clamp
        if grant <= floor_sum or status >> 9 & 1:
            self.fail(f"epoch {first}: the loop did not leave the floor clamp on the "
                      f"first positive headroom")

    def check_sibling_ceiling(self):
        """No promotion lifts a sibling over its ceiling by raising the rail voltage."""
        import ep_program
        covered = 0
        lifted = 0
        for epoch in self.epochs:
            if epoch not in self.alloc_runs:
                continue
            info, present, regs = self.alloc_runs[epoch]
            cfg = ep_log.alloc_cfg(regs)
            n = ref.domain_cores(self.variant, present)
            price = ref.price_table(cfg["pcoef"], cfg["vsq"])
            eff = [max(f, c) for f, c in zip(cfg["floor_mw"], cfg["ceil_mw"])]
            # the own-ceiling rule shows that the run offered such a promotion
            own_rule = ref.Allocator(self.variant, rail_ceiling=False)
            own_rule.pointer = info["pointer"]
            own = own_rule.run(self.result(epoch, "CAP_GRANT_MW"), present, cfg)
            if ep_program.rail_sibling_over(self.variant, own, n, price, eff):
                covered += 1
            seen = dict(info)
            seen["target"] = [self.result(epoch, "ALLOC_TARGET", k) for k in range(self.na)]
            for g, k, r_before, r_after in ep_program.rail_sibling_over(
                    self.variant, seen, n, price, eff):
                lifted += 1
                self.fail(f"epoch {epoch}: promotion raised rail {g} from P{r_before} to "
                          f"P{r_after} and put cluster {k} at {n[k] * price[seen['target'][k]][r_after]}"
                          f" mW over its ceiling {eff[k]} mW")
        print(f"ep_check: {covered} runs in which comparing only the promoted cluster "
              f"would lift a sibling over its ceiling, {lifted} such lifts in the design's "
              f"targets", flush=True)
        if covered == 0:
            self.fail("no run offered a promotion that raises a rail past a sibling's "
                      "ceiling")

    def check_no_change_visible(self, early):
        """The early raise must change the estimate against a no-change report."""
        for d, epoch, _ in early:
            counted = epoch + 1
            if counted not in self.log.results:
                continue
            model = self.estimate(counted)
            reps = [dict(r) for r in self.vrep(counted)]
            flat = dict(reps[d])
            reps[d] = {"old_idx": flat["new_idx"], "new_idx": flat["new_idx"],
                       "n_old": EPOCH, "vcode": flat["vcode"]}
            base = counted * EPOCH
            counts, _, _, _ = self.log.epoch_beats(counted)
            therm = [self.log.latest(self.log.therm[k], base) for k in range(16)]
            other = ref.estimate(self.variant, counts, reps, self.log.present_at(base),
                                 therm, ep_log.est_cfg(self.regs.at(base + 1)))
            targets = [self.result(epoch, "ALLOC_TARGET", k) for k in range(self.na)]
            f_per_v = self.na // self.nv
            lower = min(targets[d * f_per_v:(d + 1) * f_per_v])
            raised = self.vidx[d].at((epoch + 1) * EPOCH - 1)
            print(f"ep_check: regulator {d} raised early in epoch {epoch}, its domains "
                  f"were targeted down to P{lower} in the same epoch, the estimate of "
                  f"it is {model['total_mw']} mW against {other['total_mw']} mW had it "
                  f"been reported as no change", flush=True)
            if lower >= raised:
                self.fail(f"epoch {epoch}: no return was targeted after the raise")
            if model["total_mw"] == other["total_mw"]:
                self.fail(f"epoch {epoch}: the stimulus cannot tell a change from none")
            return
        self.fail("no early raise with a counted epoch after it")

    # Targets

    def closed_loop(self, step, end=None):
        limit_long = self.regs.at(step * EPOCH)["LIM_LONG_MW"][0]
        limit_fast = self.regs.at(step * EPOCH)["LIM_FAST_MW"][0]
        epochs = [e for e in self.epochs if e >= step and (end is None or e < end)]
        long_avg = [self.result(e, "AVG_LONG_MW") for e in epochs]
        fast = [self.result(e, "AVG_FAST_MW") for e in epochs]
        plant = self.log.plant_power
        for e, lg, fs in zip(epochs, long_avg, fast):
            # the fast window read in epoch e is the power of epoch e - 1
            real = plant.get(e - 1)
            real_text = f"{real / 1000:8.2f} W" if real is not None else "     n/a"
            print(f"  epoch {e:3d} fast {fs / 1000:8.2f} W (bench cores {real_text}) "
                  f"long {lg / 1000:8.2f} W grant "
                  f"{self.result(e, 'CAP_GRANT_MW') / 1000:8.2f} W", flush=True)
        last_out = None
        for i, value in enumerate(long_avg):
            if abs(value - limit_long) > SETTLE_BAND * limit_long:
                last_out = i
        if last_out is None:
            settle = 0
        elif last_out == len(long_avg) - 1:
            settle = None
        else:
            settle = epochs[last_out + 1] - step
        overshoot = max(fast) / limit_fast - 1.0
        real_peak = max((plant.get(e - 1, 0.0) for e in epochs), default=0.0)
        print(f"ep_check: the bench's own core power peaks at {real_peak / 1000:.2f} W "
              f"after the step, {100 * (real_peak / limit_fast - 1):+.2f}% of the fast "
              f"limit (the loop acts on the estimate)", flush=True)
        ok_settle = settle is not None and settle <= SETTLE_EPOCHS
        ok_over = overshoot <= FAST_OVERSHOOT
        settle_text = "not inside the run" if settle is None else f"{settle} epochs"
        print(f"ep_check: long-window settling {settle_text} after the step "
              f"(target within {SETTLE_BAND:.0%} of {limit_long} mW inside "
              f"{SETTLE_EPOCHS} epochs) {'met' if ok_settle else 'MISSED'}")
        print(f"ep_check: fast-window peak {max(fast)} mW, overshoot "
              f"{100 * overshoot:+.2f}% of the {limit_fast} mW fast limit (target at "
              f"most {FAST_OVERSHOOT:.0%}) {'met' if ok_over else 'MISSED'}", flush=True)
        if not ok_settle:
            self.fail(f"long-window settling {settle_text} misses the target")
        if not ok_over:
            self.fail(f"fast-window overshoot {100 * overshoot:.2f}% misses the target")
        return settle, overshoot

    def limit_steps(self, planned):
        """Settling and overshoot of the long window after each long-limit step.

        The figures are measured, not judged. The test fails only when a step
        was not in force on its planned boundary or the run is too short to
        follow it.
        """
        limit = {e: self.regs.at(e * EPOCH + CAP_START)["LIM_LONG_MW"][0]
                 for e in self.epochs}
        steps = [e for e in self.epochs if e - 1 in limit and limit[e] != limit[e - 1]]
        self.compare("epochs of the long-limit steps", steps, planned)
        figures = []
        for number, at in enumerate(steps):
            end = steps[number + 1] if number + 1 < len(steps) else max(self.epochs) + 1
            epochs = [e for e in self.epochs if at <= e < end]
            before, after = limit[at - 1], limit[at]
            long_avg = [self.result(e, "AVG_LONG_MW") for e in epochs]
            binding = sum(1 for e in epochs if self.result(e, "CAP_STATUS") & 0x1F == 2)
            last_out = None
            for i, value in enumerate(long_avg):
                if abs(value - after) > SETTLE_BAND * after:
                    last_out = i
            if last_out == len(long_avg) - 1:
                self.fail(f"the long window is still outside the band at the end of "
                          f"the {before} to {after} mW step")
                settle = None
            else:
                settle = 0 if last_out is None else epochs[last_out + 1] - at
            excursion = after - min(long_avg) if after < before else max(long_avg) - after
            figures.append((before, after, at, settle,
                            max(excursion, 0) / abs(after - before), binding, len(epochs)))
        return figures

    def fast_bound(self, step):
        limit = self.meta["fast_limit"]
        peak = max(self.result(e, "EST_TOTAL_MW") for e in self.epochs if e >= step)
        over = peak / limit - 1.0
        real = max((self.log.plant_power.get(e - 1, 0.0) for e in self.epochs
                    if e >= step), default=0.0)
        print(f"ep_check: fast window peak {peak} mW after the step against the fast "
              f"limit {limit} mW: {100 * over:+.2f}% (bound +5%), the bench's own core "
              f"power peaks at {real:.0f} mW ({100 * (real / limit - 1):+.2f}%)",
              flush=True)
        if over > FAST_OVERSHOOT:
            self.fail(f"fast window {peak} mW exceeds the fast limit {limit} mW by "
                      f"{100 * over:.2f}%")

    def sibling_cover(self):
        """Epochs in which a cluster ran below its rail's voltage index."""
        count = 0
        for epoch in self.epochs:
            targets = [self.result(epoch, "ALLOC_TARGET", k) for k in range(16)]
            for g in range(4):
                rail = self.vidx[g].at((epoch + 1) * EPOCH - 1)
                if any(t is not None and t < rail for t in targets[4 * g:4 * g + 4]):
                    count += 1
        print(f"ep_check: {count} rail-epochs with a cluster held at a sibling's "
              f"higher voltage", flush=True)
        return count


def post_args(name, description):
    """Parse a post script's arguments and read the case's program and register header."""
    args = post.arguments(description)
    case = Path(args.case_dir)
    meta = json.loads((case / "program.json").read_text())
    hdr = regs_header.load(args.variant)
    print(f"{name}: reading {case / 'bench.log'}", flush=True)
    return args, case, meta, hdr


def check_case(checker, meta, variant):
    """Every check of one reset segment that the program asks for, from the model's reset state."""
    log = checker.log
    checks = meta["check"]
    cases = None
    checker.check_alignment()
    if log.errors:
        checker.fail(f"bench reported {len(log.errors)} errors, first: {log.errors[0]}")
    if not checker.epochs:
        checker.fail("no epoch results in the log")
        return cases
    checker.check_result_status()
    checker.check_reset_status()
    changes = checker.check_estimator()
    checker.check_averager()
    flags = checker.check_cap()
    cases = checker.check_alloc()
    checker.check_dvfs_bounds()
    if checks.get("vchange") and changes == 0:
        checker.fail("no voltage change fell inside a counted epoch")
    if checks.get("sibling") and checker.sibling_cover() == 0:
        checker.fail("no cluster ran below its rail's voltage")
    if checks.get("tlm"):
        missing, oos = checker.check_tlm_status()
        if missing == 0 or oos == 0:
            checker.fail("the stimulus made no missing or no out-of-slot beat")
    if checks.get("windows"):
        checker.check_windows()
    if checks.get("cap"):
        if flags["sat_hi"] == 0 or flags["sat_lo"] == 0:
            checker.fail("the capping run never saturated on both sides")
        checker.check_cap_story()
    if checks.get("alloc_cover"):
        for name in ("floor_limit", "gated", "manual", "promoted"):
            if cases[name] == 0:
                checker.fail(f"no allocator run covered the {name} case")
    if checks.get("one_change"):
        early = checker.check_one_change()
        if checks.get("early_raise"):
            if early:
                checker.check_no_change_visible(early)
            else:
                checker.fail("no raise was acknowledged early in an epoch")
    if "fast_bound" in checks:
        checker.fast_bound(checks["fast_bound"])
    if checks.get("floor_recovery"):
        checker.check_floor_recovery(meta["load_drop_epoch"])
    if checks.get("sibling_ceiling"):
        checker.check_sibling_ceiling()
    if checks.get("irq_flags"):
        checker.check_irq_flags()
        checker.check_irq_first_reads()
    if checks.get("gate_in_run"):
        checker.check_gate_in_run()
    if checks.get("vf_falling"):
        checker.check_vf_falling()
    if checks.get("limit_step"):
        planned = meta["limit_epochs"]
        settle, overshoot = checker.closed_loop(meta["step_epoch"], planned[0])
        print(f"ep_check: activity step: long window settles in {settle} epochs, "
              f"fast-window overshoot {100 * overshoot:+.2f}%", flush=True)
        for before, after, at, lsettle, lover, binding, runs in \
                checker.limit_steps(planned):
            text = "not inside the run" if lsettle is None else f"{lsettle} epochs"
            print(f"ep_check: long limit {before} to {after} mW at epoch {at}: long "
                  f"window within {SETTLE_BAND:.0%} of the limit in {text}, overshoot "
                  f"{100 * lover:.1f}% of the step, long limit binding in {binding} of "
                  f"{runs} runs (measured, no target)", flush=True)
    if checks.get("closed_loop"):
        checker.closed_loop(meta["step_epoch"])
        print("ep_check: running the SciPy check of the shipped gains", flush=True)
        code = subprocess.call([sys.executable, str(HERE / "pi_check.py"),
                                "--variant", variant])
        if code != 0:
            checker.fail(f"pi_check exited {code}")
    return cases


def check_segments(path, hdr, meta, variant, quiet=False):
    """Check each reset segment of a bench log on its own, the model restarted at each release.

    With quiet set, a segment prints only its failures and its summary line.
    """
    segments = ep_log.read_segments(path, variant)
    several = len(segments) > 1
    checkers = []
    shown = 0
    for number, (_, log) in enumerate(segments):
        checker = Checker(log, hdr, meta, variant, f"segment {number}: " if several else "")
        if several and not quiet:
            print(f"ep_check: segment {number}, reset released at tick {log.release_tick}",
                  flush=True)
        if quiet:
            with contextlib.redirect_stdout(io.StringIO()):
                checker.cases = check_case(checker, meta, variant)
            for text in checker.failures:
                shown += 1
                if shown <= SHOW_LIMIT:
                    print(f"  MISMATCH {text}", flush=True)
        else:
            checker.cases = check_case(checker, meta, variant)
        if several:
            print(f"ep_check: segment {number}: {len(log.results)} epochs of results, "
                  f"{checker.checked} values compared, {len(checker.failures)} failures",
                  flush=True)
        checkers.append(checker)
    return checkers


def main():
    args, case, meta, hdr = post_args("ep_check", __doc__)
    checkers = check_segments(case / "bench.log", hdr, meta, args.variant)
    checked = sum(c.checked for c in checkers)
    total = sum(len(c.failures) for c in checkers)
    where = f" in {len(checkers)} reset segments" if len(checkers) > 1 else ""
    print(f"ep_check: {checked} values compared, {total} failures{where}")
    return post.verdict("ep_check", total)


if __name__ == "__main__":
    sys.exit(main())
