#!/usr/bin/env python3
"""Gate-level checks of a synthesized netlist."""

import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
GLS = ROOT / "dv" / "gls"
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import parse_regs_header  # noqa: E402
PACKAGES = ["rtl/lat_cfg_pkg.sv", "rtl/lat_pkg.sv"]
IVR_DEFINE = "+define+LAT_VARIANT_IVR"
SEQ_MODELS = "asap7sc7p5t_SEQ_*.v"

# Liberty files of the slow corner that synthesis maps to, one per cell family
LIBERTY_FAMILIES = ["AO", "INVBUF", "OA", "SEQ", "SIMPLE"]
LIBERTY_PATTERN = "asap7sc7p5t_{}_RVT_SS_nldm_*.lib*"

# Cell types that the flattened netlist may hold, all of them the generic gates and flops of yosys
GENERIC_GATES = {"$_AND_", "$_OR_", "$_NOT_", "$_XOR_", "$_XNOR_", "$_NAND_", "$_NOR_", "$_MUX_",
                 "$_ANDNOT_", "$_ORNOT_", "$_BUF_"}
GENERIC_FLOPS = {"$_DFF_P_", "$_DFF_N_"}

# Compile every generated C++ file on its own, because Verilator otherwise joins them into one
# file per build job, and each of those takes hours and several GB to compile. The model code is
# compiled at -O1, which takes a fraction of the time of the default -Os.
VERILATOR_OPTIONS = ["--output-groups 0", "-MAKEFLAGS OPT_FAST=-O1"]

# Total lines of the yosys stat report, which are not cell types
STAT_TOTALS = {"wires", "ports", "cells", "submodules", "memories", "processes"}

# Droop path and whole epoch loop, each checked by its own model
DEFAULT_TESTS = "^(droop_during_vramp|ep_random_a|ep_alloc_reset|warn_steady_one_trip|warn_droop_ramp_floor)$"

# Event-log data register, read in cycle 0
DEFAULT_READ_ADDR = "ec0"

# Five epochs, so the loop runs three full epochs past the first result in epoch 1
DEFAULT_LOOP_CYCLES = 5 * 1024


def cell_models(cells):
    """Cell model files of the platform, RVT libraries and the empty physical cells."""
    files = sorted(cells.glob("*RVT*.v")) + [cells / "empty.v"]
    missing = [str(f) for f in files if not f.exists()]
    if missing or len(files) < 2:
        raise FileNotFoundError(f"cell models missing in {cells}: {missing or '*RVT*.v'}")
    return files


def liberty_files(folder):
    """Liberty files of the slow corner, one for each cell family that synthesis maps to."""
    files = []
    for family in LIBERTY_FAMILIES:
        found = sorted(folder.glob(LIBERTY_PATTERN.format(family)))
        if len(found) != 1:
            raise FileNotFoundError(f"expected one {LIBERTY_PATTERN.format(family)} in {folder}, found {len(found)}")
        files += found
    return files


def available_kb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1])
    raise RuntimeError("no MemAvailable in /proc/meminfo")


def timed(command, log, cwd=ROOT, min_free_gb=0.0):
    """Run a command under /usr/bin/time -v, return its exit code, wall seconds and peak kB."""
    start = time.time()
    stopped = None
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(str(c) for c in command) + "\n")
        handle.flush()
        proc = subprocess.Popen(
            ["/usr/bin/time", "-v"] + [str(c) for c in command],
            cwd=cwd,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            start_new_session=True,
        )

        # Copy the output from a thread, so the loop below can watch the free memory
        def copy():
            for line in proc.stdout:
                handle.write(line)
                handle.flush()
                if not line.startswith("\t"):
                    print("  " + line.rstrip(), flush=True)

        reader = threading.Thread(target=copy)
        reader.start()
        while proc.poll() is None:
            if min_free_gb > 0 and stopped is None and available_kb() < min_free_gb * 1048576:
                stopped = available_kb() / 1048576
                os.killpg(proc.pid, signal.SIGTERM)
            time.sleep(2)
        reader.join()
        code = proc.wait()
        if stopped is not None:
            handle.write(f"gls: stopped with {stopped:.1f} GB free, below the limit of {min_free_gb} GB\n")
    if stopped is not None:
        print(f"gls: stopped with {stopped:.1f} GB free, below the limit of {min_free_gb} GB", flush=True)
        return 1, time.time() - start, 0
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


def write_filelist(path, variant, netlist):
    lines = [IVR_DEFINE] if variant == "ivr" else []
    lines += VERILATOR_OPTIONS + PACKAGES + [str(netlist)]
    path.write_text("\n".join(lines) + "\n")


def cell_counts(log_text, heading):
    """Cell counts of the stat section that follows the given heading in a yosys log."""
    at = log_text.find(heading)
    if at < 0:
        raise ValueError(f"no '{heading}' section in the yosys log")
    section = log_text[at:]
    end = re.search(r"^\d+\. Executing ", section[len(heading):], re.M)
    if end:
        section = section[: len(heading) + end.start()]
    counts = {}
    for match in re.finditer(r"^\s+(\d+)\s+(\$?[A-Za-z_][\w$]*)\s*$", section, re.M):
        if match.group(2) not in STAT_TOTALS:
            counts[match.group(2)] = int(match.group(1))
    if not counts:
        raise ValueError(f"no cell counts after '{heading}' in the yosys log")
    return counts


def sequential_cells(cells):
    """Names of the flop cells in the platform's sequential cell models."""
    names = set()
    for model in sorted(cells.glob(SEQ_MODELS)):
        for match in re.finditer(r"^module\s+(\w+)", model.read_text(errors="replace"), re.M):
            if not match.group(1).startswith("ICG"):
                names.add(match.group(1))
    if not names:
        raise ValueError(f"no sequential cell model in {cells}")
    return names


def flatten_cells(args, out, summary):
    """Turn every cell of the netlist into generic gates and flops with yosys, return the new netlist."""
    flat = out / "netlist_flat.v"
    log = out / "flatten.log"
    reads = "; ".join(f"read_liberty -ignore_miss_func {lib}" for lib in liberty_files(args.liberty))

    # Purge the wire names of the cell interiors, which would otherwise reach Verilator as a million public signals
    script = (f"{reads}; read_verilog {args.netlist}; hierarchy -check -top lat_pmc; "
              "tee -o cells_before.txt stat lat_pmc; flatten -noscopeinfo; opt_clean -purge; tee -o cells_after.txt stat; "
              f"check -assert; select -assert-none t:*_ASAP7_*; write_verilog -noattr {flat}")
    print("gls: flattening the cells into plain logic with yosys", flush=True)
    code, seconds, peak = timed(["yosys", "-q", "-l", log, "-p", script], out / "flatten_time.log", cwd=out,
                                min_free_gb=args.min_free_gb)
    summary.append(figures("yosys cell flattening", seconds, peak))
    if code != 0 or not flat.exists():
        print(f"gls: yosys cell flattening failed, see {log}")
        return None

    # Check that every cell became logic and every flop a flop
    try:
        before = cell_counts((out / "cells_before.txt").read_text(), "=== lat_pmc ===")
        after = cell_counts((out / "cells_after.txt").read_text(), "=== lat_pmc ===")
        seq_names = sequential_cells(args.cells)
    except (OSError, ValueError) as err:
        print(f"gls: {err}")
        return None
    ignored = set(re.findall(r"Ignoring cell (\S+) with missing function", log.read_text(errors="replace")))
    used = {name: count for name, count in before.items() if name != "lat_pmc" and not name.startswith("$")}
    netlist_flops = sum(count for name, count in used.items() if name in seq_names)
    flops = sum(after.get(name, 0) for name in GENERIC_FLOPS)
    others = sorted(name for name in after if name not in GENERIC_GATES | GENERIC_FLOPS)
    problems = []
    if ignored & set(used):
        problems.append(f"cells without a function: {' '.join(sorted(ignored & set(used)))}")
    if others:
        problems.append(f"cell types left after flattening: {' '.join(others)}")
    if netlist_flops == 0 or flops != netlist_flops:
        problems.append(f"{netlist_flops} sequential cells in the netlist but {flops} flops after flattening")
    summary.append(f"gls: {sum(used.values())} cells of {len(used)} types flattened to "
                   f"{sum(after.values())} gates and flops, {flops} flops")
    for problem in problems:
        print(f"gls: {problem}")
    return None if problems else flat


def check_top(args, out, summary):
    """Run the chosen top-level tests on the flattened netlist under the RTL bench."""
    out.mkdir(parents=True, exist_ok=True)
    netlist = flatten_cells(args, out, summary)
    if netlist is None:
        return False
    filelist = out / "netlist.f"
    write_filelist(filelist, args.variant, netlist)
    common = [
        sys.executable, "dv/run_tests.py", "--variant", args.variant, "--gls",
        "--rtl-filelist", filelist, "--build-dir", out, "--filter", args.tests,
    ]

    print(f"gls: building the top bench on {netlist}", flush=True)
    code, seconds, peak = timed(common + ["--build-only", "--jobs", str(args.build_jobs),
                                          "--build-jobs", str(args.build_jobs)], out / "build_time.log",
                                min_free_gb=args.min_free_gb)
    summary.append(figures("netlist bench build", seconds, peak))
    if code != 0:
        print(f"gls: netlist bench build failed, see {out / 'top' / 'build.log'}")
        return False

    # Run one test at a time to keep one netlist image in memory
    print(f"gls: running {args.tests} on the netlist", flush=True)
    code, seconds, peak = timed(common + ["--no-build", "--jobs", "1",
                                          "--timeout-scale", str(args.timeout_scale)], out / "run_time.log",
                                min_free_gb=args.min_free_gb)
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


def write_register_include(variant, path):
    """Write the register addresses and names of the build for the reset bench."""
    macros, registers = parse_regs_header(variant=variant)
    lines = ["// Generated by dv/gls/run_gls.py from the register header"]
    for name in ("LAT_NA", "LAT_NV", "LAT_NF"):
        if not isinstance(macros.get(name), int):
            raise ValueError(f"no {name} in the register header")
        lines.append(f"localparam int {name} = {macros[name]};")
    names = sorted(registers, key=lambda r: registers[r]["addr"])
    for name in names:
        reg = registers[name]
        lines.append(f"localparam int LAT_{name}_ADDR = 'h{reg['addr']:03x};")
        lines.append(f"localparam int LAT_{name}_COUNT = {reg['count']};")
    lines += ["", "function automatic string reg_name(input int addr);"]
    for name in names:
        reg = registers[name]
        if reg["count"] > 1:
            end = reg["addr"] + reg["stride"] * reg["count"]
            lines.append(f"  if (addr >= 'h{reg['addr']:03x} && addr < 'h{end:03x} && (addr - 'h{reg['addr']:03x}) % "
                         f"{reg['stride']} == 0)")
            lines.append(f"    return $sformatf(\"{name}(%0d)\", (addr - 'h{reg['addr']:03x}) / {reg['stride']});")
        else:
            lines.append(f"  if (addr == 'h{reg['addr']:03x}) return \"{name}\";")
    lines += ["  return $sformatf(\"address %h\", 12'(addr));", "endfunction", ""]
    path.write_text("\n".join(lines))
    return len(names)


def check_reset(args, out, models, summary):
    """Start the netlist from X in Icarus and check the outputs after reset."""
    out.mkdir(parents=True, exist_ok=True)
    count = write_flop_census(args.netlist, args.cells, out / "lat_gls_flops.svh")
    print(f"gls: {count} flops in {args.netlist}", flush=True)
    try:
        names = write_register_include(args.variant, out / "lat_gls_regs.svh")
    except (OSError, ValueError) as err:
        print(f"gls: {err}")
        return False
    print(f"gls: {names} registers of the {args.variant} build from the register header", flush=True)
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
            ("read", [f"+CYCLES={args.read_cycles}", f"+READ_ADDR={args.read_addr}"]),
            ("loop", [f"+CYCLES={args.loop_cycles}", "+LOOP",
                      f"+FIRST_X_FILE={out / 'x_flops_loop_first_x.txt'}"])]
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
        else:
            passed = False
        summary += [f"gls: reset run '{name}', {line}" for line in re.findall(r"^loop summary: (.*)$", text, re.M)]
        summary += [f"gls: reset run '{name}', {line}" for line in re.findall(r"^(codes checked: .*)$", text, re.M)]
        if name == "loop" and "loop summary:" not in text:
            passed = False
        summary.append(f"gls: {'PASS' if passed else 'FAIL'} reset run '{name}'")
        ok = ok and passed
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--variant", choices=["rail", "ivr"], required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True, help="folder of the platform's cell models")
    parser.add_argument("--liberty", required=True, help="folder of the platform's NLDM Liberty files")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--check", choices=["top", "reset", "all"], default="all")
    parser.add_argument("--tests", default=DEFAULT_TESTS, help="regular expression on top-level test names")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--timeout-scale", type=int, default=40)
    parser.add_argument("--cycles", type=int, default=2048)
    parser.add_argument("--read-cycles", type=int, default=64)
    parser.add_argument("--read-addr", default=DEFAULT_READ_ADDR)
    parser.add_argument("--loop-cycles", type=int, default=DEFAULT_LOOP_CYCLES)
    parser.add_argument("--min-free-gb", type=float, default=3.0,
                        help="stop a yosys, Verilator or simulation step when free memory falls below this")
    args = parser.parse_args()

    args.netlist = Path(args.netlist).resolve()
    args.cells = Path(args.cells).resolve()
    args.liberty = Path(args.liberty).resolve()
    build = Path(args.build_dir).resolve()
    if not args.netlist.exists():
        print(f"gls: netlist {args.netlist} is missing")
        return 1
    try:
        models = cell_models(args.cells)
        liberty_files(args.liberty)
    except FileNotFoundError as err:
        print(f"gls: {err}")
        return 1

    summary = []
    results = {}
    if args.check in ("top", "all"):
        results["netlist top-level tests"] = check_top(args, build / "top", summary)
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
