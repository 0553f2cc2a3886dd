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


# Device timing of the device test. The timeouts cover the worst move or lock plus the three
# cycles to the sequencer, and the drop is at most the abort time (Device rules).
DEV_VREG_TIMEOUT = 800
DEV_PLL_TIMEOUT = 300
SEEN_CYCLES = 3
ABORT_CYCLES = 256
BENCH_SLEW = 4
RESET_GAP = 300
FAULT_HELD_THROUGH_RESET = 4

# A stretch ends by about epoch cycle 600 of its last epoch, before the new targets of that
# epoch can be used, because that epoch's results are never read
RESET_WAIT = 560


def latency_limits(hdr):
    """Largest acknowledge, lock and drop latencies that the device rules allow."""
    codes = [(hdr.reset("DVFS_VF", q) >> 8) & 0xFF for q in range(ref.NPSTATE)]
    worst_move = BENCH_SLEW * (max(codes) - min(codes))
    return {"vreg_ack": DEV_VREG_TIMEOUT - SEEN_CYCLES - worst_move, "vreg_drop": ABORT_CYCLES,
            "pll_lock": DEV_PLL_TIMEOUT - SEEN_CYCLES, "pll_drop": ABORT_CYCLES}


def plant(prog, vreg_ack, vreg_drop, pll_lock, pll_drop):
    prog.add(f"PLANT {vreg_ack} {vreg_drop} {pll_lock} {pll_drop}")


def random_plant(prog, limits):
    rng = prog.rng
    plant(prog, *(rng.randint(0, limits[key]) for key in
                  ("vreg_ack", "vreg_drop", "pll_lock", "pll_drop")))


def device_traffic(p, epoch, low=False):
    """Budget, limits or manual targets of one epoch, and two activity steps."""
    rng = p.rng
    base = epoch * EPOCH
    p.at(base + ep_program.HOOK_CYCLE)
    kind = "low" if low else rng.choice(["pin", "swing", "loop", "manual"])
    p.write("ALLOC_MANUAL", int(kind == "manual"))
    if kind == "manual":
        for k in rng.sample(range(p.na), max(4, p.na // 2)):
            p.write("ALLOC_MANUAL_TARGET", rng.randrange(ref.NPSTATE), k)
    elif kind == "loop":
        p.write("CAP_MIN_MW", 0)
        p.write("CAP_MAX_MW", 0xFFFFF)
        p.write("LIM_FAST_MW", rng.randrange(60000, 330000))
    else:
        budget = {"low": PIN_LOW_MW, "pin": rng.randrange(PIN_LOW_MW, PIN_HIGH_MW),
                  "swing": PIN_HIGH_MW if epoch % 2 == 0 else PIN_LOW_MW}[kind]
        p.write("LIM_FAST_MW", 0xFFFFF)
        p.write("CAP_MIN_MW", budget)
        p.write("CAP_MAX_MW", budget)
    p.commit()
    for _ in range(2):
        p.at(base + rng.randrange(EPOCH))
        p.activity(-1 if rng.random() < 0.5 else rng.randrange(ref.NCORE),
                   rng.randrange(100, 1001))


def device_segment(prog, plan, limits):
    """One stretch from reset: boot P-state, device timing, traffic and the reset that ends it."""
    rng = prog.rng
    hdr = prog.hdr
    epochs = plan["epochs"]
    prog.at(4)
    prog.write("DVFS_BOOT_PSTATE", plan["boot"])
    prog.write("DVFS_VREG_TIMEOUT", DEV_VREG_TIMEOUT)
    prog.write("DVFS_PLL_TIMEOUT", DEV_PLL_TIMEOUT)
    prog.write("IRQ_ENABLE", IRQ_DVFS_ERR)
    if plan["timing"] == "min":
        plant(prog, 0, 0, 0, 0)
    elif plan["timing"] == "max":
        plant(prog, *limits.values())
    else:
        random_plant(prog, limits)
    ep_program.setup_tables(prog, extra={"LIM_FAST_MW": 0xFFFFF})

    def hook(p, epoch):
        if plan.get("repair") == epoch:
            p.at(epoch * EPOCH + 20)
            p.add("REPAIR")
            p.at(epoch * EPOCH + ep_program.HOOK_CYCLE - 40)
            clear_errors(p)
            p.add("ERRS")
        if plan["timing"] == "random":
            p.at(epoch * EPOCH + rng.randrange(EPOCH))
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
        # every target at P0 after the clear, so that a regulator that failed in boot mode
        # can make its fresh request to its low bound of P0
        device_traffic(p, epoch, low=plan.get("repair") == epoch - 1)
        if epoch % 3 == 0:
            p.at(epoch * EPOCH + 20)
            p.add("ERRS")

    ep_program.run_epochs(prog, 1, epochs, hook)
    if plan.get("next_boot") is None:
        prog.at(epochs * EPOCH + 900)
        prog.add("IDX")
        prog.add("ERRS")
        prog.meta["epochs"] = epochs
        prog.meta["settle_from"] = plan["settle_from"]
        return

    # Faults held through the coming reset, then the reset once a request is up
    base = (epochs + 1) * EPOCH
    prog.at(base + 2)
    for kind, domain, extra in plan.get("holds", []):
        prog.add(f"{kind} {domain} {FAULT_HELD_THROUGH_RESET} {extra}")
    offset = rng.randint(*plan["offset"])
    vcode = (hdr.reset("DVFS_VF", plan["next_boot"]) >> 8) & 0xFF
    prog.add(f"RESET {RESET_WAIT - offset} {offset} {rng.randint(3, 8)} {vcode}")


def prog_dvfs_devices(make_program):
    """Four stretches from reset with the device timing at its limits and in between."""
    first = make_program()
    rng = first.rng
    limits = latency_limits(first.hdr)
    nv, nf = first.nv, first.na

    # Acknowledges held after release: inside the gap, through one Low timeout, through two
    once = {"v": RESET_GAP + DEV_VREG_TIMEOUT + 100, "p": RESET_GAP + DEV_PLL_TIMEOUT + 100}
    twice = {"v": 2 * (RESET_GAP + DEV_VREG_TIMEOUT) + 200,
             "p": 2 * (RESET_GAP + DEV_PLL_TIMEOUT) + 200}
    vregs = rng.sample(range(nv), min(nv, 2))
    plls = rng.sample(range(nf), 3)
    holds = [("VFAULT", vregs[0], twice["v"]), ("PFAULT", plls[0], once["p"]),
             ("PFAULT", plls[1], twice["p"])]
    if len(vregs) > 1:
        holds.append(("VFAULT", vregs[1], once["v"]))
    boots = [0, rng.randint(8, 15), rng.randint(1, 7), rng.randint(1, 15)]
    plans = [
        {"timing": "min", "epochs": 12, "offset": (0, 0),
         "holds": [("VFAULT", vregs[-1], 60), ("PFAULT", plls[2], 100)]},
        {"timing": "max", "epochs": 12, "offset": (1, 40), "holds": holds},
        {"timing": "random", "epochs": 14, "offset": (5, 120), "repair": 3},
        {"timing": "random", "epochs": 16, "settle_from": 12},
    ]
    segments = []
    for number, plan in enumerate(plans):
        plan["boot"] = boots[number]
        plan["next_boot"] = boots[number + 1] if number + 1 < len(plans) else None
        prog = first if number == 0 else make_program()
        prog.rng = rng
        device_segment(prog, plan, limits)
        prog.meta.update({key: plan[key] for key in ("timing", "boot", "epochs")})
        prog.meta["holds"] = plan.get("holds", [])
        segments.append(prog)
    segments[-1].end()
    return segments, limits


def save_segments(segments, limits, case_dir, meta):
    """One program file, each stretch in its own time order, its cycles counted from its reset."""
    lines = []
    for prog in segments:
        lines += [f"{cycle} {text}\n" for cycle, _, text in sorted(prog.lines)]
    path = Path(case_dir) / "program.txt"
    path.write_text("".join(lines))
    meta = dict(meta, limits=limits, timeouts={"vreg": DEV_VREG_TIMEOUT, "pll": DEV_PLL_TIMEOUT},
                segments=[prog.meta for prog in segments])
    (Path(case_dir) / "program.json").write_text(json.dumps(meta, indent=1))
    print(f"dvfs_program: {len(lines)} lines in {len(segments)} stretches written to {path}")


def main():
    args = ep_program.program_args("dvfs_program", __doc__, epochs=60)
    if args is None:
        return 1
    if args.test == "dvfs_devices":
        segments, limits = prog_dvfs_devices(lambda: ep_program.Program(args.variant, args.seed))
        save_segments(segments, limits, args.case_dir,
                      {"variant": args.variant, "seed": args.seed, "test": args.test})
        for number, prog in enumerate(segments):
            print(f"dvfs_program: stretch {number}: {prog.meta['timing']} device timing, boot "
                  f"P{prog.meta['boot']}, {prog.meta['epochs']} epochs, held through the reset "
                  f"that ends it {prog.meta['holds']}")
        print(f"dvfs_program: latency limits {limits}")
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
