#!/usr/bin/env python3
"""Gate-level checks of a synthesized netlist."""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
GLS = ROOT / "dv" / "gls"
PACKAGES = ["rtl/lat_cfg_pkg.sv", "rtl/lat_pkg.sv"]
IVR_DEFINE = "+define+LAT_VARIANT_IVR"
SEQ_MODELS = "asap7sc7p5t_SEQ_*.v"

# Droop path and whole epoch loop, each checked by its own model
DEFAULT_TESTS = "^(droop_during_vramp|ep_random_a)$"

# Event-log data register, read in cycle 0
DEFAULT_READ_ADDR = "ec0"


def cell_models(cells):
    """Cell model files of the platform, RVT libraries and the empty physical cells."""
    files = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    missing = [str(f) for f in files if not f.exists()]
    if missing or len(files) < 2:
        raise FileNotFoundError(f"cell models missing in {cells}: {missing or '*RVT*.v'}")
    return files


def timed(command, log, cwd=ROOT):
    """Run a command under /usr/bin/time -v, return its exit code, wall seconds and peak kB."""
    start = time.time()
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(str(c) for c in command) + "\n")
        handle.flush()
        proc = subprocess.Popen(
            ["/usr/bin/time", "-v"] + [str(c) for c in command],
            cwd=cwd,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
        )
        for line in proc.stdout:
            handle.write(line)
            handle.flush()
            if not line.startswith("\t"):
                print("  " + line.rstrip(), flush=True)
        code = proc.wait()
    text = Path(log).read_text(errors="replace")
    peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not peak:
        print(f"gls: no peak memory in {log}")
        return 1, time.time() - start, 0
    return code, time.time() - start, int(peak.group(1))


def figures(what, seconds, peak_kb):
    line = f"gls: {what} took {seconds:.0f} s, peak memory {peak_kb / 1048576:.2f} GB"
    print(line, flush=True)
    return line


def write_filelist(path, variant, netlist, models):
    lines = [IVR_DEFINE] if variant == "ivr" else []
    lines += PACKAGES + [str(netlist)] + [str(m) for m in models]
    path.write_text("\n".join(lines) + "\n")


def check_top(args, out, models, summary):
    """Run the chosen top-level tests on the netlist under the RTL bench."""
    out.mkdir(parents=True, exist_ok=True)
    filelist = out / "netlist.f"
    write_filelist(filelist, args.variant, args.netlist, models)
    common = [
        sys.executable, "dv/run_tests.py", "--variant", args.variant, "--gls",
        "--rtl-filelist", filelist, "--build-dir", out, "--filter", args.tests,
    ]

    print(f"gls: building the top bench on {args.netlist}", flush=True)
    code, seconds, peak = timed(common + ["--build-only", "--jobs", str(args.build_jobs),
                                          "--build-jobs", str(args.build_jobs)], out / "build_time.log")
    summary.append(figures("netlist bench build", seconds, peak))
    if code != 0:
        print(f"gls: netlist bench build failed, see {out / 'top' / 'build.log'}")
        return False

    # Run one test at a time to keep one netlist image in memory
    print(f"gls: running {args.tests} on the netlist", flush=True)
    code, seconds, peak = timed(common + ["--no-build", "--jobs", "1",
                                          "--timeout-scale", str(args.timeout_scale)], out / "run_time.log")
    summary.append(figures("netlist test runs", seconds, peak))
    text = (out / "run_time.log").read_text(errors="replace")
    verdicts = re.findall(r"^(PASS|FAIL|KNOWN) +(\S+) .*$", text, re.M)
    summary += [f"gls: {v} {name}" for v, name in verdicts]
    if code != 0 or not verdicts or any(v != "PASS" for v, _ in verdicts):
        return False
    return True


def write_flop_census(netlist, cells, path):
    """Write the census task that counts the netlist's flops holding X or Z."""
    outputs = {}
    for model in sorted(cells.glob(SEQ_MODELS)):
        text = model.read_text(errors="replace")
        for match in re.finditer(r"^module\s+(\w+)\s*\((.*?)\);(.*?)^endmodule", text, re.M | re.S):
            name, body = match.group(1), match.group(3)
            if name.startswith("ICG"):
                continue
            port = re.search(r"^\s*output\s+(\w+)\s*;", body, re.M)
            if port:
                outputs[name] = port.group(1)
    if not outputs:
        raise ValueError(f"no sequential cell model in {cells}")
    instance = re.compile(r"^\s*(\w+)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\((.*?)\);", re.M | re.S)
    flops = []
    for match in instance.finditer(Path(netlist).read_text(errors="replace")):
        cell, name = match.group(1), match.group(2).strip()
        if cell in outputs:
            # Name the flop by the net it drives, which keeps the register name of the RTL
            net = re.search(r"\.%s\s*\(\s*(.*?)\s*\)\s*(,|$)" % outputs[cell], match.group(3), re.S)
            flops.append((name, outputs[cell], net.group(1) if net else name))
    if not flops:
        raise ValueError(f"no flop of the cell models found in {netlist}")
    lines = [
        "// Generated by dv/gls/run_gls.py from the netlist",
        f"localparam int FLOP_COUNT = {len(flops)};",
        "",
        "task automatic count_unknown_flops(output int unknown, input int fd);",
        "  unknown = 0;",
    ]
    for name, port, net in flops:
        ref = f"{name} " if name.startswith("\\") else name
        text = f"{name} {net}".replace("\\", "")
        text = text.replace("\\", "\\\\").replace('"', '\\"')
        lines.append(f"  if (u_dut.{ref}.{port} !== 1'b0 && u_dut.{ref}.{port} !== 1'b1) begin")
        lines.append("    unknown++;")
        lines.append(f'    if (fd != 0) $fdisplay(fd, "{text}");')
        lines.append("  end")
    lines += ["endtask", ""]
    path.write_text("\n".join(lines))
    return len(flops)


def check_reset(args, out, models, summary):
    """Start the netlist from X in Icarus and check the outputs after reset."""
    out.mkdir(parents=True, exist_ok=True)
    count = write_flop_census(args.netlist, args.cells, out / "lat_gls_flops.svh")
    print(f"gls: {count} flops in {args.netlist}", flush=True)
    defines = ["-DLAT_VARIANT_IVR"] if args.variant == "ivr" else []
    command = ["iverilog", "-g2012", "-o", out / "reset.vvp", "-I", out, "-s", "lat_gls_reset_tb"] + defines + [
        GLS / "lat_gls_reset_tb.sv", args.netlist] + models
    print("gls: compiling the reset bench with Icarus", flush=True)
    code, seconds, peak = timed(command, out / "compile.log")
    summary.append(figures("Icarus compile", seconds, peak))
    if code != 0:
        print(f"gls: Icarus compile failed, see {out / 'compile.log'}")
        return False

    ok = True
    runs = [("idle", [f"+CYCLES={args.cycles}"]),
            ("read", [f"+CYCLES={args.read_cycles}", f"+READ_ADDR={args.read_addr}"])]
    for name, plusargs in runs:
        print(f"gls: reset run '{name}'", flush=True)
        log = out / f"reset_{name}.log"
        code, seconds, peak = timed(["vvp", "-n", out / "reset.vvp", f"+FLOP_FILE={out / f'x_flops_{name}.txt'}"]
                                    + plusargs, log)
        summary.append(figures(f"reset run '{name}'", seconds, peak))
        text = log.read_text(errors="replace")
        passed = code == 0 and "RESET CHECK PASSED" in text and "RESET CHECK FAILED" not in text \
            and "ERROR" not in text
        left = re.search(r"flops with X after \d+ cycles: (\d+) of (\d+)", text)
        if left:
            summary.append(f"gls: reset run '{name}' left {left.group(1)} of {left.group(2)} flops at X "
                           f"(listed in {out / f'x_flops_{name}.txt'})")
        summary.append(f"gls: {'PASS' if passed else 'FAIL'} reset run '{name}'")
        ok = ok and passed
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", choices=["rail", "ivr"], required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True, help="folder of the platform's cell models")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--check", choices=["top", "reset", "all"], default="all")
    parser.add_argument("--tests", default=DEFAULT_TESTS, help="regular expression on top-level test names")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout-scale", type=int, default=40)
    parser.add_argument("--cycles", type=int, default=2048)
    parser.add_argument("--read-cycles", type=int, default=64)
    parser.add_argument("--read-addr", default=DEFAULT_READ_ADDR)
    args = parser.parse_args()

    args.netlist = Path(args.netlist).resolve()
    args.cells = Path(args.cells).resolve()
    build = Path(args.build_dir).resolve()
    if not args.netlist.exists():
        print(f"gls: netlist {args.netlist} is missing")
        return 1
    try:
        models = cell_models(args.cells)
    except FileNotFoundError as err:
        print(f"gls: {err}")
        return 1

    summary = []
    results = {}
    if args.check in ("top", "all"):
        results["netlist top-level tests"] = check_top(args, build / "top", models, summary)
    if args.check in ("reset", "all"):
        results["reset from X"] = check_reset(args, build / "reset", models, summary)

    print("gls: summary")
    for line in summary:
        print("  " + line)
    for name, ok in results.items():
        print(f"{'PASS' if ok else 'FAIL'}  {name} ({args.variant})")
    return 0 if results and all(results.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
