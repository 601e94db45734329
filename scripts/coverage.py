#!/usr/bin/env python3
# usage: coverage.py RESULT_DIR [TEST_NAMES...]
# Merges the coverage.dat of every listed test (default: all of tests/cases) from RESULT_DIR/verilator/NAME,
# reports line and branch coverage per rtl/ folder and the hit count of every cover point, and exits 1 when a
# file is missing, a record cannot be read, a unit below its limit is not named in the known issues of README.rst,
# or a cover point without a hit is named neither there nor in the verification plan's table of such points.
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0
ARMS = {"if", "else", "elsif", "case"}

root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
results = sys.argv[1]
names = sys.argv[2:] or sorted(os.path.basename(t)[:-5] for t in glob.glob(os.path.join(root, "tests/cases/*.test")))
out = os.path.join(results, "coverage")
os.makedirs(out, exist_ok=True)
errors = []

# inputs
files = []
for name in names:
    path = os.path.join(results, "verilator", name, "coverage.dat")
    if os.path.isfile(path):
        files.append(path)
    elif re.search(r"^xfail(_verilator)?=", open(os.path.join(root, "tests/cases", name + ".test")).read(), re.M):
        print("no coverage file for test %s, a known failure on Verilator" % name)
    else:
        errors.append("no coverage file for test %s (%s)" % (name, path))

merged = os.path.join(out, "merged.dat")
info = os.path.join(out, "merged.info")
if files:
    for args in (["--write", merged], ["--write-info", info]):
        run = subprocess.run(["verilator_coverage"] + args + files, capture_output=True, text=True)
        if run.returncode != 0:
            sys.exit("verilator_coverage failed: " + run.stderr.strip())
else:
    sys.exit("no coverage files")


def unit_of(path):
    path = os.path.relpath(os.path.join(root, path), root)
    parts = path.split(os.sep)
    if len(parts) == 3 and parts[0] == "rtl" and not parts[2].endswith("_chk.sv"):
        return parts[1], path
    return None, path


def point_name(fields):
    if fields["t"] == "covergroup":
        return fields["h"]
    # cover properties, added over the instances of their checker, also where parameters give a module two names
    module = re.sub(r"__[A-Z][A-Za-z0-9_]*$", "", fields["page"].split("/", 1)[1])
    return "%s.%s" % (module, fields["o"])


def instance_of(fields):
    """Die and stream channel of a point's instance, from its path in the top-level testbench."""
    path = fields.get("h", "").replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    die = re.search(r"\bg_die\[(\d+)\]", path)
    if not die:
        return "other"
    where = "die %s" % die.group(1)
    stream = re.search(r"\bu_axis_(?:tx|rx)(\d+)\.", path)
    buffer = re.search(r"\bg_vc_buffer\[(\d+)\]", path)
    if stream:
        where += " stream %s" % stream.group(1)
    elif buffer:
        where += " channel %s" % buffer.group(1)
    return where


# points of the merged data, summed over instances
record = re.compile(r"^C '(.*)' (\d+)$")
lines_hit = defaultdict(dict)
arms = defaultdict(int)
user = defaultdict(int)
user_at = defaultdict(lambda: defaultdict(int))
with open(merged) as handle:
    for text in handle:
        text = text.rstrip("\n")
        if text.startswith("#") or not text:
            continue
        match = record.match(text)
        if not match:
            errors.append("unread record in merged data: " + text[:120])
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        count = int(match.group(2))
        kind = fields.get("t")
        if kind in ("line", "branch"):
            unit, path = unit_of(fields["f"])
            if unit and (kind == "branch" or fields.get("o") in ARMS):
                arms[(unit, path, int(fields["l"]), int(fields["n"]), fields["o"])] += count
        elif kind in ("user", "covergroup"):
            user[point_name(fields)] += count
            user_at[point_name(fields)][instance_of(fields)] += count
        else:
            errors.append("record of unknown type %s" % kind)

# tests that hit each cover point
hit_by = defaultdict(set)
for path in files:
    test = os.path.basename(os.path.dirname(path))
    with open(path) as handle:
        for text in handle:
            if "\x01t\x02user" not in text and "\x01t\x02covergroup" not in text:
                continue
            match = record.match(text.rstrip("\n"))
            if match and int(match.group(2)):
                hit_by[point_name(dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:]))].add(test)

# lines from the lcov data
with open(info) as handle:
    path = current = None
    for text in handle:
        text = text.strip()
        if text.startswith("SF:"):
            unit, path = unit_of(text[3:])
            current = unit
        elif text.startswith("DA:") and current:
            number, count = text[3:].split(",")[:2]
            lines_hit[(current, path)][int(number)] = lines_hit[(current, path)].get(int(number), 0) + int(count)

# a unit below its limit or a cover point without a hit must be a known issue, and a cover point may also be
# named with its reason in the table of points without a hit of the verification plan
with open(os.path.join(root, "README.rst")) as handle:
    readme = handle.read()
known_text = readme.split("Known issues", 1)[1] if "Known issues" in readme else ""
with open(os.path.join(root, "doc", "verification.rst")) as handle:
    plan = handle.read()
missed_table = re.search(r"^\.\. list-table:: Cover points without a hit\n(.*?)(?=^\S)", plan, re.M | re.S)
if not missed_table:
    errors.append("no table of cover points without a hit in the verification plan")
point_text = known_text + (missed_table.group(1) if missed_table else "")

units = sorted({u for u, _ in lines_hit} | {k[0] for k in arms})
table = []
uncovered = []
for unit in units:
    line_total = line_covered = 0
    for (u, path), numbers in sorted(lines_hit.items()):
        if u != unit:
            continue
        for number, count in sorted(numbers.items()):
            line_total += 1
            if count:
                line_covered += 1
            else:
                uncovered.append("%s:%d line" % (path, number))
    arm_total = arm_covered = 0
    for (u, path, number, column, arm), count in sorted(arms.items()):
        if u != unit:
            continue
        arm_total += 1
        if count:
            arm_covered += 1
        else:
            uncovered.append("%s:%d:%d branch %s" % (path, number, column, arm))
    line_pct = 100.0 * line_covered / line_total if line_total else 100.0
    arm_pct = 100.0 * arm_covered / arm_total if arm_total else 100.0
    table.append((unit, line_covered, line_total, line_pct, arm_covered, arm_total, arm_pct))
    if (line_pct < LINE_LIMIT or arm_pct < BRANCH_LIMIT) and ("unit ``%s``" % unit) not in known_text:
        errors.append("unit %s below %.0f%% of lines or %.0f%% of branches" % (unit, LINE_LIMIT, BRANCH_LIMIT))

# cover points without a hit must be known issues
missed = []
for name, count in sorted(user.items()):
    if count == 0:
        known = ("``%s``" % name) in point_text
        missed.append((name, known))
        if not known:
            errors.append("cover point %s has no hit" % name)

report = ["tests merged: %d" % len(files), "",
          "%-10s %17s %8s %17s %8s" % ("unit", "lines", "", "branches", "")]
for unit, lc, lt, lp, bc, bt, bp in table:
    report.append("%-10s %8d of %5d %7.1f%% %8d of %5d %7.1f%%" % (unit, lc, lt, lp, bc, bt, bp))
report += ["", "cover points: %d, %d without a hit" % (len(user), len(missed)),
           "hits per instance: outside the dies (unit testbenches), then each die and its channels"]


def by_instance(name):
    # instances outside the dies first, then each die and its channels
    def key(where):
        return [] if where == "other" else [int(t) if t.isdigit() else t for t in where.split()]
    return ", ".join("%s: %d" % (where, user_at[name][where]) for where in sorted(user_at[name], key=key))


for name, count in sorted(user.items()):
    report.append("%10d  %s%s" % (count, name, "  (known issue)" if count == 0 and ("``%s``" % name) in point_text else ""))
    report.append("%10s  %s" % ("", by_instance(name)))
with open(os.path.join(out, "report.txt"), "w") as handle:
    handle.write("\n".join(report) + "\n")
with open(os.path.join(out, "points.txt"), "w") as handle:
    for name, count in sorted(user.items()):
        handle.write("%s %d %s [%s]\n" % (name, count, " ".join(sorted(hit_by[name])), by_instance(name)))
with open(os.path.join(out, "uncovered.txt"), "w") as handle:
    handle.write("\n".join(uncovered) + "\n")
print("\n".join(report))
for error in errors:
    print("FAIL " + error)
print("coverage " + ("failed" if errors else "passed"))
sys.exit(1 if errors else 0)
