#!/usr/bin/env python3
"""Latina-PMC mutant draw."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
RTL = ROOT / "rtl"
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import expand_filelist  # noqa: E402
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"

SEED = 20260
PER_CLASS = 15

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "variant", "waiver"]

HEADER = [
    "# Latina-PMC mutant table",
    "#",
    "# Every row is a deliberate test bug. It is applied only to a copy of rtl/ under build/mutants/,",
    "# never to the shipped RTL, and its test must fail against that copy.",
    "# Rows are drawn once by dv/mutants/draw_mutants.py. A row leaves the table only when it does not",
    "# build or its line is gone, and later draws only add rows.",
    "# A waived survivor gives its reason in the last column, and at most two rows are waived.",
]

# Header line that keeps the highest id ever issued, so that ids of removed rows stay retired
ISSUED = re.compile(r"^# Highest id issued: M(\d+)\s*$")

# Unit of each file, with the bench that tests it (None for top-level tests only)
UNITS = {
    "lat_droop_fe": "droop",
    "lat_droop_seq": "droop",
    "lat_droop_warn": "droop_warn",
    "lat_cur_therm": "droop",
    "lat_thr_tree": "thr_tree",
    "lat_tlm_tree": "tlm_tree",
    "lat_estimator": "estimator",
    "lat_est_leak": "estimator",
    "lat_limit_avg": "limit_avg",
    "lat_cap_ctrl": "cap_ctrl",
    "lat_regs": "regs",
    "lat_regs_direct": "regs",
    "lat_regs_tables": "regs",
    "lat_regs_table": "regs",
    "lat_regs_est_weight": "regs",
    "lat_regs_est_leak": "regs",
    "lat_regs_alloc_domain": "regs",
    "lat_regs_alloc_bound": "regs",
    "lat_regs_alloc_price": "regs",
    "lat_regs_limits": "regs",
    "lat_regs_evt": "regs",
    "lat_regs_warn": "regs",
    "lat_regs_gb": "regs",
    "lat_evt_log": "evt_log",
    "lat_timebase": "regs",
    "lat_sync": "top",
    "lat_pmc": "top",
}

# An address match (o_hit, weight_hit) counts as control, because it enables the write and
# steers the read of its register like the table conditions it replaced.
CONTROL_WORDS = re.compile(
    r"state|phase|valid|ready|strobe|start|done|busy|enable|_en\b|\ben_|\ben\b|req|ack|count|cnt|timer|"
    r"step|trip|hold|fire|commit|pending|rst|irq|err|timeout|retry|lock|cross|arm|boundary|epoch|sel|"
    r"grant|dwell|stage_r|slot|beat|write|read|wr_|rd_|access|penable|psel|pready|update|last|first|"
    r"wait|gap|run|active|absent|gated|idle|next|tick|dir|mode|scope|filter|\bhit\b|_hit\b",
    re.I,
)

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|input|output|inout|import|"
    r"function|endfunction|task|endtask|module|endmodule|generate|endgenerate|\w+_t\b)"
)


def unit_of(stem):
    if stem in UNITS:
        return UNITS[stem]
    if stem.startswith("lat_alloc_"):
        return "alloc"
    if stem.startswith("lat_dvfs_"):
        return "dvfs"
    raise SystemExit(f"draw: no unit for {stem}")


def variant_of(stem):
    return "ivr" if stem.endswith("_ivr") else "rail"


def build_files(variant):
    """Name the RTL files in the file list of one build."""
    listing = RTL / f"lat_pmc_{variant}.f"
    if not listing.exists():
        raise SystemExit(f"draw: {listing.relative_to(ROOT)} is missing")
    names = set()
    for text in expand_filelist(listing, ROOT):
        if text.startswith("rtl/"):
            names.add(Path(text).name)
    return names


def test_of(stem, unit, variant, text):
    lower = text.lower()
    if unit == "droop":
        return "droop:all"
    if unit == "droop_warn":
        return "droop_warn:all"
    if stem == "lat_alloc_promote":
        return "promote:random_n16" if variant == "rail" else "promote:random_n64"
    if unit in ("cap_ctrl", "estimator", "alloc"):
        return f"{unit}:random"
    if unit == "thr_tree":
        return "thr_tree:random_n64"
    if unit == "dvfs":
        if re.search(r"timeout|retry|err|fault", lower):
            return f"dvfs:{variant}_faults"
        return f"dvfs:{variant}_random"
    if unit == "evt_log":
        return "regs:evtlog"
    if unit == "regs":
        if stem == "lat_timebase":
            return "regs:commit"
        if stem == "lat_regs_gb":
            if re.search(r"count_|stat_|clear|pulse|start|zero", lower):
                return "regs:gb_counters"
            if re.search(r"step|dvfs|busy|err", lower):
                return "regs:gb_step"
            if "lock" in lower:
                return "regs:gb_lock"
            if re.search(r"scale|vsq|table|load|shadow", lower):
                return "regs:gb_tables"
            return "regs:gb_access"
        if "lock" in lower:
            return "regs:lock"
        if stem == "lat_regs_evt":
            return "regs:evtlog"
        if stem == "lat_regs_warn":
            if re.search(r"count|stat|clear|pulse", lower):
                return "regs:warn_counters"
            return "regs:warn_access"
        if "irq" in lower:
            return "regs:irq"
        if "err" in lower:
            return "regs:errors"
        return "regs:regmap"
    if unit == "tlm_tree":
        return "tlm_tree:random"
    if unit == "limit_avg":
        return "ep_avg_window"
    if stem == "lat_sync":
        return "reset_traffic"
    if re.search(r"drp|droop|thr|cur", lower):
        return "droop_directed"
    if re.search(r"dvfs|vreg|pll|vf", lower):
        return "dvfs_normal"
    return "ep_random_a"


# Operators, tried in this order, each as (name, pattern, replacement)
def _int_plus_one(match):
    return str(int(match.group(0)) + 1)


def _sized_plus_one(match):
    width, base, digits = match.group(1), match.group(2), match.group(3)
    radix = {"d": 10, "h": 16, "b": 2, "o": 8}[base.lower()]
    value = int(digits.replace("_", ""), radix) + 1
    text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b"), "o": format(value, "o")}[base.lower()]
    return f"{width}'{base}{text}"


def _select_low_plus_one(match):
    return f"[{match.group(1)}:{int(match.group(2)) + 1}]"


def _index_plus_one(match):
    return f"[{match.group(1)} + 1]"


OPERAND_END = r"(?<=[\w\)\]\}'])\s*"

OPERATORS = [
    ("eq-to-ne", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("ge-to-gt", re.compile(r">="), ">"),
    ("le-to-lt", re.compile(r"(?<![<])<="), "<"),
    ("lt-to-le", re.compile(r"(?<![<])<(?![<=])"), "<="),
    ("gt-to-ge", re.compile(r"(?<![>\-])>(?![>=])"), ">="),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("bitand-to-bitor", re.compile(OPERAND_END + r"&(?![&=])"), " |"),
    ("bitor-to-bitand", re.compile(OPERAND_END + r"\|(?![|=])"), " &"),
    ("xor-to-or", re.compile(OPERAND_END + r"\^(?![~])"), " |"),
    ("add-to-sub", re.compile(OPERAND_END + r"\+(?![+:=])"), " -"),
    ("sub-to-add", re.compile(OPERAND_END + r"-(?![-:>=])"), " +"),
    ("shl-to-shr", re.compile(r"(?<![<])<<(?![<=])"), ">>"),
    ("shr-to-shl", re.compile(r"(?<![>])>>(?![>=])"), "<<"),
    ("drop-not", re.compile(r"!(?!=)"), ""),
    ("drop-invert", re.compile(r"~(?![\^&|])"), ""),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("fill-zero-to-one", re.compile(r"'0\b"), "'1"),
    ("fill-one-to-zero", re.compile(r"'1\b"), "'0"),
    ("sized-plus-one", re.compile(r"(\d+)'([dDhHbBoO])([0-9a-fA-F_]+)"), _sized_plus_one),
    ("const-plus-one", re.compile(r"(?<![\w'.$:])\d+(?![\w'.]|\s*:[^:]*\])"), _int_plus_one),
    ("select-low-plus-one", re.compile(r"\[([^\[\]:]+):\s*(\d+)\s*\]"), _select_low_plus_one),
    ("index-plus-one", re.compile(r"\[([A-Za-z_]\w*)\]"), _index_plus_one),
]

ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[\w\.\[\]: +\-']+?\s*)(<=|=)(?!=)")


def mutate(text):
    """Return (operator, new text) for the first operator that applies, or None."""
    code = text.split("//", 1)[0].rstrip()
    head, body = "", code
    match = ASSIGN.match(code)
    if match and not re.match(r"^\s*(if|else|for|while|case)\b", code):
        head, body = code[: match.end()], code[match.end() :]
    for name, pattern, replacement in OPERATORS:
        found = pattern.search(body)
        if not found:
            continue
        if callable(replacement):
            swapped = replacement(found)
        else:
            swapped = replacement
        old_part = found.group(0)
        if name in ("bitand-to-bitor", "bitor-to-bitand", "xor-to-or", "add-to-sub", "sub-to-add"):
            swapped = old_part[: len(old_part) - len(old_part.lstrip())] + swapped.strip()
        new_body = body[: found.start()] + swapped + body[found.end() :]
        if new_body == body:
            continue
        return name, head + new_body + text[len(code) :]
    return None


def candidates(path):
    """Yield (line number, text) of every line that can carry a mutant."""
    lines = path.read_text().splitlines()
    constant_functions = elaboration_functions(lines)
    in_function = None
    in_enum = False
    in_header = False
    guard_depth = 0
    depth_stack = []
    in_block_comment = False
    in_assertions = False
    for number, line in enumerate(lines, 1):
        stripped = line.strip()

        # Track block comments
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            if "*/" not in stripped:
                in_block_comment = True
            continue

        # Track the module header up to its port list end
        if re.match(r"^module\b", stripped):
            in_header = True
            in_assertions = False
            continue
        if in_header:
            if stripped == ");":
                in_header = False
            continue
        if stripped.startswith("endmodule"):
            in_assertions = False
            continue

        # Skip verification-only code
        directive = re.match(r"^`(ifndef|ifdef|elsif|else|endif)\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifndef", "ifdef"):
                only_check = (kind == "ifndef" and name == "SYNTHESIS") or (kind == "ifdef" and name == "FORMAL")
                depth_stack.append(only_check)
                if only_check:
                    guard_depth += 1
            elif kind == "endif" and depth_stack:
                if depth_stack.pop():
                    guard_depth -= 1
            continue
        if guard_depth > 0:
            continue
        if re.match(r"^//\s*assertions?\b", stripped, re.I):
            in_assertions = True
        if in_assertions:
            continue

        # Skip enum members and functions that only size the design
        if re.match(r"^typedef\s+enum\b", stripped):
            in_enum = "}" not in stripped
            continue
        if in_enum:
            in_enum = "}" not in stripped
            continue
        function = re.match(r"^function\s+(?:automatic\s+)?(?:[\w\[\]:\-\s]+\s+)?(\w+)\s*\(", stripped)
        if function:
            in_function = function.group(1)
            continue
        if stripped.startswith("endfunction"):
            in_function = None
            continue
        if in_function in constant_functions:
            continue
        if re.search(r"begin\s*:\s*g_", stripped) and re.match(r"^(if|else)\b", stripped):
            continue

        # Skip lines that carry no logic
        if not stripped or stripped.startswith("//") or stripped.startswith("`"):
            continue
        if DECLARATION.match(stripped):
            continue
        if re.match(r"^\.\w+\s*\(", stripped) or re.match(r"^(assert|assume|cover)\b", stripped):
            continue
        if re.match(r"^(for|while)\s*\(", stripped) or re.match(r"^\w+\s+(#\s*\(|u_\w+)", stripped):
            continue
        if mutate(line) is None:
            continue
        yield number, line


def elaboration_functions(lines):
    """Name the functions that a parameter or localparam calls."""
    names = set()
    for line in lines:
        match = re.match(r"^\s*function\s+(?:automatic\s+)?(?:[\w\[\]:\-\s]+\s+)?(\w+)\s*\(", line)
        if match:
            names.add(match.group(1))
    used = set()
    for line in lines:
        if re.match(r"^\s*(localparam|parameter)\b", line):
            for name in names:
                if re.search(rf"\b{name}\s*\(", line):
                    used.add(name)
    return used


def classify(text):
    stripped = text.strip()
    if re.match(r"^(if|else\s+if|unique\s+case|case|priority\s+case)\b", stripped):
        return "control"
    code = stripped.split("//", 1)[0]
    lhs = code.split("=", 1)[0]
    if CONTROL_WORDS.search(lhs):
        return "control"
    if re.search(r"[*+]|-(?![-:>])|<<|>>", code.split("=", 1)[-1]):
        return "data"
    if re.search(r"==|!=|<|>", code.split("=", 1)[-1]) and CONTROL_WORDS.search(code):
        return "control"
    return "data"


def random_source(path, seed):
    """Write a fixed byte stream for shuf, made from the seed."""
    blocks = []
    for counter in range(4096):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    path.write_bytes(b"".join(blocks))


def make_row(number, key, info, build=None):
    path, line, text, kind = info[key]
    operator, new_text = mutate(text)
    stem = path.stem
    unit = unit_of(stem)
    variant = build or variant_of(stem)
    return [f"M{number:02d}", unit, f"rtl/{path.name}", str(line), kind, operator, text.strip(), new_text.strip(),
            test_of(stem, unit, variant, text), variant, ""]


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def issued_line(number):
    return f"# Highest id issued: M{number:02d}"


def add_rows(table, pool, info, kind, count, files, match, build):
    """Append rows drawn from lines that no row has used, seeded by the highest id ever issued."""
    if kind not in pool or count < 1:
        raise SystemExit("draw: --add takes control or data and a positive count")
    if not table.exists():
        raise SystemExit(f"draw: {shown(table)} is missing, so there is nothing to add to")
    lines = table.read_text().splitlines()
    used = set()
    numbers = []
    issued = None
    for index, line in enumerate(lines):
        found = ISSUED.match(line)
        if found:
            if issued is not None:
                raise SystemExit(f"draw: {shown(table)} has more than one highest-id line")
            issued = (index, int(found.group(1)))
            continue
        fields = line.split("\t")
        if line.startswith("#") or len(fields) < 4 or not re.fullmatch(r"M\d+", fields[0]):
            continue
        used.add(f"{Path(fields[2]).name}:{fields[3]}")
        numbers.append(int(fields[0][1:]))

    # Number new rows after the recorded highest id, which stays in the header when its row is removed.
    # Without that line the ids of removed rows cannot be known, so the draw stops.
    if issued is None:
        raise SystemExit(f"draw: {shown(table)} has no highest-id line in its header, so the retired ids are unknown")
    last = max([issued[1]] + numbers)
    left = [key for key in pool[kind] if key not in used]
    if files:
        left = [key for key in left if key.split(":")[0] in files]
    if match:
        left = [key for key in left if re.search(match, info[key][2])]
    if build:
        compiled = build_files(build)
        left = [key for key in left if key.split(":")[0] in compiled]
    if len(left) < count:
        raise SystemExit(f"draw: only {len(left)} unused {kind} lines to draw from")
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / f"random_source_{last}.bin"
    random_source(source, f"{SEED}:{last}")
    added = []
    for offset, key in enumerate(draw(left, count, source), 1):
        row = make_row(last + offset, key, info, build)
        added.append("\t".join(row))
        print(f"draw: added {row[0]} {kind} {key} {row[5]}", flush=True)

    # Record the new highest id in place of the old one
    lines[issued[0]] = issued_line(last + count)
    table.write_text("\n".join(lines + added) + "\n")
    print(f"draw: highest id issued is now M{last + count:02d}", flush=True)
    return 0


def draw(keys, count, source):
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    picked = result.stdout.split()
    if len(picked) != count:
        raise SystemExit(f"draw: shuf returned {len(picked)} lines, wanted {count}")
    return picked


def main():
    parser = argparse.ArgumentParser(description="Draw the Latina-PMC mutant table once")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--add", nargs=2, metavar=("CLASS", "COUNT"), help="append COUNT new rows of CLASS to the table")
    parser.add_argument("--files", nargs="+", default=[], help="draw added rows only from these RTL files")
    parser.add_argument("--match", default=None, help="draw added rows only from lines that match this regular expression")
    parser.add_argument("--variant", choices=["rail", "ivr"], default=None, help="build that the added rows run in (default the build of each file)")
    parser.add_argument("--table", default=str(TABLE), help="mutant table to draw into (default dv/mutants/mutants.tsv)")
    args = parser.parse_args()
    table = Path(args.table).resolve()

    # List the candidate lines
    pool = {"control": [], "data": []}
    info = {}
    for path in sorted(RTL.glob("*.sv")):
        if path.stem.endswith("_pkg"):
            continue
        for number, text in candidates(path):
            key = f"{path.name}:{number}"
            kind = classify(text)
            pool[kind].append(key)
            info[key] = (path, number, text, kind)
    print(f"draw: {len(pool['control'])} control and {len(pool['data'])} data lines", flush=True)
    if args.list:
        for kind in ("control", "data"):
            for key in pool[kind]:
                print(f"{kind:8} {key:28} {info[key][2].strip()}")
        return 0
    if args.add:
        files = {Path(name).name for name in args.files}
        missing = sorted(name for name in files if not (RTL / name).exists())
        if missing:
            raise SystemExit(f"draw: {' '.join(missing)} not in rtl/")
        if args.variant:
            outside = sorted(files - build_files(args.variant))
            if outside:
                raise SystemExit(f"draw: the {args.variant} build does not compile {' '.join(outside)}")
        return add_rows(table, pool, info, args.add[0], int(args.add[1]), files, args.match, args.variant)
    if table.exists():
        print(f"draw: {shown(table)} exists, and these rows are never drawn again")
        return 1

    # Draw each class with a fixed random source
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / "random_source.bin"
    random_source(source, SEED)
    rows = []
    for kind in ("control", "data"):
        for key in draw(pool[kind], PER_CLASS, source):
            rows.append(make_row(len(rows) + 1, key, info))
            print(f"draw: {kind:8} {key} {rows[-1][5]}", flush=True)

    # Write the table
    out = HEADER + [issued_line(len(rows)), "\t".join(COLUMNS)] + ["\t".join(row) for row in rows]
    table.write_text("\n".join(out) + "\n")
    print(f"draw: wrote {len(rows)} rows to {shown(table)}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
