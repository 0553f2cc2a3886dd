#!/usr/bin/env python3
"""Check the DVFS device and reset test against the models (post script)."""

import bisect
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import dvfs_check  # noqa: E402
import dvfs_ref as dv  # noqa: E402
import ep_check  # noqa: E402
import ep_log  # noqa: E402
import post  # noqa: E402

# Landings the test must check over all its stretches in each build
LANDING_FLOOR = {"rail": 400, "ivr": 1500}

# How a timing write inside a phase meets the cycles already spent there
KIND_RAISED = "raised"
KIND_ABOVE = "lowered above the cycles spent"
KIND_BELOW = "lowered to or below the cycles spent"

# Cycles from the device raising its acknowledge to the sequencer seeing it (Device rules)
SEEN_CYCLES = 3

# Timeouts before the first request and the error of each kind of hold through reset
HOLD_KINDS = {0: ("in the reset gap", 0, 0), 1: ("in the first Low phase", 0, 0),
              2: ("through one Low timeout", 1, 0), 3: ("through two Low timeouts", 2, 1)}


class StretchChecker(dvfs_check.DvfsChecker):
    """Sequencer checks of one stretch from reset, which the next reset may cut short."""

    cut = False
    label = ""

    def fail(self, text):
        super().fail(self.label + text)

    def idle_stretches(self, engine):
        # A start decided in the last cycle before a reset would rise inside the reset, so
        # that cycle is left out of the prompt-start check.
        out = super().idle_stretches(engine)
        if self.cut and out and not out[-1][2]:
            first, last, _ = out[-1]
            out[-1] = (first, last - 1, False)
        return out


def device_times(req, ack):
    """Acknowledge delays and drop delays at the ports, in cycles from the request edge."""
    raise_times = []
    drop_times = []
    for rise, fall, _ in dv.request_intervals(req):
        stop = fall if fall is not None else rise + 100000
        up = [c for c, v in ack.changes(rise, stop - 1) if v == 1]
        if not up:
            continue
        raise_times.append(up[0] - rise)
        if fall is not None:
            down = [c for c, v in ack.changes(fall, fall + 100000) if v == 0]
            if down:
                drop_times.append(down[0] - fall)
    return raise_times, drop_times


def handshakes(engine, ack):
    """(rise, code, port delay of the acknowledge or None) of every request of an engine."""
    out = []
    for rise, fall, code in engine.requests:
        stop = fall if fall is not None else rise + 100000
        up = [c for c, v in ack.changes(rise, stop - 1) if v == 1]
        out.append((rise, code, up[0] - rise if up else None))
    return out


def check_gap_write(checker, log, plan, hdr):
    """The request gap is first written with every engine out of Gap around the write, and
    later only by the writes inside a phase."""
    addr = hdr.addr("DVFS_REQ_GAP")
    writes = [w for w in log.writes if w["addr"] == addr and not w["slverr"]]
    allowed = 1 + (4 if plan.get("phase_writes") is not None else 0)
    if len(writes) != allowed or writes[0]["data"] & 0xFFFF != plan["gap"]:
        checker.fail(f"DVFS_REQ_GAP was not written first with {plan['gap']} and then "
                     f"{allowed - 1} times inside a Gap: "
                     f"{[(w['cycle'], w['data']) for w in writes]}")
        return
    cycle = writes[0]["cycle"]
    near = [e.name for e in checker.vreg + checker.pll
            if any(e.state_at(c) == dv.GAP for c in range(cycle - 2, cycle + 3))]
    print(f"dvfs_devices_check: request gap {plan['gap']} written in cycle {cycle}, "
          f"{len(near)} engines in Gap beside it", flush=True)
    if near:
        checker.fail(f"DVFS_REQ_GAP written in cycle {cycle} beside the Gap of {near[0]}, "
                     f"which the program places outside every Gap")


def check_phase_writes(checker, log, plan, hdr):
    """Timeouts and the gap written inside the phases that they time, by how the new value
    meets the cycles already spent. The engines end every phase on the value in force, and
    each end is compared at the ports through the request's fall or the next rise."""
    if plan.get("phase_writes") is None:
        return {}
    writes = checker.writes()
    first = (plan["phase_writes"] - 2) * dvfs_check.EPOCH
    timed = (dv.LOW, dv.RISE, dv.FALL)
    found = {}
    for name, engines, phases in (("DVFS_VREG_TIMEOUT", checker.vreg, timed),
                                  ("DVFS_PLL_TIMEOUT", checker.pll, timed),
                                  ("DVFS_REQ_GAP", checker.vreg + checker.pll, (dv.GAP,))):
        reg = hdr.regs[name]
        line = post.register_line(reg, writes)
        counts = {KIND_RAISED: 0, KIND_ABOVE: 0, KIND_BELOW: 0}
        for cycle, addr, _, _ in writes:
            old, new = line.at(cycle), line.at(cycle + 1)
            if addr != reg["addr"] or cycle < first or old == new:
                continue

            # engines in a phase entered before the value is in force and still in it then
            for engine in engines:
                index = bisect.bisect_right(engine.state_cycles, cycle) - 1
                if index < 0 or engine.states[index][1] not in phases:
                    continue
                if index + 1 < len(engine.states) and engine.state_cycles[index + 1] <= cycle + 1:
                    continue
                spent = cycle + 2 - engine.state_cycles[index]
                if new > old:
                    counts[KIND_RAISED] += 1
                elif spent >= max(new, 1):
                    counts[KIND_BELOW] += 1
                else:
                    counts[KIND_ABOVE] += 1
        found[name] = counts
    print(f"dvfs_devices_check: timing writes inside a phase from epoch "
          f"{plan['phase_writes'] - 2} to {plan['phase_writes'] + 1}, engines met by kind "
          f"{found}", flush=True)
    return found


def check_edge(checker, log, plan, seen):
    """Regulator acknowledges just under and just over the timeout on a part of the table,
    and PLL locks just under it and just over it twice."""
    vto = plan["vreg_timeout"]
    pto = plan["pll_timeout"]
    codes = [(checker.hdr.reset("DVFS_VF", q) >> 8) & 0xFF for q in range(dv.NPSTATE)]
    full = max(codes) - min(codes)
    found = {"under raise": 0, "under lowering": 0, "over raise": 0, "over lowering": 0}
    for d, engine in enumerate(checker.vreg):
        held = None
        rows = handshakes(engine, log.vack[d])
        for number, (rise, code, up) in enumerate(rows):
            if up is None or held is None or code == held or abs(code - held) >= full:
                held = code if up is not None else held
                continue
            way = "raise" if code > held else "lowering"
            timed_out = rise + vto - 1 in engine.timeouts
            if up == vto - SEEN_CYCLES and not timed_out:
                found[f"under {way}"] += 1
            elif up == vto - SEEN_CYCLES + 1 and timed_out:
                retry = rows[number + 1] if number + 1 < len(rows) else None
                if retry is None or retry[1] != code or retry[2] is None:
                    checker.fail(f"regulator {d}: the request of cycle {rise} timed out with "
                                 f"its acknowledge one cycle late, and no retry of code "
                                 f"{code:#04x} was acknowledged")
                else:
                    found[f"over {way}"] += 1
            held = code
    errors = [e.name for e in checker.vreg if any(c <= checker.end for c, _ in e.errors)]
    print(f"dvfs_devices_check: regulator moves of {plan['distance']} codes at "
          f"{plan['slew']} cycles a code against timeout {vto}: {found}, "
          f"{len(errors)} regulators in error", flush=True)
    for key, count in found.items():
        if not count:
            checker.fail(f"no regulator acknowledge {key.split()[0]} its timeout on a "
                         f"{key.split()[1]} of less than the full range")
    if errors:
        checker.fail(f"{errors[0]} went into error, although every retry was in time")

    # PLL locks at the last cycle and one cycle after it
    under = 0
    failed = 0
    for f, engine in enumerate(checker.pll):
        rows = handshakes(engine, log.pack[f])
        under += sum(1 for rise, _, up in rows
                     if up == pto - SEEN_CYCLES and rise + pto - 1 not in engine.timeouts)
        late = [rise for rise, _, up in rows
                if up == pto - SEEN_CYCLES + 1 and rise + pto - 1 in engine.timeouts]
        if len(late) >= 2 and any(c <= checker.end for c, _ in engine.errors):
            failed += 1
    fresh = checker.counts.get("pll_fresh", 0)
    print(f"dvfs_devices_check: {under} PLL locks in the last cycle before timeout {pto}, "
          f"{failed} PLLs in error after two locks one cycle late, {fresh} fresh PLL starts, "
          f"PLL error seen set in {seen['DVFS_PLL_ERR']} reads and DVFS_ERR in {seen['IRQ']}",
          flush=True)
    if not under or not failed or not fresh or not seen["DVFS_PLL_ERR"] or not seen["IRQ"]:
        checker.fail("the PLL locks did not reach both sides of the timeout, the error and "
                     "its clear")


def hold_seen_low(log, kind, domain):
    """First cycle after release in which the sequencer sees a held acknowledge low."""
    ack = (log.vack if kind == "VFAULT" else log.pack)[domain]
    falls = [c for c, v in ack.changes(0, 100000) if v == 0]
    if ack.at(0) == 0:
        return 0
    return falls[0] + dv.SYNC_CYCLES if falls else None


def before_first_request(engine):
    """Timeouts and errors of an engine before its first request rose."""
    first = engine.requests[0][0] if engine.requests else None
    timeouts = [t for t in engine.timeouts if first is None or t < first]
    errors = [e for e, _ in engine.errors if first is None or e < first]
    return timeouts, errors


def check_stretch(number, lines, log, case, plan, meta, hdr, variant, last):
    """Epoch chain and sequencer checks of one stretch, and what its stimulus reached."""
    print(f"dvfs_devices_check: stretch {number}, {plan['timing']} device timing, boot "
          f"P{plan['boot']}, reset released at tick {log.release_tick}", flush=True)
    label = f"stretch {number}: "
    chain = ep_check.Checker(log, hdr, plan, variant, label)

    # Direct settings written after the last epoch read still count up to the reset
    horizon = (max(log.results) + 1) * dvfs_check.EPOCH if log.results else 0
    if log.end_cycle is not None and log.end_cycle > horizon:
        chain.regs = ep_log.RegisterModel(hdr)
        chain.regs.replay(log.writes, log.end_cycle)
    dvfs_check.check_chain(chain, log)
    checker = StretchChecker(log, chain, hdr, variant, case, lines)
    checker.cut = not last
    checker.label = label
    seen, _ = dvfs_check.check_sequencer(checker, plan, settled=last)
    end = checker.end
    check_gap_write(checker, log, plan, hdr)
    checker.phase_writes = check_phase_writes(checker, log, plan, hdr)

    # Boot P-state above 0
    if plan["boot"] > 0:
        boots = (checker.counts.get("pll_boot", 0), checker.counts.get("regulator_boot", 0))
        print(f"dvfs_devices_check: {boots[0]} PLL starts in boot mode and {boots[1]} "
              f"regulator boot starts to P{plan['boot']}", flush=True)
        if not boots[0] or not boots[1]:
            checker.fail(f"boot P{plan['boot']} was not requested by a PLL and a regulator")

    # Device timing at the ports
    times = {}
    for kind, reqs, acks in (("regulator", log.vreq, log.vack), ("PLL", log.preq, log.pack)):
        ups, downs = [], []
        for domain in range(checker.nv if kind == "regulator" else checker.nf):
            up, down = device_times(reqs[domain], acks[domain])
            ups += up
            downs += down
        times[kind] = (ups, downs)
        timeout = plan["vreg_timeout" if kind == "regulator" else "pll_timeout"]
        if ups and downs:
            print(f"dvfs_devices_check: {kind} acknowledge {min(ups)} to {max(ups)} cycles "
                  f"after the request rose (timeout {timeout}), dropped {min(downs)} to "
                  f"{max(downs)} cycles after it fell", flush=True)
        else:
            checker.fail(f"no {kind} handshake completed")
    limits = plan["limits"]
    timeouts = {"vreg": plan["vreg_timeout"], "pll": plan["pll_timeout"]}
    if plan["timing"] == "min" and times["PLL"][0] and times["regulator"][1]:
        if min(times["PLL"][0]) != 0 or min(times["PLL"][1]) != 0 or \
                min(times["regulator"][1]) != 0:
            checker.fail("the PLL lock and the device drops did not reach 0 cycles")
    if plan["timing"] == "max" and times["PLL"][0] and times["regulator"][1]:
        # the lock is seen in the last Rise cycle before the timeout
        edge = [a for e in checker.pll for a, _, kind in e.acks
                if kind == "start" and any(a == r + timeouts["pll"] - 1
                                           for r, _, _ in e.requests)]
        print(f"dvfs_devices_check: {len(edge)} PLL locks seen in the last cycle before "
              f"their timeout", flush=True)
        if max(times["PLL"][0]) != limits["pll_lock"] or not edge:
            checker.fail(f"no PLL locked after {limits['pll_lock']} cycles, in the last cycle "
                         f"before its timeout")
        if max(times["PLL"][1]) != limits["pll_drop"] or \
                max(times["regulator"][1]) != limits["vreg_drop"]:
            checker.fail("the device drops did not reach the abort time")

    if plan["timing"] == "edge":
        check_edge(checker, log, plan, seen)

    # Faults held through the reset that started this stretch
    held = meta["segments"][number - 1]["holds"] if number else []
    failed_boot = False
    reset_gap = hdr.reset("DVFS_REQ_GAP")
    for kind, domain, extra, rounds in held:
        engine = (checker.vreg if kind == "VFAULT" else checker.pll)[domain]
        timeout = timeouts["vreg" if kind == "VFAULT" else "pll"]
        timeouts_before, errors_before = before_first_request(engine)
        where, want_timeouts, want_errors = HOLD_KINDS[rounds]
        low = hold_seen_low(log, kind, domain)
        edges = [0, reset_gap, reset_gap + timeout, reset_gap + 2 * timeout + plan["gap"],
                 None]
        print(f"dvfs_devices_check: {engine.name} held its acknowledge {extra} cycles after "
              f"release, seen low in cycle {low}: {len(timeouts_before)} timeouts and "
              f"{len(errors_before)} errors before its first request", flush=True)
        if low is None or low < edges[rounds] or (edges[rounds + 1] is not None and
                                                  low >= edges[rounds + 1]):
            checker.fail(f"{engine.name}: the acknowledge meant to fall {where} was seen low "
                         f"in cycle {low}")
        failed_boot |= rounds == 3
        if (len(timeouts_before), len(errors_before)) != (want_timeouts, want_errors):
            checker.fail(f"{engine.name}: held {where}, but {len(timeouts_before)} timeouts "
                         f"and {len(errors_before)} errors came before its first request")
    if failed_boot:
        fresh = (checker.counts.get("regulator_fresh", 0), checker.counts.get("pll_fresh", 0))
        print(f"dvfs_devices_check: {fresh[0]} regulator and {fresh[1]} PLL fresh starts "
              f"after the clear", flush=True)
        if not all(fresh):
            checker.fail("no regulator or no PLL started afresh after its error was cleared")

    # Handshakes in flight at the reset that ends this stretch
    if not last:
        engines = checker.vreg + checker.pll
        flight = [e.name for e in engines if e.state_at(end) in (dv.RISE, dv.FALL)]
        up = [e.name.split()[0] for e in engines if any(r <= end and (f is None or f > end)
                                                        for r, f, _ in e.requests)]
        print(f"dvfs_devices_check: reset after cycle {end} with {len(flight)} handshakes in "
              f"flight, {up.count('regulator')} regulator and {up.count('PLL')} PLL requests "
              f"up", flush=True)
        if not flight:
            checker.fail(f"no handshake was in flight at the reset after cycle {end}")
    return chain, checker


def main():
    args, case, meta, hdr = ep_check.post_args("dvfs_devices_check", __doc__)
    segments = ep_log.read_segments(case / "bench.log", args.variant)
    plans = meta["segments"]
    failures = 0
    landings = 0
    checked = 0
    met = {}
    if len(segments) != len(plans):
        print(f"  MISMATCH {len(segments)} stretches between resets in the log, the program "
              f"has {len(plans)}")
        failures += 1
    for number, ((lines, log), plan) in enumerate(zip(segments, plans)):
        chain, checker = check_stretch(number, lines, log, case, plan, meta, hdr,
                                       args.variant, number == len(plans) - 1)
        failures += len(chain.failures) + len(checker.problems)
        landings += checker.counts.get("landings", 0)
        checked += chain.checked
        for name, counts in checker.phase_writes.items():
            for kind, count in counts.items():
                met[(name, kind)] = met.get((name, kind), 0) + count
        print(f"dvfs_devices_check: stretch {number}: {chain.checked} epoch-chain values, "
              f"{checker.counts.get('landings', 0)} landings, "
              f"{len(chain.failures) + len(checker.problems)} failures", flush=True)

    # Every kind of timing write inside a phase must meet an engine in some stretch
    for name in ("DVFS_VREG_TIMEOUT", "DVFS_PLL_TIMEOUT", "DVFS_REQ_GAP"):
        for kind in (KIND_RAISED, KIND_ABOVE, KIND_BELOW):
            count = met.get((name, kind), 0)
            print(f"dvfs_devices_check: {name} {kind} inside a phase: {count} engines")
            if not count:
                print(f"  MISMATCH no {name} write {kind} met an engine in a phase that it times")
                failures += 1

    floor = LANDING_FLOOR[args.variant]
    print(f"dvfs_devices_check: {landings} P-state landings checked, floor {floor}")
    if landings < floor:
        print(f"  MISMATCH only {landings} P-state landings checked, the floor is {floor}")
        failures += 1
    print(f"dvfs_devices_check: {checked} epoch-chain values compared, {failures} failures")
    return post.verdict("dvfs_devices_check", failures)


if __name__ == "__main__":
    sys.exit(main())
