#!/usr/bin/env python3
"""Stimulus programs of the epoch-loop tests (pre script)."""

import argparse
import json
import random
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import lat_ref as ref  # noqa: E402
import plant as plant_model  # noqa: E402
import regs_header  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
RESULT_CYCLE = 700
HOOK_CYCLE = 300
FIRST_HOOK_EPOCH = 2
FAULT_LATE = 1
IRQ_CLEAR_CYCLE = 150
IRQ_READ_CYCLE = 960
IRQ_CAP_BITS = 0x0C
IRQ_FLOOR_BIT = 0x10
IRQ_RUN_BITS = IRQ_CAP_BITS | IRQ_FLOOR_BIT
# IRQ_STATUS reads 1 from A + 33 for the capping bits and t0 + 321 for FLOOR_LIMIT
IRQ_CAP_FIRST_READ = 326
IRQ_FLOOR_FIRST_READ = 646
IRQ_HOOK_CYCLE = 330
IRQ_QUIET = ((300, IRQ_HOOK_CYCLE), (620, 650))


class Program:
    """Timed command list that the bench test runs in order."""

    def __init__(self, variant, seed):
        self.variant = variant
        self.rng = random.Random(seed)
        self.hdr = regs_header.load(variant)
        self.lines = []
        self.cursor = 0
        _, self.nv, self.na = ref.build_sizes(variant)
        self.meta = {"variant": variant, "seed": seed}

    def at(self, cycle):
        """Place the next commands at a cycle."""
        self.cursor = cycle
        return self

    def add(self, text, cost=0):
        self.lines.append((self.cursor, len(self.lines), text))
        self.cursor += cost

    def write(self, name, value, index=0):
        self.add(f"W {self.hdr.addr(name, index):03x} {value & 0xFFFFFFFF:08x}", 3)

    def write_refused(self, name, value, index=0):
        self.add(f"WERR {self.hdr.addr(name, index):03x} {value & 0xFFFFFFFF:08x}", 3)

    def commit(self):
        self.write("LIM_COMMIT", 1)

    def activity(self, core, permille):
        self.add(f"ACT {core} {permille}")

    def results(self, epoch):
        self.at(epoch * EPOCH + RESULT_CYCLE)
        self.add(f"RESULTS {epoch}", 3 * (14 + self.na))

    def end(self):
        last = max((cycle for cycle, _, _ in self.lines), default=0)
        self.at(last + 1)
        self.add("END")

    def save(self, case_dir):
        # the bench runs the commands in time order, each not before its cycle
        ordered = sorted(self.lines)
        path = Path(case_dir) / "program.txt"
        path.write_text("".join(f"{cycle} {text}\n" for cycle, _, text in ordered))
        (Path(case_dir) / "program.json").write_text(json.dumps(self.meta,
                                                                indent=1))
        print(f"ep_program: {len(self.lines)} lines written to {path}")


def setup_tables(prog, extra=None, dvfs=True, hold=None):
    """Program the calibrated tables and any other settings, then commit.

    Every group stays pending from this commit to its own boundary, which
    for the long window is epoch 16, so every shadow setting a test needs
    before then goes into extra.
    """
    case = plant_model.load_case()
    plant = plant_model.Plant(case, plant_model.vf_reset(prog.hdr))
    cal = plant_model.calibration(plant)
    prog.meta["calibration"] = cal
    for q in range(ref.NPSTATE):
        for e in range(ref.NEVENT):
            prog.write("EST_WEIGHT", cal["weight"][q][e], 8 * q + e)
    for row in range(16):
        for col in range(8):
            prog.write("EST_LEAK", cal["leak"][row][col], 8 * row + col)
    prog.write("EST_DYN_SCALE", cal["dyn_scale"])
    prog.write("EST_LEAK_SCALE", cal["leak_scale"])
    for q in range(ref.NPSTATE):
        prog.write("ALLOC_PCOEF", cal["pcoef"][q], q)
        prog.write("ALLOC_VSQ", cal["vsq"][q], q)
    for name, values in (extra or {}).items():
        if not isinstance(values, list):
            values = [values]
        for k, value in enumerate(values):
            prog.write(name, value, k)
    prog.commit()
    # no unit delivers a result before epoch 1, cycle 292
    resume = prog.cursor
    prog.at(EPOCH - 24)
    prog.add("PROBE")
    prog.at(resume)
    if hold:
        hold(prog)
    if dvfs:
        prog.write("DVFS_CTRL", 1)
    return plant


def run_epochs(prog, first, last, per_epoch=None):
    """Read the results of every epoch and run a hook in each.

    The setup commit of the ivr build lands in epoch 1, and its groups stay
    pending until the next boundary, so hooks start in epoch 2.
    """
    for epoch in range(first, last + 1):
        prog.results(epoch)
        if per_epoch and epoch >= FIRST_HOOK_EPOCH:
            prog.at(epoch * EPOCH + HOOK_CYCLE)
            per_epoch(prog, epoch)


# Test programs


def prog_estimator(prog):
    """Voltage changes mid-epoch, rail clusters held by a sibling."""
    weights = [255 if k % 4 == 0 else 40 + 20 * (k % 4) for k in range(prog.na)]
    setup_tables(prog, {"ALLOC_WEIGHT": weights})
    rng = prog.rng
    limits = [200000, 120000, 230000, 90000, 170000, 260000, 60000, 150000,
              210000, 110000, 190000, 80000]

    def hook(p, epoch):
        # move the fast limit so the targets step up and down
        p.at(epoch * EPOCH + HOOK_CYCLE)
        if epoch - 2 < len(limits):
            p.write("LIM_FAST_MW", limits[epoch - 2])
            p.commit()
        for core in rng.sample(range(ref.NCORE), 8):
            p.at(epoch * EPOCH + rng.randrange(300, 900))
            p.activity(core, rng.randrange(200, 1001))

    run_epochs(prog, 1, 14, hook)
    prog.meta["check"] = {"chain": True, "vchange": True,
                          "sibling": prog.variant == "rail"}


def prog_tlm_gating(prog):
    """Gating mid-epoch and mid-slot, missing and out-of-slot beats."""
    setup_tables(prog)
    prog.write("IRQ_ENABLE", 0x3)
    rng = prog.rng
    events = []

    def hook(p, epoch):
        base = epoch * EPOCH
        if epoch == 2:
            # gate core 9 mid-epoch and core 20 inside its own slot
            p.at(base + 700)
            p.add("GATE 9 1")
            slot = 16 + 4 * 20 + 2
            p.at(base + EPOCH + slot)
            p.add("GATE 20 1")
        if epoch == 3:
            # a valid from a gated core in its own slot is ignored
            p.at(base + 400)
            p.add(f"OOS 9 {base + EPOCH + 16 + 4 * 9 + 1}")
        if epoch == 4:
            p.at(base + 500)
            p.add("GATE 9 0")
            p.add("GATE 20 0")
        if epoch in (3, 5, 6):
            for core in rng.sample(range(ref.NCORE), 3):
                beat = rng.randrange(4)
                p.at(base + 400)
                p.add(f"SKIP {core} {beat}")
                events.append(("skip", epoch, core, beat))
            core = rng.randrange(ref.NCORE)
            cycle = base + EPOCH + rng.choice([5, 300, 900, 16 + 4 * ((core + 1) % 64)])
            p.at(base + 400)
            p.add(f"OOS {core} {cycle}")
        if epoch in (4, 7):
            p.at(base + RESULT_CYCLE - 60)
            p.add("STATUS", 15)
        # keep the rest of the loop busy with activity changes
        p.at(base + 350)
        p.activity(rng.randrange(ref.NCORE), rng.randrange(300, 1001))

    run_epochs(prog, 1, 8, hook)
    prog.at(8 * EPOCH + 900)
    prog.add("STATUS", 15)
    prog.meta["check"] = {"chain": True, "tlm": True}


def prog_avg_window(prog):
    """Averager against the model across committed shift and length changes."""
    setup_tables(prog, {"AVG_SHORT_SHIFT": 2, "WIN_SHORT_LEN": 3,
                        "AVG_LONG_SHIFT": 1, "WIN_LONG_LEN": 5})
    rng = prog.rng

    def hook(p, epoch):
        base = epoch * EPOCH
        p.at(base + 120)
        p.activity(-1, rng.randrange(100, 1001))
        p.at(base + 480)
        p.add("WINDOWS", 30)
        if epoch == 2:
            # the short group is still pending, so its shadow is refused
            p.write_refused("AVG_SHORT_SHIFT", 4)
        if epoch == 17:
            p.write("AVG_LONG_SHIFT", 4)
            p.write("WIN_LONG_LEN", 2)
            p.commit()

    run_epochs(prog, 1, 30, hook)
    prog.meta["check"] = {"chain": True, "windows": True}


def prog_cap(prog):
    """Integrator clamps, Ki 0 and 1, the floor sum as the lower clamp."""
    floor_each = 100000 // prog.na
    setup_tables(prog, {"LIM_SHORT_MW": 60000})

    def hook(p, epoch):
        p.at(epoch * EPOCH + HOOK_CYCLE)
        if epoch == 2:
            # large sustained headroom on the fast limit alone, Ki 0
            p.write("LIM_ENABLE", 0x1)
            p.write("LIM_FAST_MW", 0xFFFFF)
            p.write("CAP_KI", 0)
            p.write("CAP_KP", 1)
            p.commit()
        if epoch == 4:
            # the smallest integral step
            p.write("CAP_KI", 1)
            p.commit()
        if epoch == 6:
            # the largest step reaches the clamp and must stay there
            p.write("CAP_KI", 0xFFFF)
            p.commit()
        if epoch == 10:
            # every domain at its floor while the short limit is exceeded
            p.write("CAP_KP", p.hdr.reset("CAP_KP"))
            p.write("CAP_KI", p.hdr.reset("CAP_KI"))
            p.write("LIM_ENABLE", 0x7)
            p.write("LIM_FAST_MW", 200000)
            for k in range(p.na):
                p.write("ALLOC_FLOOR_MW", floor_each, k)
            p.commit()
            p.activity(-1, 1000)
        if epoch == 16:
            # the load drops and the loop must leave the floor clamp
            p.activity(-1, 100)
        if epoch == 21:
            for k in range(p.na):
                p.write("ALLOC_FLOOR_MW", 0, k)
            p.commit()

    run_epochs(prog, 1, 24, hook)
    prog.meta["check"] = {"chain": True, "cap": True}


def prog_alloc(prog):
    """Equal weights, floors above the budget, gated domains, manual mode."""
    setup_tables(prog)
    rng = prog.rng
    per = ref.NCORE // prog.na

    def hook(p, epoch):
        base = epoch * EPOCH + HOOK_CYCLE
        p.at(base)
        if epoch == 2:
            p.write("LIM_FAST_MW", 150000)
            p.commit()
        if epoch == 4:
            # gate one whole domain and one core of another
            for c in range(3 * per, 4 * per):
                p.add(f"GATE {c} 1")
            p.add(f"GATE {5 * per + per - 1} 1")
        if epoch == 6:
            for k in range(p.na):
                p.write("ALLOC_FLOOR_MW", 20000 if p.variant == "rail" else 5000, k)
            p.commit()
        if epoch == 8:
            for k in range(p.na):
                p.write("ALLOC_FLOOR_MW", 0, k)
                p.write("ALLOC_MANUAL_TARGET", rng.randrange(16), k)
            p.write("ALLOC_MANUAL", 1)
            p.commit()
        if epoch == 10:
            p.write("ALLOC_MANUAL", 0)
            for k in range(p.na):
                p.write("ALLOC_WEIGHT", rng.randrange(256), k)
                p.write("ALLOC_CEIL_MW", rng.choice([0xFFFF, 3000, 9000]), k)
            p.commit()
        if epoch == 12:
            for c in range(ref.NCORE):
                p.add(f"GATE {c} 0")

    run_epochs(prog, 1, 14, hook)
    prog.meta["check"] = {"chain": True, "alloc_cover": True}


def prog_rail_mixed(prog):
    """One cluster per rail at P12 and three at P4, then an activity step."""
    case = plant_model.load_case()
    plant = plant_model.Plant(case, plant_model.vf_reset(prog.hdr))
    cal = plant_model.calibration(plant)
    price = ref.price_table(cal["pcoef"], cal["vsq"])
    own = [12 if k % 4 == 0 else 4 for k in range(16)]
    ceilings = [4 * price[q][q] for q in own]
    weights = [255 if k % 4 == 0 else 64 for k in range(16)]
    # the table total at each cluster's own voltage is the fast limit
    fast = sum(ceilings)
    setup_tables(prog, {"ALLOC_CEIL_MW": ceilings, "ALLOC_WEIGHT": weights,
                        "LIM_ENABLE": 0x1, "LIM_FAST_MW": fast})
    prog.activity(-1, 500)
    prog.meta["fast_limit"] = fast

    def hook(p, epoch):
        if epoch == 12:
            p.at(epoch * EPOCH + 200)
            p.activity(-1, 1000)

    run_epochs(prog, 1, 22, hook)
    prog.meta["check"] = {"chain": True, "fast_bound": 12}


def prog_vrep_return(prog):
    """A raise acknowledged early in an epoch and a return the same epoch."""
    def late_regulator(p):
        p.write("DVFS_VREG_TIMEOUT", 4000)
        p.add("VFAULT 0 %d 600" % FAULT_LATE)

    setup_tables(prog, {"ALLOC_MANUAL": 1,
                        "ALLOC_MANUAL_TARGET": [2] * prog.na},
                 hold=late_regulator)

    def hook(p, epoch):
        base = epoch * EPOCH + HOOK_CYCLE
        if epoch == 4:
            # raise every domain, regulator 0 acknowledges in the next epoch
            p.at(base)
            for k in range(p.na):
                p.write("ALLOC_MANUAL_TARGET", 9, k)
            p.commit()
        if epoch == 5:
            # and back down before that epoch ends
            p.at(base)
            for k in range(p.na):
                p.write("ALLOC_MANUAL_TARGET", 2, k)
            p.commit()

    run_epochs(prog, 1, 10, hook)
    prog.meta["check"] = {"chain": True, "vchange": True, "one_change": True,
                          "early_raise": True}


def prog_closed_loop(prog):
    """Workload step from 50 to 100 percent with the loop closed."""
    case = plant_model.load_case()
    setup_tables(prog)
    prog.activity(-1, int(1000 * case["activity_before"]))
    step = case["step_epoch"]
    last = step + 45

    def hook(p, epoch):
        if epoch == step:
            p.at(epoch * EPOCH + 1)
            p.activity(-1, int(1000 * case["activity_after"]))

    run_epochs(prog, 1, last, hook)
    prog.meta["check"] = {"chain": True, "closed_loop": True}
    prog.meta["step_epoch"] = step


def prog_limit_step(prog):
    """The activity step, then the long limit stepped down and back up."""
    case = plant_model.load_case()
    step = case["limit_step"]
    setup_tables(prog)
    prog.activity(-1, int(1000 * case["activity_before"]))
    long_len = prog.hdr.reset("WIN_LONG_LEN")

    def hook(p, epoch):
        if epoch == case["step_epoch"]:
            p.at(epoch * EPOCH + 1)
            p.activity(-1, int(1000 * case["activity_after"]))
        # commit one long window ahead so the limit changes on the boundary
        for at, value in zip(step["epochs"], step["long_mw"]):
            if epoch == at - long_len + 2:
                p.at(epoch * EPOCH + HOOK_CYCLE)
                p.write("LIM_LONG_MW", value)
                p.commit()

    run_epochs(prog, 1, step["end"] - 1, hook)
    prog.meta["check"] = {"chain": True, "limit_step": True}
    prog.meta["step_epoch"] = case["step_epoch"]
    prog.meta["limit_epochs"] = step["epochs"]


def prog_floor_clamp_recovery(prog):
    """Every domain at its floor with the short limit exceeded, then the load falls."""
    floor_each = 120000 // prog.na
    setup_tables(prog, {"LIM_SHORT_MW": 80000})
    prog.activity(-1, 1000)

    def hook(p, epoch):
        p.at(epoch * EPOCH + HOOK_CYCLE)
        if epoch == 3:
            for k in range(p.na):
                p.write("ALLOC_FLOOR_MW", floor_each, k)
            p.commit()
        if epoch == 12:
            p.activity(-1, 100)

    run_epochs(prog, 1, 22, hook)
    prog.meta["check"] = {"chain": True, "floor_recovery": True}
    prog.meta["load_drop_epoch"] = 12


def rail_sibling_over(variant, info, n, price, eff_ceil):
    """Clusters pushed over their ceiling by a promotion that raised their rail.

    Each entry is (rail, cluster, rail index before, after). Only a cluster
    inside its ceiling at the rail voltage before promotion counts.
    """
    over = []
    if variant != "rail" or "lowered" not in info:
        return over
    before = info["lowered"]
    after = info["target"]
    for g in range(ref.NRAIL):
        members = [k for k in range(4 * g, 4 * g + 4) if n[k]]
        if not members:
            continue
        r_before = max(before[k] for k in members)
        r_after = max(after[k] for k in members)
        if r_after <= r_before:
            continue
        for k in members:
            if n[k] * price[after[k]][r_before] <= eff_ceil[k] < \
                    n[k] * price[after[k]][r_after]:
                over.append((g, k, r_before, r_after))
    return over


def sibling_settings(cal):
    """Ceilings and weights where a promotion can lift a sibling over its ceiling."""
    price = ref.price_table(cal["pcoef"], cal["vsq"])
    ceilings = [4 * price[8][8] + 1 if k % 4 == 1 else 0xFFFF for k in range(16)]
    return {"ceil_mw": ceilings, "weight": [128] * 16, "price": price}


def sibling_budget(pointer, cal, settings):
    """A budget at which the own-ceiling rule alone would lift a sibling."""
    present = [True] * ref.NCORE
    n = ref.domain_cores("rail", present)
    eff = settings["ceil_mw"]
    cfg = {"manual": False, "manual_target": [0] * 16, "weight": settings["weight"],
           "floor_mw": [0] * 16, "ceil_mw": settings["ceil_mw"],
           "pcoef": cal["pcoef"], "vsq": cal["vsq"]}
    for budget in range(60000, 200001, 250):
        alloc = ref.Allocator("rail", rail_ceiling=False)
        alloc.pointer = pointer
        info = alloc.run(budget, present, cfg)
        if rail_sibling_over("rail", info, n, settings["price"], eff):
            return budget
    return None


def prog_rail_sibling_ceiling(prog):
    """Budgets at which promotion raises a rail past a sibling's ceiling."""
    case = plant_model.load_case()
    plant = plant_model.Plant(case, plant_model.vf_reset(prog.hdr))
    cal = plant_model.calibration(plant)
    settings = sibling_settings(cal)
    first = 200000
    setup_tables(prog, {"ALLOC_CEIL_MW": settings["ceil_mw"],
                        "ALLOC_WEIGHT": settings["weight"],
                        "CAP_MIN_MW": first, "CAP_MAX_MW": first})
    prog.activity(-1, 700)
    budgets = {}

    def hook(p, epoch):
        # the budget written here is the grant of the next epoch's run
        pointer = epoch % p.na
        budget = sibling_budget(pointer, cal, settings)
        budgets[epoch + 1] = budget
        if budget is None:
            return
        p.at(epoch * EPOCH + HOOK_CYCLE)
        p.write("CAP_MIN_MW", budget)
        p.write("CAP_MAX_MW", budget)
        p.commit()

    run_epochs(prog, 1, 20, hook)
    print(f"ep_program: budgets by epoch {budgets}")
    prog.meta["check"] = {"chain": True, "sibling_ceiling": True}


def prog_random(prog, faults=False, last=20, hook_cycle=HOOK_CYCLE, quiet=()):
    """Random epoch-group settings, limits, gating and activity every epoch.

    With faults, regulators and PLLs also acknowledge late at random, so
    handshakes time out, retry and end in errors that are cleared later.
    The error clears are kept out of the quiet windows of epoch cycles, so
    a read placed there finds the bus free.
    """
    setup_tables(prog)
    rng = prog.rng
    per = ref.NCORE // prog.na

    def pick(kind):
        if kind == "mw":
            return rng.choice([0, rng.randrange(1 << 20), 0xFFFFF,
                               rng.randrange(30000, 250000)])
        if kind == "gain":
            return rng.choice([0, 0x100, rng.randrange(1 << 16), 0xFFFF])
        if kind == "pi":
            return rng.choice([0, 1, rng.randrange(1 << 16), 0x800, 0xFFFF])
        return 0

    def outside_quiet(cycle):
        for first, end in quiet:
            if first <= cycle < end:
                return end
        return cycle

    def hook(p, epoch):
        base = epoch * EPOCH
        p.at(base + hook_cycle)
        writes = 0
        if rng.random() < 0.6:
            p.write("LIM_FAST_MW", pick("mw"))
            writes += 1
        if rng.random() < 0.3:
            p.write("LIM_ENABLE", rng.randrange(1 << 23))
            writes += 1
        if rng.random() < 0.3:
            for _ in range(4):
                p.write("CAP_GAIN", pick("gain"), rng.randrange(ref.NLIMIT))
        if rng.random() < 0.3:
            p.write("CAP_KP", pick("pi"))
            p.write("CAP_KI", pick("pi"))
        if rng.random() < 0.2:
            p.write("CAP_MIN_MW", pick("mw"))
            p.write("CAP_MAX_MW", pick("mw"))
        if rng.random() < 0.3:
            for _ in range(rng.randrange(1, 9)):
                k = rng.randrange(p.na)
                p.write("ALLOC_WEIGHT", rng.choice([0, 255, rng.randrange(256)]), k)
                p.write("ALLOC_FLOOR_MW", rng.choice([0, rng.randrange(1 << 16)]) //
                        rng.choice([1, 8, 64]), k)
                p.write("ALLOC_CEIL_MW", rng.choice([0xFFFF, rng.randrange(1 << 16)]), k)
        if rng.random() < 0.15:
            for q in rng.sample(range(16), 3):
                p.write("ALLOC_PCOEF", rng.randrange(1 << 16), q)
                p.write("ALLOC_VSQ", rng.randrange(1 << 16), q)
        if rng.random() < 0.15:
            p.write("ALLOC_MANUAL", rng.randrange(2))
            for k in rng.sample(range(p.na), 4):
                p.write("ALLOC_MANUAL_TARGET", rng.randrange(16), k)
        if rng.random() < 0.2:
            p.write("EST_DYN_SCALE", rng.choice([256, rng.randrange(1 << 16), 0xFFFF]))
            p.write("EST_LEAK_SCALE", rng.choice([4096, rng.randrange(1 << 16), 0xFFFF]))
        if rng.random() < 0.2:
            for _ in range(6):
                p.write("EST_WEIGHT", rng.randrange(1 << 12), rng.randrange(128))
                p.write("EST_LEAK", rng.randrange(1 << 16), rng.randrange(128))
        p.commit()

        # direct limits of the current and thermal headrooms
        if rng.random() < 0.3:
            p.write("CT_CUR_LIMIT", rng.randrange(1 << 12), rng.randrange(4))
            p.write("CT_THERM_LIMIT", rng.randrange(1 << 10), rng.randrange(16))

        # gating, activity and beat errors at random cycles
        for _ in range(rng.randrange(0, 3)):
            p.at(base + rng.randrange(EPOCH))
            p.add(f"GATE {rng.randrange(ref.NCORE)} {int(rng.random() < 0.6)}")
        for _ in range(4):
            p.at(base + rng.randrange(EPOCH))
            p.activity(rng.randrange(ref.NCORE), rng.randrange(0, 1001))
        if rng.random() < 0.3:
            p.at(base + rng.randrange(280, 1000))
            p.add(f"SKIP {rng.randrange(ref.NCORE)} {rng.randrange(4)}")

        # late acknowledges around the 2000-cycle timeout, errors cleared later
        if faults:
            p.at(base + rng.randrange(EPOCH))
            kind = rng.choice([0, FAULT_LATE, FAULT_LATE])
            extra = rng.choice([100, 1500, 1990, 2500, 5000])
            if rng.random() < 0.5:
                p.add(f"VFAULT {rng.randrange(p.nv)} {kind} {extra}")
            else:
                p.add(f"PFAULT {rng.randrange(p.na)} {kind} {extra}")
            if rng.random() < 0.4:
                p.at(base + outside_quiet(rng.randrange(EPOCH)))
                p.write("DVFS_VREG_ERR_LO", 0xFFFFFFFF)
                p.write("DVFS_PLL_ERR_LO", 0xFFFFFFFF)
                if p.na > 32:
                    p.write("DVFS_VREG_ERR_HI", 0xFFFFFFFF)
                    p.write("DVFS_PLL_ERR_HI", 0xFFFFFFFF)

    run_epochs(prog, 1, last, hook)
    prog.meta["check"] = {"chain": True}


def prog_irq_flags(prog):
    """The random program with faults, the run interrupt bits cleared and read every epoch.

    Even epochs enable only the capping bits and odd epochs only the floor
    limit, so each rise of o_irq belongs to one source. The lower clamp is
    moved every epoch so that both saturation flags occur. Two epochs in
    four read IRQ_STATUS in epoch cycles 326 and 646, the first cycles
    that return the bits set, and the other two one cycle earlier. The
    random settings are written from epoch cycle 330 and no error clear
    starts near those reads, so the bus is free for them.
    """
    last = 32
    prog_random(prog, faults=True, last=last, hook_cycle=IRQ_HOOK_CYCLE, quiet=IRQ_QUIET)
    rng = random.Random(prog.meta["seed"] * 7919 + 13)
    status = prog.hdr.addr("IRQ_STATUS")
    first_reads = {}
    for epoch in range(1, last + 1):
        base = epoch * EPOCH
        prog.at(base + IRQ_CLEAR_CYCLE)
        prog.write("IRQ_STATUS", IRQ_RUN_BITS)
        prog.write("IRQ_ENABLE", IRQ_CAP_BITS if epoch % 2 == 0 else IRQ_FLOOR_BIT)
        if epoch < last:
            prog.write("CAP_MIN_MW", rng.choice([0, 0xFFFFF, rng.randrange(1 << 20)]))

        # read in the first cycle that returns the run bits set, or in the cycle before
        early = (epoch // 2) % 2
        cycles = [IRQ_CAP_FIRST_READ - early, IRQ_FLOOR_FIRST_READ - early]
        for cycle in cycles:
            prog.at(base + cycle - 2)
            prog.add(f"READ_AT {status:03x} {base + cycle}")
        first_reads[epoch] = cycles
        prog.at(base + IRQ_READ_CYCLE)
        prog.add("STATUS", 15)
    prog.meta["irq_first_reads"] = first_reads
    prog.meta["check"] = {"chain": True, "irq_flags": True}


def prog_gate_in_run(prog):
    """Gating changes in the cycles around the grant and inside every allocator run.

    Each epoch toggles a whole domain and a single core at three cycles. The
    bench drives a GATE line of cycle c in cycle c + 1, so the first change,
    in cycle 324 or 325 in turn, is seen by the design in the grant cycle
    (325) or in the cycle after it. The other two fall inside the run, so a
    run that took its core counts in any cycle but its first gives other
    targets.
    """
    setup_tables(prog, {"LIM_FAST_MW": 150000})
    rng = prog.rng
    per = ref.NCORE // prog.na
    gated = [False] * ref.NCORE
    prog.activity(-1, 700)

    def toggle(p, cores):
        for core in cores:
            gated[core] = not gated[core]
            # keep most cores present so the budget stays binding
            if sum(gated) > ref.NCORE // 3 and gated[core]:
                gated[core] = False
                continue
            p.add(f"GATE {core} {int(gated[core])}")

    def hook(p, epoch):
        base = epoch * EPOCH
        for cycle in (324 + epoch % 2, rng.randrange(330, 420),
                      rng.randrange(420, 645)):
            p.at(base + cycle)
            domain = rng.randrange(p.na)
            toggle(p, range(per * domain, per * domain + per))
            toggle(p, [rng.randrange(ref.NCORE)])
        p.at(base + 900)
        p.activity(rng.randrange(ref.NCORE), rng.randrange(200, 1001))

    run_epochs(prog, 1, 24, hook)
    prog.meta["check"] = {"chain": True, "gate_in_run": True}


def falling_vf_table(hdr):
    """The reset VF table with the frequency code falling at P6 and P11 and the voltage code at P9.

    Entry 0 keeps the voltage that every regulator holds at reset release,
    and every voltage code stays unique, so an acknowledged code names one
    index.
    """
    table = plant_model.vf_reset(hdr)
    for low, high in ((5, 6), (10, 11)):
        table[low], table[high] = (table[low][0], table[high][1]), (table[high][0], table[low][1])
    table[8], table[9] = (table[9][0], table[8][1]), (table[8][0], table[9][1])
    return table


def prog_vf_falling(prog):
    """Manual targets moved every epoch across a VF table whose codes fall.

    In the rail build the PLLs of one regulator are sent to P-states on
    both sides of a falling entry, so a PLL whose frequency the monotonic
    reading of the table would allow waits under the ceiling of the
    regulator's low bound.
    """
    table = falling_vf_table(prog.hdr)
    prog.meta["vf_table"] = table
    rng = prog.rng
    choices = [0, 4, 5, 6, 7, 8, 9, 10, 11, 12]

    def write_table(p):
        for q, (vcode, fcode) in enumerate(table):
            p.write("DVFS_VF", (vcode << 8) | fcode, q)

    setup_tables(prog, {"ALLOC_MANUAL": 1,
                        "ALLOC_MANUAL_TARGET": [rng.choice(choices) for _ in range(prog.na)]},
                 hold=write_table)

    def hook(p, epoch):
        p.at(epoch * EPOCH + HOOK_CYCLE)
        for k in range(p.na):
            p.write("ALLOC_MANUAL_TARGET", rng.choice(choices), k)
        p.commit()

    run_epochs(prog, 1, 18, hook)
    prog.meta["check"] = {"chain": True, "vf_falling": True}


PROGRAMS = {
    "ep_random_a": prog_random,
    "ep_random_b": lambda prog: prog_random(prog, faults=True),
    "ep_estimator": prog_estimator,
    "ep_tlm_gating": prog_tlm_gating,
    "ep_avg_window": prog_avg_window,
    "ep_cap": prog_cap,
    "ep_alloc": prog_alloc,
    "ep_rail_mixed": prog_rail_mixed,
    "ep_vrep_return": prog_vrep_return,
    "ep_closed_loop": prog_closed_loop,
    "ep_limit_step": prog_limit_step,
    "ep_floor_clamp_recovery": prog_floor_clamp_recovery,
    "ep_rail_sibling_ceiling": prog_rail_sibling_ceiling,
    "ep_irq_flags": prog_irq_flags,
    "ep_gate_in_run": prog_gate_in_run,
    "ep_vf_falling": prog_vf_falling,
}


def program_args(name, description, epochs=None):
    """Parse a pre script's arguments, or give None when the model fails its self-tests."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--variant", required=True, choices=["rail", "ivr"])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--case-dir", required=True)
    parser.add_argument("--test", required=True)
    if epochs is not None:
        parser.add_argument("--epochs", type=int, default=epochs)
    args = parser.parse_args()

    # refuse to write expectations from a model that fails its own checks
    print(f"{name}: running the model self-tests", flush=True)
    code = subprocess.call([sys.executable, str(HERE / "test_lat_ref.py")])
    if code != 0:
        print(f"{name}: model self-tests failed")
        return None
    return args


def run_programs(name, description, programs):
    """Write the program of the test named on the command line, from one table of programs."""
    args = program_args(name, description)
    if args is None:
        return 1

    if args.test not in programs:
        print(f"{name}: no program for test {args.test}")
        return 1
    prog = Program(args.variant, args.seed)
    prog.meta["test"] = args.test
    programs[args.test](prog)
    prog.end()
    prog.save(args.case_dir)
    return 0


def main():
    return run_programs("ep_program", __doc__, PROGRAMS)

if __name__ == "__main__":
    sys.exit(main())
