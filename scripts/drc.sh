#!/usr/bin/env bash
# drc.sh GDS TOP OUT_DIR: the kit's KLayout DRC deck on one routed layout, its tables split over parallel parts
# DRC_CORES (6) sets the parts that run at once, DRC_PARTS (DRC_CORES) how many parts the tables are dealt to,
# DRC_MEM_GB (22) the memory that the running parts may hold together, DRC_PART_MEM_GB (8 times the layout's
# file size, 1 at least) the memory set aside for each running part, DRC_TIME_LIMIT_S (0, none) the wall time
# after which a part is stopped, and DRC_RUN_MODE (deep) the deck's run mode
set -u
gds=$(realpath "$1")
top=$2
out=$(realpath -m "$3")
: "${PDK_ROOT:?PDK_ROOT must name the folder that holds ihp-sg13g2}"
drc_dir=$PDK_ROOT/ihp-sg13g2/libs.tech/klayout/tech/drc
[ -f "$gds" ] || { echo "FAIL no layout at $gds"; exit 1; }
[ -f "$drc_dir/run_drc.py" ] || { echo "FAIL no DRC deck at $drc_dir"; exit 1; }
[ -x /usr/bin/time ] || { echo "FAIL /usr/bin/time is needed for the wall time and memory of each part"; exit 1; }

rm -rf "$out"
mkdir -p "$out"

# The flow draws the block's pins on the pin datatype (2) and on the drawing datatype (0) of each metal, so
# no shape is added. The deck's Pin rules flag a pin shape without drawing below it.

# The router's vias are flattened into the top and each run of abutting fill cells goes into one cell, which
# leaves every shape where it was and takes the top from millions of instances to a few hundred thousand.
# The deck took a fifth less processor time on a sample of the layout that way. Markers inside a fill run
# count once for each distinct run. DRC_PREPARE=0 hands the layout to the deck as it is.
export DRC_START_S=$(date +%s)
checked=$gds
if [ "${DRC_PREPARE:-1}" = 1 ]; then
  checked=$out/$top.gds
  if ! /usr/bin/time -f "prepare_time %e %M" -o "$out/prepare_time.txt" \
      python3 - "$gds" "$top" "$checked" >"$out/prepare.log" 2>&1 <<'PY'
import re
import sys
import time
from collections import defaultdict

import klayout.db as db

source, top_name, target = sys.argv[1:4]
start = time.time()
layout = db.Layout()
layout.read(source)
top = layout.cell(top_name)
top_index = top.cell_index()
read_s = time.time() - start

# the router's via cells and the fill cells, where the top alone places them
boundary = layout.find_layer(189, 4)
vias = {}
fills = {}
for cell in layout.each_cell():
    if cell.child_instances() or list(cell.each_parent_cell()) != [top_index]:
        continue
    if cell.name.startswith("VIA_"):
        vias[cell.cell_index()] = [(index, cell.shapes(index)) for index in layout.layer_indexes()
                                   if not cell.shapes(index).is_empty()]
    elif re.fullmatch(r"sg13g2_fill_\d+", cell.name) and boundary is not None:
        outline = cell.bbox_per_layer(boundary)
        if not outline.empty():
            fills[cell.cell_index()] = outline.width()

rows = defaultdict(list)
flattened = 0
for instance in top.each_inst():
    index = instance.cell_index
    if index in vias:
        for trans in instance.cell_inst.each_trans():
            move = db.ICplxTrans(trans)
            for layer, shapes in vias[index]:
                top.shapes(layer).insert(shapes, move)
        flattened += 1
    elif index in fills and not instance.is_regular_array():
        trans = instance.trans
        rows[(trans.disp.y, trans.rot, trans.is_mirror())].append((trans.disp.x, index))
layout.delete_cells(list(vias))

# abutting fill cells of a row go into one cell for each distinct run
copies = {}
for index in fills:
    copy = layout.create_cell(layout.cell(index).name + "_run")
    copy.copy_shapes(layout.cell(index))
    copies[index] = copy.cell_index()
run_cells = {}
placements = []
for (y, rotation, mirror), members in rows.items():
    members.sort()
    run = []
    for x, index in members + [(None, None)]:
        if run and (x is None or run[-1][0] + fills[run[-1][1]] != x):
            origin = run[0][0]
            key = (rotation, mirror, tuple((member_x - origin, member) for member_x, member in run))
            if key not in run_cells:
                cell = layout.create_cell(f"FILL_RUN_{len(run_cells)}")
                for member_x, member in run:
                    cell.insert(db.CellInstArray(copies[member], db.Trans(rotation, mirror, member_x - origin, 0)))
                run_cells[key] = cell.cell_index()
            placements.append(db.CellInstArray(run_cells[key], db.Trans(db.Vector(origin, y))))
            run = []
        if x is not None:
            run.append((x, index))
for index, copy in copies.items():
    name = layout.cell(index).name
    layout.delete_cell(index)
    layout.cell(copy).name = name
for placement in placements:
    top.insert(placement)

layout.write(target)
print(f"prepare read_s {read_s:.0f} vias_flattened {flattened} fill_runs {len(placements)} "
      f"top_instances {top.child_instances()} wall_s {time.time() - start:.0f}")
PY
  then
    tail -n 20 "$out/prepare.log"
    echo "FAIL the layout could not be prepared for the deck, log in $out/prepare.log"
    exit 1
  fi
fi

python3 - "$checked" "$top" "$out" "$drc_dir" <<'PY'
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as tree
from pathlib import Path

gds, top, out, drc_dir = sys.argv[1], sys.argv[2], Path(sys.argv[3]), Path(sys.argv[4])
cores = int(os.environ.get("DRC_CORES", "6"))
parts = int(os.environ.get("DRC_PARTS", str(cores)))
mem_bound_mb = float(os.environ.get("DRC_MEM_GB", "22")) * 1024
# a part of the deck held about 6 times the file size after reading the layers, and a part with the
# connectivity derivations 21 times
part_mem_mb = float(os.environ.get("DRC_PART_MEM_GB", max(1.0, 8 * os.path.getsize(gds) / 1024**3))) * 1024
time_limit = float(os.environ.get("DRC_TIME_LIMIT_S", "0"))
run_mode = os.environ.get("DRC_RUN_MODE", "deep")

# tables as the deck's own driver lists them for a full run: every rule file of these groups
tables = []
for group in ("feol", "beol", "forbidden", "geometry", "pin"):
    for rule_file in sorted((drc_dir / "rule_decks" / group).glob("*.drc")):
        fields = rule_file.stem.split("_")
        tables.append("_".join(fields[2:]) if len(fields) >= 3 else rule_file.stem)
if not tables:
    sys.exit(f"FAIL no rule tables under {drc_dir}/rule_decks")

# relative cost of each table, seconds on one core on a 0.25 mm2 window of a routed IHP SG13G2 block;
# a table of a later kit that is not listed still runs, with a small cost
cost = {
    "offgrid": 320, "angle": 250, "cont": 140, "metal1": 100, "metaln": 80, "activ": 50, "psd": 25,
    "nwell": 30, "latchup": 25, "gatpoly": 23, "vian": 18, "pin": 13, "nbulay": 11, "pad": 10, "via1": 9,
}



def deal(count):
    # longest first, each to the lightest part
    bins = [[0.0, []] for _ in range(min(count, len(tables)))]
    for table in sorted(tables, key=lambda name: -cost.get(name, 3)):
        lightest = min(bins, key=lambda entry: entry[0])
        lightest[0] += cost.get(table, 3)
        lightest[1].append(table)
    return sorted((entry for entry in bins if entry[1]), key=lambda entry: -entry[0])


# The deck's driver names a part's files after its tables, so a part holds no more than a file name allows.
bins = deal(parts)
while max(len("_".join(entry[1])) for entry in bins) > 150:
    parts += 1
    bins = deal(parts)


def rss_mb(pid):
    # resident memory of a process and all its descendants
    total = 0.0
    stack = [pid]
    while stack:
        current = stack.pop()
        try:
            with open(f"/proc/{current}/status") as handle:
                for line in handle:
                    if line.startswith("VmRSS:"):
                        total += int(line.split()[1]) / 1024
            with open(f"/proc/{current}/task/{current}/children") as handle:
                stack.extend(int(child) for child in handle.read().split())
        except OSError:
            pass
    return total


def stop(job):
    try:
        os.killpg(job["process"].pid, 9)
    except ProcessLookupError:
        pass


def available_mb():
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 1024
    return 0.0


jobs = []
for index, (_, part_tables) in enumerate(bins):
    part_dir = out / f"part{index}"
    part_dir.mkdir(parents=True)
    command = ["/usr/bin/time", "-f", "%e %M", "-o", str(part_dir / "time.txt"), "python3",
               str(drc_dir / "run_drc.py"), f"--path={gds}", f"--topcell={top}", f"--run_dir={part_dir}",
               f"--run_mode={run_mode}", "--density_thr=1", "--disable_extra_rules", "--no_density"]
    command += [f"--table={table}" for table in part_tables]
    jobs.append({"name": f"part{index}", "dir": part_dir, "tables": part_tables, "command": command,
                 "process": None, "start": None, "wall": None, "peak": 0.0, "killed": "", "alone": False,
                 "restarts": 0})

start = time.time()
next_start = start
waiting = list(jobs)
running = []
while waiting or running:
    for job in list(running):
        job["peak"] = max(job["peak"], rss_mb(job["process"].pid))
        if job["process"].poll() is not None:
            job["wall"] = time.time() - job["start"]
            running.remove(job)
            print(f"{job['name']} ended after {job['wall']:.0f} s", flush=True)
        elif time_limit and time.time() - job["start"] > time_limit:
            job["killed"] = f"stopped at the {time_limit:.0f} s limit"
            stop(job)

    # Above the bound the latest part is stopped and queued again, to run alone once the others are done.
    held = sum(rss_mb(job["process"].pid) for job in running)
    if held > mem_bound_mb and len(running) > 1:
        job = running.pop()
        stop(job)
        job["process"].wait()
        print(f"{job['name']} stopped at {held:.0f} MB held together, queued to run alone", flush=True)
        job["alone"] = True
        job["restarts"] += 1
        waiting.append(job)

    # parts start 20 s apart, so that the memory a part takes while it reads is seen before the next starts
    ready = waiting and len(running) < cores and time.time() >= next_start
    if ready and waiting[0]["alone"]:
        ready = not running
    elif ready:
        reserved = part_mem_mb * (len(running) + 1)
        ready = not running or (reserved <= mem_bound_mb and available_mb() > part_mem_mb)
    if ready:
        job = waiting.pop(0)
        for stale in job["dir"].iterdir():
            stale.unlink()
        log = open(job["dir"] / "drc.log", "w")
        job["process"] = subprocess.Popen(job["command"], stdout=log, stderr=subprocess.STDOUT,
                                          start_new_session=True)
        job["start"] = time.time()
        job["peak"] = 0.0
        running.append(job)
        next_start = job["start"] + 20
        print(f"{job['name']} started: {' '.join(job['tables'])}", flush=True)
    time.sleep(2)
total_wall = time.time() - float(os.environ.get("DRC_START_S", start))

# every part must leave its closing line and exactly one result database
counts = {}
failures = []
lines = ["part     wall_s  peak_MB  violations  restarts  tables"]
prepared = out / "prepare_time.txt"
if prepared.exists():
    fields = prepared.read_text().split()
    lines.append(f"prepare  {float(fields[-2]):6.0f} {int(fields[-1]) / 1024:8.0f}")
for job in jobs:
    log = (job["dir"] / "drc.log").read_text(errors="replace")
    databases = sorted(job["dir"].glob("*.lyrdb"))
    measured = (job["dir"] / "time.txt").read_text().split() if (job["dir"] / "time.txt").exists() else []
    if len(measured) >= 2 and re.fullmatch(r"[0-9.]+", measured[-2]) and measured[-1].isdigit():
        job["wall"] = float(measured[-2])
        job["peak"] = max(job["peak"], int(measured[-1]) / 1024)
    part_count = 0
    if job["killed"]:
        failures.append(f"{job['name']} {job['killed']}")
    elif not re.search(r"KLayout DRC Check (Passed|Failed)", log):
        failures.append(f"{job['name']} did not finish, log in {job['dir']}/drc.log")
    elif len(databases) != 1:
        failures.append(f"{job['name']} left {len(databases)} result databases, not one")
    else:
        for item in tree.parse(databases[0]).getroot().iter("item"):
            rule = (item.findtext("category") or "").strip("'")
            counts[rule] = counts.get(rule, 0) + 1
            part_count += 1
    wall = f"{job['wall']:.0f}" if job["wall"] is not None else "-"
    lines.append(f"{job['name']:8s} {wall:>6s} {job['peak']:8.0f} {part_count:11d} {job['restarts']:9d}  "
                 f"{' '.join(job['tables'])}")

lines.append("")
lines += [f"{count:8d}  {rule}" for rule, count in sorted(counts.items())]
lines.append(f"violations {sum(counts.values())}")
lines.append(f"drc_wall_s {total_wall:.0f}")
lines += [f"FAIL {failure}" for failure in failures]
print("\n".join(lines))
(out / "summary.txt").write_text("\n".join(lines) + "\n")
sys.exit(1 if counts or failures else 0)
PY
