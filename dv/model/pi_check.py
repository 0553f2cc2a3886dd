#!/usr/bin/env python3
"""Closed-loop stability and step response of the shipped PI gains."""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parent))

import lat_ref as ref  # noqa: E402
import plant as plant_model  # noqa: E402
import regs_header  # noqa: E402

SETTLE_BAND = 0.02
SETTLE_EPOCHS = 40
FAST_OVERSHOOT = 0.05


def shipped_settings(hdr):
    """Reset values of the gains, limits and shifts from the register header."""
    return {
        "kp": hdr.reset("CAP_KP"),
        "ki": hdr.reset("CAP_KI"),
        "limit_mw": [hdr.reset("LIM_FAST_MW"), hdr.reset("LIM_SHORT_MW"),
                     hdr.reset("LIM_LONG_MW")],
        "short_shift": hdr.reset("AVG_SHORT_SHIFT"),
        "long_shift": hdr.reset("AVG_LONG_SHIFT"),
    }


# Linear analysis


def loop_polynomials(kp, ki, shift, rho, switch_frac):
    """Characteristic polynomial of the loop in z, highest power first.

    The grant computed from epoch j is applied at switch_frac of epoch
    j+1, so p(m) = rho * ((1 - s) G(m-1) + s G(m-2)). The window is
    y(j) = y(j-1) + (p(j) - y(j-1)) / 2^shift and the controller is
    G(j) = I(j-1) + kp e(j), I(j) = I(j-1) + ki e(j), e = limit - y.
    """
    poly = np.polynomial.polynomial
    alpha = 2.0 ** -shift
    den = poly.polymul([1.0, -1.0], [1.0, -(1.0 - alpha)])
    plant_num = [0.0, rho * (1.0 - switch_frac), rho * switch_frac]
    ctrl_num = [kp, ki - kp]
    num = alpha * poly.polymul(plant_num, ctrl_num)
    char = poly.polyadd(den, num)
    open_num = np.zeros(len(char))
    open_num[:len(num)] = num
    open_den = np.zeros(len(char))
    open_den[:len(den)] = den
    return open_num, open_den, char


def linear_report(kp, ki, shift, rho, switch_frac):
    """Poles and the response to a unit step of the limit."""
    num, _, char = loop_polynomials(kp, ki, shift, rho, switch_frac)
    poles = np.roots(char)
    # both lists are in powers of 1/z, the same as descending powers of z
    closed = signal.dlti(np.trim_zeros(num, "f"), char[:len(char)], dt=1)
    _, (resp,) = signal.dstep(closed, n=200)
    resp = resp.ravel()
    return poles, resp


def settling_epoch(values, target, band, start=0):
    """First index from start after which values stay inside the band."""
    inside = np.abs(np.asarray(values, dtype=float) - target) <= band * target
    last_out = None
    for i in range(start, len(values)):
        if not inside[i]:
            last_out = i
    if last_out is None:
        return 0
    if last_out == len(values) - 1:
        return None
    return last_out + 1 - start


# Nonlinear simulation with quantization


def activity_step(case):
    """Activity of every epoch and the long limit in force, for the activity step."""
    def schedule(epoch, settings):
        level = (case["activity_before"] if epoch < case["step_epoch"]
                 else case["activity_after"])
        return level, settings["limit_mw"][2]
    return schedule, case["epochs"]


def limit_step(case):
    """The activity step, then the long limit stepped down and back up."""
    step = case["limit_step"]
    activity, _ = activity_step(case)

    def schedule(epoch, settings):
        level, long_mw = activity(epoch, settings)
        for at, value in zip(step["epochs"], step["long_mw"]):
            if epoch >= at:
                long_mw = value
        return level, long_mw
    return schedule, step["end"]


def simulate(variant, plant, settings, kp, ki, scenario=None):
    """Run the loop epoch by epoch and return the per-epoch records.

    The controller chain is the bit-exact model. The plant is floating
    point and the estimator is taken as exact, so the measured power of an
    epoch is its plant power rounded to a milliwatt. The long limit of an
    epoch is the one its capping run uses.
    """
    case = plant.case
    schedule, epochs = scenario or activity_step(case)
    _, _, na = ref.build_sizes(variant)
    present = [True] * ref.NCORE
    cal = plant_model.calibration(plant)
    alloc_cfg = {"manual": False, "manual_target": [0] * na,
                 "weight": [128] * na, "floor_mw": [0] * na,
                 "ceil_mw": [0xFFFF] * na, "pcoef": cal["pcoef"],
                 "vsq": cal["vsq"]}
    cap_cfg = {"limit_mw": settings["limit_mw"], "limit_en": 0x7,
               "gain": [0x100] * ref.NLIMIT, "kp": kp, "ki": ki,
               "min_mw": 0, "max_mw": ref.MW_MAX}
    ct_cfg = {"cur_limit": [0xFFF] * 4, "therm_limit": [0x3FF] * 16}
    avg = ref.Averager()
    cap = ref.CapCtrl()
    alloc = ref.Allocator(variant)
    running = [0] * na
    records = []
    for epoch in range(epochs):
        level, long_mw = schedule(epoch, settings)
        activity = [level] * na
        cap_cfg["limit_mw"] = settings["limit_mw"][:2] + [long_mw]
        pending = None
        if epoch > 0:
            measured = int(round(records[-1]["power_mw"]))
            window = avg.update(min(measured, ref.MW_MAX),
                                settings["short_shift"], settings["long_shift"])
            out = cap.update(window, [0] * 4, [0] * 16, alloc.floor_sum,
                             cap_cfg, ct_cfg)
            pending = alloc.run(out["grant_mw"], present, alloc_cfg)["target"]
        if pending is None:
            power = plant.power(variant, running, present, activity)
        else:
            power = plant.epoch_power(variant, running, pending, present,
                                      activity)
            running = list(pending)
        records.append({"epoch": epoch, "power_mw": power,
                        "long_mw": avg.outputs()["long_mw"],
                        "long_limit_mw": long_mw, "bind": cap.bind,
                        "grant_mw": cap.grant, "target": list(running)})
    return records


def step_figures(records, settings, step_epoch):
    """Long-window settling and fast-window overshoot after the step."""
    long_limit = settings["limit_mw"][2]
    fast_limit = settings["limit_mw"][0]
    # window values of epoch n are reported in epoch n+1
    power = [r["power_mw"] for r in records]
    long_avg = [r["long_mw"] for r in records][1:]
    settle = settling_epoch(long_avg, long_limit, SETTLE_BAND, step_epoch)
    peak = max(power[step_epoch:])
    overshoot = peak / fast_limit - 1.0
    return settle, overshoot, peak


def limit_step_figures(records, case):
    """Settling and overshoot of the long window after each limit step.

    The long average that a capping run uses is the one recorded in its
    epoch, so settling counts capping runs from the first that uses the
    new limit. Overshoot is the excursion past the new limit as a fraction
    of the step.
    """
    step = case["limit_step"]
    long_avg = [r["long_mw"] for r in records]
    figures = []
    for number, at in enumerate(step["epochs"]):
        end = step["epochs"][number + 1] if number + 1 < len(step["epochs"]) \
            else len(records)
        before = records[at - 1]["long_limit_mw"]
        after = records[at]["long_limit_mw"]
        window = long_avg[at:end]
        settle = settling_epoch(window, after, SETTLE_BAND)
        # band of the linear figures, 2% of the step rather than of the limit
        band = SETTLE_BAND * abs(after - before) / after
        settle_step = settling_epoch(window, after, band)
        if after < before:
            excursion = after - min(window)
        else:
            excursion = max(window) - after
        binding = sum(1 for r in records[at:end] if r["bind"] == 2)
        figures.append({"epoch": at, "from_mw": before, "to_mw": after,
                        "settle": settle, "settle_step": settle_step,
                        "overshoot": max(excursion, 0) / abs(after - before),
                        "long_binding": binding, "runs": end - at})
    return figures


def limit_step_text(figure):
    settle = "never" if figure["settle"] is None else f"{figure['settle']} epochs"
    step = "never" if figure["settle_step"] is None else f"{figure['settle_step']}"
    return (f"long limit {figure['from_mw']} to {figure['to_mw']} mW at epoch "
            f"{figure['epoch']}: within {100 * SETTLE_BAND:.0f}% of the limit in "
            f"{settle} ({step} within {100 * SETTLE_BAND:.0f}% of the step), overshoot "
            f"{100 * figure['overshoot']:.1f}% of the step, long limit binding in "
            f"{figure['long_binding']} of {figure['runs']} runs")


def limit_steps_settle(figures):
    return all(f["settle"] is not None and f["settle"] <= SETTLE_EPOCHS
               for f in figures)


def meets(settle, overshoot):
    return settle is not None and settle <= SETTLE_EPOCHS and \
        overshoot <= FAST_OVERSHOOT


def check_gains(variant, plant, settings, kp, ki, verbose):
    kpf = kp / 4096.0
    kif = ki / 4096.0
    # a mid-size raise of four P-states sets the linear dead time
    switch_frac = plant.switch_cycle("ivr", [4], [8], [True] * 4) / \
        ref.EPOCH_CYCLES
    stable = True
    for name, shift in (("fast", 0), ("short", settings["short_shift"]),
                        ("long", settings["long_shift"])):
        for rho in (plant.case["rho_low"], 1.0):
            poles, resp = linear_report(kpf, kif, shift, rho, switch_frac)
            radius = float(np.max(np.abs(poles)))
            ok = radius < 1.0
            stable &= ok
            if verbose:
                text = ", ".join(f"{p.real:+.3f}{p.imag:+.3f}j" for p in poles)
                lin_settle = settling_epoch(resp, 1.0, SETTLE_BAND)
                print(f"  {variant} {name:5s} window (shift {shift}) plant gain "
                      f"{rho:.2f}: poles {text}, radius {radius:.3f} "
                      f"{'stable' if ok else 'UNSTABLE'}, a unit step of the "
                      f"limit settles in {lin_settle} epochs with "
                      f"{100 * (resp.max() - 1):.1f}% overshoot", flush=True)
    records = simulate(variant, plant, settings, kp, ki)
    settle, overshoot, peak = step_figures(records, settings,
                                           plant.case["step_epoch"])
    return stable, settle, overshoot, peak, records


def linear_settle(kp, ki, shift, rho, switch_frac):
    poles, resp = linear_report(kp / 4096.0, ki / 4096.0, shift, rho, switch_frac)
    if np.max(np.abs(poles)) >= 1.0:
        return None
    return settling_epoch(resp, 1.0, SETTLE_BAND)


def search_gains(variants, plant, settings, missed):
    """List gains that meet the targets, and those that also settle a limit step."""
    print("pi_check: searching Q4.12 gains (Kp 0x200 to 0x2000, Ki 0x100 to "
          "0x1000) that meet both targets in every build", flush=True)
    switch_frac = plant.switch_cycle("ivr", [4], [8], [True] * 4) / ref.EPOCH_CYCLES
    good = []
    for kp_try in range(0x200, 0x2001, 0x200):
        for ki_try in range(0x100, 0x1001, 0x100):
            settle_lin = 0
            for shift in (0, settings["short_shift"], settings["long_shift"]):
                for rho in (plant.case["rho_low"], 1.0):
                    value = linear_settle(kp_try, ki_try, shift, rho, switch_frac)
                    settle_lin = None if value is None or settle_lin is None \
                        else max(settle_lin, value)
            if settle_lin is None or settle_lin > SETTLE_EPOCHS:
                continue
            worst = 0
            worst_limit = 0
            for variant in variants:
                records = simulate(variant, plant, settings, kp_try, ki_try)
                settle, overshoot, _ = step_figures(records, settings,
                                                    plant.case["step_epoch"])
                if not meets(settle, overshoot):
                    worst = None
                    break
                worst = max(worst, settle)
                figures = limit_step_figures(
                    simulate(variant, plant, settings, kp_try, ki_try,
                             limit_step(plant.case)), plant.case)
                if not limit_steps_settle(figures):
                    worst = None
                    break
                worst_limit = max([worst_limit] + [f["settle"] for f in figures])
            if worst is not None:
                good.append((max(worst, settle_lin, worst_limit), kp_try, ki_try,
                             worst, settle_lin, worst_limit))
    good.sort()
    for _, kp_try, ki_try, worst, settle_lin, worst_limit in good[:6]:
        print(f"  Kp 0x{kp_try:04x} Ki 0x{ki_try:04x}: activity step settles in "
              f"{worst} epochs, the quantized limit steps in {worst_limit}, a unit "
              f"step of the limit in {settle_lin}")
    if not good:
        print("  no gain pair on the grid also settles a step of the limit inside "
              f"{SETTLE_EPOCHS} epochs")
    elif not missed:
        print("pi_check: the shipped gains meet the targets, the list is advisory")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", default="both",
                        choices=["rail", "ivr", "both"])
    parser.add_argument("--case", default=str(plant_model.DEFAULT_CASE))
    parser.add_argument("--seed", default=None)
    parser.add_argument("--case-dir", default=None)
    parser.add_argument("--test", default=None)
    parser.add_argument("--no-search", action="store_true")
    args = parser.parse_args()

    hdr = regs_header.load()
    plant = plant_model.Plant(plant_model.load_case(args.case),
                              plant_model.vf_reset(hdr))
    settings = shipped_settings(hdr)
    kp = settings["kp"]
    ki = settings["ki"]
    variants = ["rail", "ivr"] if args.variant == "both" else [args.variant]
    print(f"pi_check: shipped Kp 0x{kp:04x} ({kp / 4096:.3f}), Ki 0x{ki:04x} "
          f"({ki / 4096:.3f}), limits {settings['limit_mw']} mW, shifts "
          f"{settings['short_shift']}/{settings['long_shift']}", flush=True)

    unstable = False
    missed = False
    slow = False
    for variant in variants:
        print(f"pi_check: {variant} build, linear loop", flush=True)
        stable, settle, overshoot, peak, records = check_gains(
            variant, plant, settings, kp, ki, True)
        unstable |= not stable
        step = plant.case["step_epoch"]
        print(f"pi_check: {variant} build, step from 50 to 100 percent at "
              f"epoch {step} with quantization and dead time", flush=True)
        for r in records[step - 2:step + 45]:
            print(f"  epoch {r['epoch']:3d} power {r['power_mw'] / 1000:8.2f} W "
                  f"long {r['long_mw'] / 1000:8.2f} W grant "
                  f"{r['grant_mw'] / 1000:8.2f} W")
        settle_text = "never" if settle is None else f"{settle} epochs"
        ok_settle = settle is not None and settle <= SETTLE_EPOCHS
        ok_over = overshoot <= FAST_OVERSHOOT
        print(f"pi_check: {variant} long-window settling {settle_text} "
              f"(target within {100 * SETTLE_BAND:.0f}% inside "
              f"{SETTLE_EPOCHS} epochs) {'met' if ok_settle else 'MISSED'}")
        print(f"pi_check: {variant} fast-window overshoot "
              f"{100 * overshoot:+.2f}% over the fast limit, peak "
              f"{peak / 1000:.2f} W (target at most "
              f"{100 * FAST_OVERSHOOT:.0f}%) {'met' if ok_over else 'MISSED'}",
              flush=True)
        missed |= not (ok_settle and ok_over)

        case = plant.case
        print(f"pi_check: {variant} build, long limit stepped down and up after "
              f"the activity step, with quantization and dead time", flush=True)
        records = simulate(variant, plant, settings, kp, ki, limit_step(case))
        for at in case["limit_step"]["epochs"]:
            for r in records[at - 2:at + 12]:
                print(f"  epoch {r['epoch']:3d} limit {r['long_limit_mw'] / 1000:8.2f} W "
                      f"long {r['long_mw'] / 1000:8.2f} W grant "
                      f"{r['grant_mw'] / 1000:8.2f} W binding {r['bind']}")
        figures = limit_step_figures(records, case)
        for figure in figures:
            print(f"pi_check: {variant} {limit_step_text(figure)}", flush=True)
        ok_limit = limit_steps_settle(figures)
        print(f"pi_check: {variant} limit steps inside {SETTLE_EPOCHS} epochs "
              f"{'met' if ok_limit else 'MISSED'}", flush=True)
        slow |= not ok_limit

    if not args.no_search:
        search_gains(variants, plant, settings, missed)

    if unstable:
        print("pi_check: FAIL, the shipped gains give an unstable loop")
        return 1
    if missed:
        print("pi_check: FAIL, the shipped gains miss a target")
        return 2
    if slow:
        print("pi_check: FAIL, the shipped gains do not settle a step of the long "
              "limit inside the settling time of the activity step")
        return 3
    print("pi_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
