#!/usr/bin/env python3
"""Stimulus programs of the DVFS traffic and device tests (pre script)."""

import json
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import ep_program  # noqa: E402
import lat_ref as ref  # noqa: E402

EPOCH = ref.EPOCH_CYCLES

# Bench fault kinds (fault_e in the bench package)
FAULT_NONE = 0
FAULT_LATE = 1
FAULT_MISSING = 2
FAULT_STUCK_HIGH = 3
FAULT_ACK_AFTER_WITHDRAW = 5

# Timeouts cover the slowest bench move (4 cycles a code over 120 codes) and lock
VREG_TIMEOUT = 600
PLL_TIMEOUT = 64
IRQ_DVFS_ERR = 0x20

# Budget span of the pinned grant, from below the P0 total to above the P15 total
PIN_LOW_MW = 40000
PIN_HIGH_MW = 420000

PHASES = ("pin", "loop", "pin", "manual")
PHASE_EPOCHS = 5
FIRST_EPISODE = 6
EPISODE_EPOCHS = 6
SETTLE_EPOCHS = 5


def new_table(rng, hdr):
    """Random VF table with entry 0 kept and both codes rising strictly."""
    base = hdr.reset("DVFS_VF", 0)
    vcode = [(base >> 8) & 0xFF]
    fcode = [base & 0xFF]
    for q in range(1, ref.NPSTATE):
        room_v = 0xC8 - vcode[-1] - (ref.NPSTATE - 1 - q)
        room_f = 0xFF - fcode[-1] - (ref.NPSTATE - 1 - q)
        vcode.append(vcode[-1] + rng.randint(1, max(1, min(14, room_v))))
        fcode.append(fcode[-1] + rng.randint(1, max(1, min(16, room_f))))
    return [(v << 8) | f for v, f in zip(vcode, fcode)]


def clear_errors(prog):
    for name in ("DVFS_VREG_ERR_LO", "DVFS_VREG_ERR_HI", "DVFS_PLL_ERR_LO", "DVFS_PLL_ERR_HI"):
        prog.write(name, 0xFFFFFFFF)
    prog.write("IRQ_STATUS", IRQ_DVFS_ERR)


def prog_dvfs_traffic(prog, epochs):
    rng = prog.rng
    hdr = prog.hdr
    nf = prog.na
    nv = prog.nv

    # Handshake timing and the DVFS interrupt before the first gap ends
    prog.at(4)
    prog.write("DVFS_VREG_TIMEOUT", VREG_TIMEOUT)
    prog.write("DVFS_PLL_TIMEOUT", PLL_TIMEOUT)
    prog.write("IRQ_ENABLE", IRQ_DVFS_ERR)
    ep_program.setup_tables(prog, extra={"LIM_FAST_MW": 0xFFFFF})

    last_work = epochs - SETTLE_EPOCHS
    episodes = {}
    kinds = ["vmissing", "table", "pmissing", "vlate", "pstuck", "table", "plate", "vwithdraw",
             "pwithdraw"]
    epoch = FIRST_EPISODE
    number = 0
    while epoch + 5 <= last_work:
        episodes[epoch] = kinds[number % len(kinds)]
        number += 1
        epoch += EPISODE_EPOCHS
    prog.meta["episodes"] = {str(e): k for e, k in episodes.items()}
    busy_epochs = set(range(5, last_work, 7))
    gated = set()
    plan = {"manual_zero": set(), "table_write": {}, "error_read": {}, "repair": {}}
    swing = set()
    for start, kind in episodes.items():
        if kind != "table":
            swing.update({start, start + 1, start + 2})
        if kind == "table":
            plan["manual_zero"].update({start, start + 1, start + 2})
            plan["table_write"][start + 3] = new_table(rng, hdr)
        else:
            plan["error_read"][start + 4] = kind
            plan["repair"][start + 4] = kind

    def pinned(p, budget):
        p.write("CAP_MIN_MW", budget)
        p.write("CAP_MAX_MW", budget)

    def hook(p, epoch):
        base = epoch * EPOCH

        # Sequencer checks at the start of an epoch, before the estimator runs
        p.at(base + 20)
        if epoch in plan["table_write"]:
            p.write_refused("DVFS_VF", plan["table_write"][epoch][5], 5)
            p.write("DVFS_CTRL", 0)
            p.add("IDLE 400")
            for q, word in enumerate(plan["table_write"][epoch]):
                if q > 0:
                    p.write("DVFS_VF", word, q)
            p.write("DVFS_CTRL", 1)
            p.add("IDX")
        if epoch in plan["error_read"]:
            kind = plan["error_read"][epoch]
            p.add("ERRS")
            if kind in ("vmissing", "pmissing", "pstuck"):
                # a domain in error refuses the table even when the sequencer is stopped
                p.write("DVFS_CTRL", 0)
                p.add("TRY_IDLE 600")
                p.add("DOMAIN_ERROR_VF 3")
                p.write("DVFS_CTRL", 1)
            p.add("REPAIR")
        if epoch % 3 == 0:
            p.add("ERRS")

        # Budget, limits and activity of this epoch
        p.at(base + ep_program.HOOK_CYCLE)
        if epoch in plan["repair"]:
            clear_errors(p)
            p.add("ERRS")
        if epoch > last_work:
            # fixed targets, because the rotating promotion moves targets under a fixed budget
            if epoch == last_work + 1:
                p.write("ALLOC_MANUAL", 1)
                for k in range(nf):
                    p.write("ALLOC_MANUAL_TARGET", rng.randrange(ref.NPSTATE), k)
                p.commit()
            return
        if epoch in plan["manual_zero"]:
            p.write("ALLOC_MANUAL", 1)
            for k in range(nf):
                p.write("ALLOC_MANUAL_TARGET", 0, k)
            p.commit()
            return
        phase = PHASES[(epoch // PHASE_EPOCHS) % len(PHASES)]
        if epoch in swing:
            # every domain swings across the table, so the faulty device is asked at once
            p.write("ALLOC_MANUAL", 0)
            p.write("LIM_FAST_MW", 0xFFFFF)
            pinned(p, PIN_HIGH_MW if epoch % 2 == 0 else PIN_LOW_MW)
        elif phase == "pin":
            p.write("ALLOC_MANUAL", 0)
            p.write("LIM_FAST_MW", 0xFFFFF)
            pinned(p, rng.randrange(PIN_LOW_MW, PIN_HIGH_MW))
        elif phase == "loop":
            p.write("ALLOC_MANUAL", 0)
            p.write("CAP_MIN_MW", 0)
            p.write("CAP_MAX_MW", 0xFFFFF)
            p.write("LIM_FAST_MW", rng.randrange(60000, 330000))
        else:
            p.write("ALLOC_MANUAL", 1)
            for k in rng.sample(range(nf), max(4, nf // 2)):
                p.write("ALLOC_MANUAL_TARGET", rng.randrange(ref.NPSTATE), k)
        p.commit()

        # Activity steps at random cycles of the epoch
        for _ in range(2):
            p.at(base + rng.randrange(EPOCH))
            p.activity(-1 if rng.random() < 0.5 else rng.randrange(ref.NCORE),
                       rng.randrange(100, 1001))

        # Faults at the devices, repaired four epochs later
        if epoch in episodes and episodes[epoch] != "table":
            kind = episodes[epoch]
            p.at(base + 420)
            if kind == "vmissing":
                p.add(f"VFAULT {rng.randrange(nv)} {FAULT_MISSING} 0")
            elif kind == "pmissing":
                p.add(f"PFAULT {rng.randrange(nf)} {FAULT_MISSING} 0")
            elif kind == "pstuck":
                p.add(f"PFAULT {rng.randrange(nf)} {FAULT_STUCK_HIGH} 0")
            elif kind == "vlate":
                p.add(f"VFAULT {rng.randrange(nv)} {FAULT_LATE} {rng.randrange(60, 500)}")
            elif kind == "plate":
                p.add(f"PFAULT {rng.randrange(nf)} {FAULT_LATE} {rng.randrange(30, 60)}")
            elif kind == "vwithdraw":
                # the late acknowledge of each abandoned request falls inside the gap
                p.add(f"VFAULT {rng.randrange(nv)} {FAULT_ACK_AFTER_WITHDRAW} "
                      f"{rng.randrange(4, 250)}")
            else:
                p.add(f"PFAULT {rng.randrange(nf)} {FAULT_ACK_AFTER_WITHDRAW} "
                      f"{rng.randrange(4, 250)}")
        elif not any(start <= epoch <= start + 4 for start in episodes):
            # slower devices that still answer inside their timeouts
            p.at(base + rng.randrange(EPOCH))
            p.add(f"VFAULT {rng.randrange(nv)} {FAULT_LATE} {rng.randrange(0, 80)}")
            p.add(f"PFAULT {rng.randrange(nf)} {FAULT_LATE} {rng.randrange(0, 30)}")

        # Cores gated for a phase, each gated domain targeted at P0
        if epoch % PHASE_EPOCHS == 0:
            for core in sorted(gated):
                p.add(f"GATE {core} 0")
            gated.clear()
            if epoch + PHASE_EPOCHS <= last_work:
                for _ in range(rng.randrange(0, 6)):
                    core = rng.randrange(ref.NCORE)
                    block = range(core - core % 4, core - core % 4 + 4)
                    for member in (block if rng.random() < 0.3 else [core]):
                        gated.add(member)
                for core in sorted(gated):
                    p.add(f"GATE {core} 1")

        # A table write while a handshake is in flight
        if epoch in busy_epochs:
            p.at(base + 610)
            p.add(f"VF_BUSY {rng.randrange(1, ref.NPSTATE)} 120")

    ep_program.run_epochs(prog, 1, epochs, hook)

    # Every domain should sit at its last target once the settle epochs have passed
    prog.at(epochs * EPOCH + 900)
    prog.add("IDX")
    prog.add("ERRS")
    prog.meta["epochs"] = epochs
    prog.meta["settle_from"] = last_work + 1


# Device timing of the device test (Device rules). A timeout covers the worst move or lock
# plus the three cycles to the sequencer, a drop comes within the abort time and is seen low
# before the Fall timeout, and the request gap is at least the abort time plus three cycles.
SEEN_CYCLES = 3
ABORT_CYCLES = 256
MIN_GAP = ABORT_CYCLES + SEEN_CYCLES
BENCH_SLEW = 4
FAULT_HELD_THROUGH_RESET = 4

# Ranges the timeouts and the request gap are drawn from in each stretch
VREG_TIMEOUT_MAX = 1200
PLL_TIMEOUTS = (40, 600)
GAPS = (MIN_GAP, 700)

# Margin of a held acknowledge to the phase edges that decide its timeouts, and the cycle by
# which the first device timing of a stretch is set
HOLD_MARGIN = 16
PLANT_CYCLE = 24

# A stretch ends by about epoch cycle 600 of its last epoch, before the new targets of that
# epoch can be used, because that epoch's results are never read
RESET_WAIT = 560


def table_vcodes(hdr):
    return [(hdr.reset("DVFS_VF", q) >> 8) & 0xFF for q in range(ref.NPSTATE)]


def latency_limits(hdr, vreg_timeout, pll_timeout):
    """Largest acknowledge, lock and drop latencies that the device rules allow."""
    codes = table_vcodes(hdr)
    worst_move = BENCH_SLEW * (max(codes) - min(codes))
    return {"vreg_ack": vreg_timeout - SEEN_CYCLES - worst_move,
            "vreg_drop": min(ABORT_CYCLES, vreg_timeout - SEEN_CYCLES),
            "pll_lock": pll_timeout - SEEN_CYCLES,
            "pll_drop": min(ABORT_CYCLES, pll_timeout - SEEN_CYCLES)}


def draw_timing(rng, hdr, plan):
    """Timeouts, request gap and the first device timing of one stretch."""
    codes = table_vcodes(hdr)
    low = BENCH_SLEW * (max(codes) - min(codes)) + SEEN_CYCLES
    if plan["timing"] == "edge":
        plan["vreg_timeout"] = rng.randint(600, 1100)
        plan["pll_timeout"] = rng.randint(PLL_TIMEOUTS[0], 300)
        plan["gap"] = MIN_GAP
    else:
        plan["vreg_timeout"] = rng.randint(low, VREG_TIMEOUT_MAX)
        plan["pll_timeout"] = rng.randint(*PLL_TIMEOUTS)
        plan["gap"] = rng.randint(*GAPS)
    limits = latency_limits(hdr, plan["vreg_timeout"], plan["pll_timeout"])
    plan["limits"] = limits
    keys = ("vreg_ack", "vreg_drop", "pll_lock", "pll_drop")
    if plan["timing"] == "min":
        plan["plant"] = [0, 0, 0, 0, BENCH_SLEW]
    elif plan["timing"] == "max":
        plan["plant"] = [limits[key] for key in keys] + [BENCH_SLEW]
    else:
        plan["plant"] = [rng.randint(0, limits[key]) for key in keys] + [BENCH_SLEW]


def plan_edge(rng, hdr, plan):
    """Targets that swing every regulator across part of the table at a slew that brings its
    acknowledge to the last cycle before the timeout, or one cycle after it."""
    codes = table_vcodes(hdr)
    span = rng.randint(2, 11)
    low = rng.randint(0, ref.NPSTATE - 1 - span)
    distance = codes[low + span] - codes[low]
    timeout = plan["vreg_timeout"]
    slew = (timeout - SEEN_CYCLES - rng.randint(2, 40)) // distance
    under = timeout - SEEN_CYCLES - slew * distance
    lock = plan["pll_timeout"] - SEEN_CYCLES
    plan.update(boot=low, low=low, high=low + span, distance=distance, slew=slew,
                vreg_under=under)
    drops = [ABORT_CYCLES, plan["limits"]["pll_drop"]]

    # Phase epochs, each used by the allocator from the next: regulators under and over in
    # both directions, then the PLLs over, and a lowering in flight at the reset
    phases = [(5, "high", under, lock), (8, "low", under, lock),
              (11, "high", under + 1, lock), (14, "low", under + 1, lock),
              (17, "high", under, lock + 1), (21, "clear", under, lock), (23, "low", under, lock)]
    plan["phases"] = [{"epoch": e, "target": t, "plant": [a, drops[0], b, drops[1], slew]}
                      for e, t, a, b in phases]
    plan["epochs"] = 24


def edge_hook(p, plan, epoch):
    """Targets and device timing of one epoch of the edge stretch."""
    base = epoch * EPOCH
    phase = next((x for x in plan["phases"] if x["epoch"] == epoch), None)
    if phase is not None:
        p.at(base + 20)
        plant(p, phase["plant"])
    p.at(base + 40)
    p.add("ERRS")
    if phase is None:
        return
    if phase["target"] == "clear":
        p.at(base + ep_program.HOOK_CYCLE - 40)
        clear_errors(p)
        p.add("ERRS")
        return
    p.at(base + ep_program.HOOK_CYCLE)
    for k in range(p.na):
        p.write("ALLOC_MANUAL_TARGET", plan[phase["target"]], k)
    p.commit()


def plant(prog, values):
    prog.add("PLANT " + " ".join(str(v) for v in values))


def random_plant(prog, limits):
    rng = prog.rng
    plant(prog, [rng.randint(0, limits[key]) for key in
                 ("vreg_ack", "vreg_drop", "pll_lock", "pll_drop")] + [BENCH_SLEW])


def hold_length(rng, rounds, timeout, gap, drop, reset_gap):
    """Cycles after release that a held acknowledge stays up, for the timeouts wanted.

    The acknowledge is seen low extra + 3 + drop cycles after release, drop being the
    first drop latency of the stretch, which every hold outlasts. Rounds 0 puts that inside
    the reset gap, rounds 1 inside the first Low phase, rounds 2 after one Low timeout and
    rounds 3 after two, where the domain is in error.
    """
    edges = [drop + SEEN_CYCLES + PLANT_CYCLE - HOLD_MARGIN, reset_gap, reset_gap + timeout,
             reset_gap + 2 * timeout + gap, reset_gap + 2 * timeout + gap + 400 + HOLD_MARGIN]
    seen = rng.randint(edges[rounds] + HOLD_MARGIN, edges[rounds + 1] - 1 - HOLD_MARGIN)
    return seen - SEEN_CYCLES - drop


def phase_writes(p, plan, epoch):
    """Timeouts and the gap written inside the phases that they time, up to the hook of the
    epoch after this one.

    Regulator moves run mostly early in an epoch and PLL moves also from the first use of new
    targets, so both timeouts are raised and lowered back early, and the PLL timeout again
    before the results read, in this epoch and the two before it, because a domain may have no
    move in flight in one of them. Before the results read of this epoch the PLL timeout is
    set to 1 for one write, which times out every PLL in Low, Rise or Fall. In the next epoch
    the regulator timeout is set to 1 for one write, and the gap is raised, lowered back and
    set to 1 inside the Gap that follows. Each engine meets one such timeout at most, so none
    goes into error.
    """
    base = epoch * EPOCH
    vreg = {"DVFS_VREG_TIMEOUT": plan["vreg_timeout"]}
    pll = {"DVFS_PLL_TIMEOUT": plan["pll_timeout"]}
    gap = {"DVFS_REQ_GAP": plan["gap"]}
    steps = []
    for back in (-2, -1, 0):
        steps += [(back * EPOCH + 40, vreg | pll, 300), (back * EPOCH + 80, vreg | pll, 0),
                  (back * EPOCH + 650, pll, 300), (back * EPOCH + 670, pll, 0)]
    steps += [(690, pll, None), (EPOCH + 24, vreg, None), (EPOCH + 120, gap, 300),
              (EPOCH + 160, gap, 0), (EPOCH + 200, gap, None)]
    for cycle, names, extra in steps:
        p.at(base + cycle)
        for name, value in names.items():
            p.write(name, 1 if extra is None else value + extra)
        if extra is None:
            for name, value in names.items():
                p.write(name, value)


def device_traffic(p, epoch, kind=None):
    """Budget, limits or manual targets of one epoch, and two activity steps."""
    rng = p.rng
    base = epoch * EPOCH
    p.at(base + ep_program.HOOK_CYCLE)
    kind = kind or rng.choice(["pin", "swing", "loop", "manual"])
    p.write("ALLOC_MANUAL", int(kind == "manual"))
    if kind == "manual":
        for k in rng.sample(range(p.na), max(4, p.na // 2)):
            p.write("ALLOC_MANUAL_TARGET", rng.randrange(ref.NPSTATE), k)
    elif kind == "loop":
        p.write("CAP_MIN_MW", 0)
        p.write("CAP_MAX_MW", 0xFFFFF)
        p.write("LIM_FAST_MW", rng.randrange(60000, 330000))
    else:
        budget = {"low": PIN_LOW_MW, "high": PIN_HIGH_MW,
                  "pin": rng.randrange(PIN_LOW_MW, PIN_HIGH_MW),
                  "swing": PIN_HIGH_MW if epoch % 2 == 0 else PIN_LOW_MW}[kind]
        p.write("LIM_FAST_MW", 0xFFFFF)
        p.write("CAP_MIN_MW", budget)
        p.write("CAP_MAX_MW", budget)
    p.commit()
    for _ in range(2):
        p.at(base + rng.randrange(EPOCH))
        p.activity(-1 if rng.random() < 0.5 else rng.randrange(ref.NCORE),
                   rng.randrange(100, 1001))


def device_segment(prog, plan, following):
    """One stretch from reset: boot P-state, device timing, traffic and the reset that ends it."""
    rng = prog.rng
    hdr = prog.hdr
    epochs = plan["epochs"]
    limits = plan["limits"]
    prog.at(4)
    prog.write("DVFS_BOOT_PSTATE", plan["boot"])
    prog.write("DVFS_VREG_TIMEOUT", plan["vreg_timeout"])
    prog.write("DVFS_PLL_TIMEOUT", plan["pll_timeout"])
    prog.write("IRQ_ENABLE", IRQ_DVFS_ERR)
    plant(prog, plan["plant"])

    # The gap is first written once every engine has left its reset gap, so that the hold
    # cases through reset keep their planned edges
    reset_gap = hdr.reset("DVFS_REQ_GAP")
    resume = prog.cursor
    prog.at(reset_gap + 4)
    prog.write("DVFS_REQ_GAP", plan["gap"])
    prog.at(resume)
    extra = {"LIM_FAST_MW": 0xFFFFF}
    if plan["timing"] == "edge":
        extra.update(ALLOC_MANUAL=1, ALLOC_MANUAL_TARGET=[plan["low"]] * prog.na)
    ep_program.setup_tables(prog, extra=extra)

    def hook(p, epoch):
        if plan["timing"] == "edge":
            edge_hook(p, plan, epoch)
            return
        if plan.get("repair") == epoch:
            p.at(epoch * EPOCH + 20)
            p.add("REPAIR")
            p.at(epoch * EPOCH + ep_program.HOOK_CYCLE - 40)
            clear_errors(p)
            p.add("ERRS")
        if plan.get("phase_writes") == epoch:
            phase_writes(p, plan, epoch)
        if plan["timing"] == "random":
            # no redraw before the acknowledges held through the reset have dropped
            cycle = epoch * EPOCH + rng.randrange(EPOCH)
            if cycle >= plan.get("quiet_until", 0):
                p.at(cycle)
                random_plant(p, limits)
        settle = plan.get("settle_from")
        if settle is not None and epoch >= settle:
            # fixed targets, because the rotating promotion moves targets under a fixed budget
            if epoch == settle:
                p.at(epoch * EPOCH + ep_program.HOOK_CYCLE)
                p.write("ALLOC_MANUAL", 1)
                for k in range(p.na):
                    p.write("ALLOC_MANUAL_TARGET", rng.randrange(ref.NPSTATE), k)
                p.commit()
            return
        # Every target at P0 after the clear, so that a regulator that failed in boot mode
        # can make its fresh request to its low bound of P0. Before a reset every domain goes
        # to P0 and then to P15 from epoch cycle 646 of the last epoch, so a regulator either
        # raises over the whole table across the boundary or, still lowering then, raises
        # from the boundary. Either way a request is up when the reset comes.
        kind = None
        if plan.get("repair") == epoch - 1 or (following and epoch == epochs - 2):
            kind = "low"
        elif following and epoch == epochs - 1:
            kind = "high"
        device_traffic(p, epoch, kind)
        if epoch % 3 == 0:
            p.at(epoch * EPOCH + 20)
            p.add("ERRS")

    ep_program.run_epochs(prog, 1, epochs, hook)
    if following is None:
        prog.at(epochs * EPOCH + 900)
        prog.add("IDX")
        prog.add("ERRS")
        prog.meta["epochs"] = epochs
        prog.meta["settle_from"] = plan["settle_from"]
        return

    # Faults held through the coming reset, then the reset once a request is up
    base = (epochs + 1) * EPOCH
    prog.at(base + 2)
    for kind, domain in plan.get("released", []):
        prog.add(f"{kind} {domain} {FAULT_NONE} 0")
    for kind, domain, extra_cycles, _ in plan.get("holds", []):
        prog.add(f"{kind} {domain} {FAULT_HELD_THROUGH_RESET} {extra_cycles}")
    offset = rng.randint(*plan["offset"])
    vcode = table_vcodes(hdr)[following["boot"]]
    prog.add(f"RESET {RESET_WAIT - offset} {offset} {rng.randint(3, 8)} {vcode}")


def plan_holds(rng, hdr, plan, following, wanted):
    """Hold lengths into the next stretch, drawn for its timeouts, gap and first drops."""
    reset_gap = hdr.reset("DVFS_REQ_GAP")
    holds = []
    ends = []
    for kind, domain, rounds in wanted:
        timeout = following["vreg_timeout" if kind == "VFAULT" else "pll_timeout"]
        drop = following["plant"][1 if kind == "VFAULT" else 3]
        extra = hold_length(rng, rounds, timeout, following["gap"], drop, reset_gap)
        holds.append([kind, domain, extra, rounds])
        ends.append(extra + SEEN_CYCLES + drop)
    plan["holds"] = holds
    following["quiet_until"] = max(ends, default=0) + 64
    following["released"] = [[kind, domain] for kind, domain, _, _ in holds]
    return max(ends, default=0)


def prog_dvfs_devices(make_program):
    """Five stretches from reset with the device timing at its limits and in between."""
    first = make_program()
    rng = first.rng
    hdr = first.hdr
    nv, nf = first.nv, first.na

    plans = [
        {"timing": "min", "epochs": 12, "offset": (0, 0)},
        {"timing": "max", "epochs": 12, "offset": (1, 40)},
        {"timing": "random", "epochs": 14, "offset": (5, 120)},
        {"timing": "edge", "offset": (1, 40)},
        {"timing": "random", "epochs": 16, "settle_from": 12},
    ]
    boots = [0, rng.randint(8, 15), rng.randint(1, 7), None, rng.randint(1, 15)]
    for plan, boot in zip(plans, boots):
        draw_timing(rng, hdr, plan)
        if plan["timing"] == "edge":
            plan_edge(rng, hdr, plan)
        else:
            plan["boot"] = boot

    # Acknowledges held after release: in the reset gap, in the first Low phase, through one
    # Low timeout and through two
    vregs = rng.sample(range(nv), min(nv, 2))
    plls = rng.sample(range(nf), 3)
    plan_holds(rng, hdr, plans[0], plans[1],
               [("VFAULT", vregs[-1], rng.randint(0, 1)), ("PFAULT", plls[2], rng.randint(0, 1))])
    wanted = [("VFAULT", vregs[0], 3), ("PFAULT", plls[0], 2), ("PFAULT", plls[1], 3)]
    if len(vregs) > 1:
        wanted.append(("VFAULT", vregs[1], 2))
    end = plan_holds(rng, hdr, plans[1], plans[2], wanted)
    plans[2]["repair"] = max(3, (end + 64) // EPOCH + 1)

    # Timing writes inside phases, clear of the repair, the reset and the settle epochs
    plans[2]["phase_writes"] = min(plans[2]["repair"] + 2, plans[2]["epochs"] - 4)
    plans[4]["phase_writes"] = plans[4]["settle_from"] - 3

    segments = []
    for number, plan in enumerate(plans):
        following = plans[number + 1] if number + 1 < len(plans) else None
        prog = first if number == 0 else make_program()
        prog.rng = rng
        device_segment(prog, plan, following)
        prog.meta.update({key: plan[key] for key in plan if key not in ("offset",)})
        prog.meta["holds"] = plan.get("holds", [])
        segments.append(prog)
    segments[-1].end()
    return segments


def save_segments(segments, case_dir, meta):
    """One program file, each stretch in its own time order, its cycles counted from its reset."""
    lines = []
    for prog in segments:
        lines += [f"{cycle} {text}\n" for cycle, _, text in sorted(prog.lines)]
    path = Path(case_dir) / "program.txt"
    path.write_text("".join(lines))
    meta = dict(meta, segments=[prog.meta for prog in segments])
    (Path(case_dir) / "program.json").write_text(json.dumps(meta, indent=1))
    print(f"dvfs_program: {len(lines)} lines in {len(segments)} stretches written to {path}")


def main():
    args = ep_program.program_args("dvfs_program", __doc__, epochs=60)
    if args is None:
        return 1
    if args.test == "dvfs_devices":
        segments = prog_dvfs_devices(lambda: ep_program.Program(args.variant, args.seed))
        save_segments(segments, args.case_dir,
                      {"variant": args.variant, "seed": args.seed, "test": args.test})
        for number, prog in enumerate(segments):
            m = prog.meta
            print(f"dvfs_program: stretch {number}: {m['timing']} device timing, boot "
                  f"P{m['boot']}, {m['epochs']} epochs, timeouts {m['vreg_timeout']} and "
                  f"{m['pll_timeout']}, request gap {m['gap']}, first plant {m['plant']}, held "
                  f"through the reset that ends it {m['holds']}")
            if m["timing"] == "edge":
                print(f"dvfs_program: stretch {number}: P{m['low']} to P{m['high']} "
                      f"({m['distance']} codes) at {m['slew']} cycles a code, acknowledge "
                      f"latency {m['vreg_under']}")
        return 0
    prog = ep_program.Program(args.variant, args.seed)
    prog.meta["test"] = args.test
    prog_dvfs_traffic(prog, args.epochs)
    prog.end()
    prog.save(args.case_dir)
    print(f"dvfs_program: {args.epochs} epochs, episodes {prog.meta['episodes']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
