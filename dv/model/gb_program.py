#!/usr/bin/env python3
"""Stimulus programs of the guardband epoch-loop tests (pre script)."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import dvfs_program  # noqa: E402
import ep_program  # noqa: E402
import lat_ref as ref  # noqa: E402
import plant as plant_model  # noqa: E402

EPOCH = ref.EPOCH_CYCLES
HOOK_CYCLE = ep_program.HOOK_CYCLE

# The levels decided at a boundary are read back early in the epoch
LEVEL_READ_CYCLE = 12

# GB_STEP 5 never makes two (index, level) pairs of the reset table share a code,
# because its rows are 8 codes apart and 5 * (L - L') is never a multiple of 8
STEP = 5
DETECTOR_GAIN_MILLI = 250

# A request gap long enough that a retry after a Rise timeout rises after epoch cycle 646
FAULT_GAP = 500


def gb_tables(prog, table, step):
    """GB_EST_SCALE and ALLOC_VSQ_GB calibrated for the codes that the table and step request."""
    case = plant_model.load_case()
    plant = plant_model.Plant(case, table)
    cal = plant_model.gb_calibration(plant, step)
    prog.meta["gb_calibration"] = cal
    scale = [cal["scale"][level][q] for level in range(1, ref.GB_LEVELS)
             for q in range(ref.NPSTATE)]
    vsq = [cal["vsq"][level][q] for level in range(1, ref.GB_LEVELS)
           for q in range(ref.NPSTATE)]
    return {"GB_EST_SCALE": scale, "ALLOC_VSQ_GB": vsq}


def gb_setup(prog, step=STEP, table=None, extra=None, settings=None, gain=0):
    """Calibrated tables, the guardband tables and settings, GB_STEP, then the sequencer on.

    GB_STEP and a new VF table are written while the sequencer is still
    disabled, after its start-up gap, as their write rule requires. Only
    the DVFS_ERR interrupt is enabled, as the sequencer checks of o_irq
    need.
    """
    table = table or plant_model.vf_reset(prog.hdr)
    prog.at(4)
    prog.write("IRQ_ENABLE", dvfs_program.IRQ_DVFS_ERR)
    merged = dict(extra or {})
    merged.update(gb_tables(prog, table, step))

    def hold(p):
        for q, (vcode, fcode) in enumerate(table):
            if (vcode, fcode) != plant_model.vf_reset(p.hdr)[q]:
                p.write("DVFS_VF", (vcode << 8) | fcode, q)
        p.write("GB_STEP", step)
        for name, value in (settings or {}).items():
            p.write(name, value)
        if gain:
            p.add(f"VGAIN {gain}")

    ep_program.setup_tables(prog, merged, hold=hold)
    prog.meta["gb"] = {"step": step, "table": table, "gain": gain}


def read_levels(prog, epoch):
    """Read the decided and acknowledged levels after the boundary of an epoch."""
    prog.at(epoch * EPOCH + LEVEL_READ_CYCLE)
    prog.add("LOG GB_LEVELS 0", 3)
    for word in range(1 if prog.nv == ref.NRAIL else 4):
        prog.add(f"LOG GB_VLEVELS {word}", 3)


def run_gb_epochs(prog, first, last, per_epoch=None):
    """Results and levels of every epoch, and a hook from the first hook epoch on."""
    for epoch in range(first, last + 1):
        read_levels(prog, epoch)
    ep_program.run_epochs(prog, first, last, per_epoch)


def fixed_levels(prog, plan):
    """Pin every cluster with GB_CTRL 0 and GB_MAX written before the boundaries of plan."""
    def write(p, epoch):
        if epoch + 1 in plan:
            p.at(epoch * EPOCH + 900)
            p.write("GB_MAX", plan[epoch + 1])
    return write


def manual_targets(targets):
    """Settings of the setup commit that fix the allocator targets, because the epoch group
    refuses shadow writes until that commit has landed."""
    return {"ALLOC_MANUAL": 1, "ALLOC_MANUAL_TARGET": list(targets)}


# Test programs


def prog_closed_loop(prog):
    """The activity step of ep_closed_loop with the adaptation on and droops on some clusters.

    The clusters of the first rail (or the first four clusters) droop three
    times an epoch throughout, so they raise to GB_MAX and stay, and those
    of the second droop in bursts, so they rise and fall between the
    bursts. The other clusters stay at level 0.
    """
    case = plant_model.load_case()
    gb_setup(prog, settings={"GB_PERIOD": 2, "GB_HIGH": 2, "GB_LOW": 0, "GB_CALM": 1,
                             "GB_MIN": 0, "GB_MAX": 3, "GB_CTRL": 1},
             gain=DETECTOR_GAIN_MILLI)
    prog.activity(-1, int(1000 * case["activity_before"]))
    step = case["step_epoch"]
    last = step + 45
    busy = 0x000F
    bursty = 0x00F0

    def hook(p, epoch):
        base = epoch * EPOCH
        if epoch == step:
            p.at(base + 1)
            p.activity(-1, int(1000 * case["activity_after"]))
        mask = busy | (bursty if (epoch // 6) % 2 == 0 else 0)
        for offset in (100, 400, 800):
            p.at(base + offset)
            p.add(f"DROOP {mask:04x} 24 6")

    run_gb_epochs(prog, 1, last, hook)
    prog.meta["check"] = {"chain": True, "closed_loop": True, "gb": True,
                          "distinct_levels": True}
    prog.meta["step_epoch"] = step


def prog_estimator(prog):
    """Levels moved at every boundary by GB_MAX, with the targets and activity moving too."""
    rng = prog.rng
    plan = {e: rng.choice([0, 1, 2, 3]) for e in range(2, 24)}
    for epoch in range(3, 24, 4):
        # a level change with no P-state change, so the report differs in its level only
        plan[epoch] = (plan[epoch - 1] + 1) % 4
    gb_setup(prog, settings={"GB_CTRL": 0, "GB_MAX": 1})
    limits = [200000, 120000, 230000, 90000, 170000, 260000, 60000, 150000]
    write_level = fixed_levels(prog, plan)

    def hook(p, epoch):
        write_level(p, epoch)
        p.at(epoch * EPOCH + HOOK_CYCLE)
        if epoch % 4 != 2:
            p.write("LIM_FAST_MW", limits[epoch % len(limits)])
            p.commit()
        for core in rng.sample(range(ref.NCORE), 8):
            p.at(epoch * EPOCH + rng.randrange(300, 900))
            p.activity(core, rng.randrange(200, 1001))

    run_gb_epochs(prog, 1, 24, hook)
    prog.meta["check"] = {"chain": True, "gb": True, "fixed": True, "level_vchange": True}


def prog_dvfs_faults(prog):
    """Regulator timeouts, a second timeout, an error clear and a retry around level changes.

    GB_MAX moves the level targets at every boundary from 3 on. Regulator 0
    answers its move of epoch 5 past the timeout and is repaired during the
    first attempt, so the retry rises after the level target of epoch 6 is
    loaded and must keep the old code. Its move of epoch 9 is never
    answered, so the retry times out as well and the domain is in error
    while the targets of epoch 10 load. After the repair and the clear in
    epoch 11 the recovery carries the level of the failed move, and the
    next move the level then in force. Epochs 13 and 16 repeat both cases,
    the second on the last regulator.
    """
    levels = [1, 2, 3, 1, 2, 0, 3, 0, 1, 2, 3, 1, 0, 2, 3, 1, 2, 0, 1]
    plan = {3 + number: level for number, level in enumerate(levels)}
    prog.at(10)
    prog.write("DVFS_VREG_TIMEOUT", dvfs_program.VREG_TIMEOUT)
    prog.write("DVFS_PLL_TIMEOUT", dvfs_program.PLL_TIMEOUT)
    prog.write("DVFS_REQ_GAP", FAULT_GAP)
    gb_setup(prog, extra={"LIM_FAST_MW": 0xFFFFF}, settings={"GB_CTRL": 0, "GB_MAX": 0})
    rng = prog.rng
    write_level = fixed_levels(prog, plan)
    late = dvfs_program.VREG_TIMEOUT + 40
    last = prog.nv - 1

    def hook(p, epoch):
        base = epoch * EPOCH
        write_level(p, epoch)
        p.at(base + HOOK_CYCLE)
        budget = rng.randrange(dvfs_program.PIN_LOW_MW, dvfs_program.PIN_HIGH_MW)
        p.write("CAP_MIN_MW", budget)
        p.write("CAP_MAX_MW", budget)
        p.commit()
        if epoch % 2 == 0:
            p.add("ERRS")
        p.at(base + 420)
        if epoch in (5, 13):
            p.add(f"VFAULT 0 {dvfs_program.FAULT_LATE} {late}")
        if epoch in (9, 16):
            p.add(f"VFAULT {0 if epoch == 9 else last} {dvfs_program.FAULT_MISSING} 0")
        if epoch in (11, 19):
            p.add("REPAIR")
            dvfs_program.clear_errors(p)
            p.add("ERRS")
        if epoch in (6, 14):
            # the first attempt keeps its late acknowledge, the retry is answered in time
            p.at(base + 100)
            p.add(f"VFAULT 0 {dvfs_program.FAULT_NONE} 0")

    run_gb_epochs(prog, 1, 22, hook)
    prog.meta["check"] = {"chain": True, "gb": True, "fixed": True, "dvfs": True,
                          "need_retry": True, "need_fresh": True}


def prog_detector_traffic(prog):
    """DVFS traffic with the detector margin on and no droop, at levels 1 to 3."""
    rng = prog.rng
    plan = {e: 1 + (e // 3) % 3 for e in range(2, 40)}
    gb_setup(prog, extra={"LIM_FAST_MW": 0xFFFFF}, settings={"GB_CTRL": 0, "GB_MAX": 1},
             gain=DETECTOR_GAIN_MILLI)
    write_level = fixed_levels(prog, plan)

    def hook(p, epoch):
        base = epoch * EPOCH
        write_level(p, epoch)
        p.at(base + HOOK_CYCLE)
        # swing the pinned budget so that every domain moves down as often as up
        budget = dvfs_program.PIN_LOW_MW if epoch % 2 else dvfs_program.PIN_HIGH_MW
        budget = min(max(budget + rng.randrange(-20000, 20000), 0), 0xFFFFF)
        p.write("CAP_MIN_MW", budget)
        p.write("CAP_MAX_MW", budget)
        p.commit()
        p.at(base + rng.randrange(EPOCH))
        p.activity(-1, rng.randrange(200, 1001))

    run_gb_epochs(prog, 1, 40, hook)
    prog.at(40 * EPOCH + 1000)
    prog.add("LOG IRQ_STATUS 0", 3)
    prog.add("LOG DRP_EVENT_COUNT 0", 3)
    prog.meta["check"] = {"chain": True, "gb": True, "fixed": True, "dvfs": True,
                          "no_crossing": True}


def prog_level_only(prog):
    """Level-only raises and lowerings at fixed manual targets."""
    rng = prog.rng
    plan = {3: 2, 5: 3, 7: 1, 9: 0, 11: 3, 13: 2, 15: 0, 17: 1}
    targets = [rng.randrange(2, 14) for _ in range(prog.na)]
    gb_setup(prog, extra=manual_targets(targets), settings={"GB_CTRL": 0, "GB_MAX": 0})
    write_level = fixed_levels(prog, plan)

    def hook(p, epoch):
        write_level(p, epoch)
        p.at(epoch * EPOCH + rng.randrange(300, 900))
        p.activity(-1, rng.randrange(300, 1001))

    run_gb_epochs(prog, 1, 19, hook)
    prog.meta["check"] = {"chain": True, "gb": True, "fixed": True, "dvfs": True,
                          "level_only": True}


def prog_fixed(prog):
    """A fixed guardband, GB_CTRL 0 and GB_MAX 3, under the automatic loop."""
    rng = prog.rng
    gb_setup(prog, settings={"GB_CTRL": 0, "GB_MAX": 3})
    limits = [200000, 120000, 230000, 90000, 170000, 260000]

    def hook(p, epoch):
        p.at(epoch * EPOCH + HOOK_CYCLE)
        p.write("LIM_FAST_MW", limits[epoch % len(limits)])
        p.commit()
        p.at(epoch * EPOCH + rng.randrange(300, 900))
        p.activity(-1, rng.randrange(200, 1001))

    run_gb_epochs(prog, 1, 16, hook)
    prog.meta["check"] = {"chain": True, "gb": True, "fixed": True, "dvfs": True}


def prog_step_saturation(prog):
    """GB_STEP 31 with P15 at code 250, so every level above 0 saturates at 255 there."""
    table = plant_model.vf_reset(prog.hdr)
    table[14] = (220, table[14][1])
    table[15] = (250, table[15][1])
    plan = {3: 1, 6: 2, 9: 3, 12: 0, 14: 3}
    targets = [15 if k % 2 == 0 else 14 for k in range(prog.na)]
    gb_setup(prog, step=31, table=table, extra=manual_targets(targets),
             settings={"GB_CTRL": 0, "GB_MAX": 1})
    write_level = fixed_levels(prog, plan)
    rng = prog.rng

    def hook(p, epoch):
        write_level(p, epoch)
        if epoch == 10:
            # a move between the two saturated P-states
            p.at(epoch * EPOCH + HOOK_CYCLE)
            for k in range(p.na):
                p.write("ALLOC_MANUAL_TARGET", 14 if k % 2 == 0 else 15, k)
            p.commit()
        p.at(epoch * EPOCH + rng.randrange(300, 900))
        p.activity(-1, rng.randrange(300, 1001))

    run_gb_epochs(prog, 1, 16, hook)
    prog.meta["check"] = {"chain": True, "gb": True, "fixed": True, "dvfs": True,
                          "saturation": True}


PROGRAMS = {
    "gb_closed_loop": prog_closed_loop,
    "gb_estimator": prog_estimator,
    "gb_dvfs_faults": prog_dvfs_faults,
    "gb_detector_traffic": prog_detector_traffic,
    "gb_level_only": prog_level_only,
    "gb_fixed": prog_fixed,
    "gb_step_saturation": prog_step_saturation,
}


def main():
    return ep_program.run_programs("gb_program", __doc__, PROGRAMS)

if __name__ == "__main__":
    sys.exit(main())
