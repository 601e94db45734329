#!/usr/bin/env bash
# drc.sh GDS TOP OUT_DIR: the kit's KLayout DRC deck on one routed layout
set -u
gds=$(realpath "$1")
top=$2
out=$(realpath -m "$3")
: "${PDK_ROOT:?PDK_ROOT must name the folder that holds ihp-sg13g2}"
deck=$PDK_ROOT/ihp-sg13g2/libs.tech/klayout/tech/drc/run_drc.py
[ -f "$gds" ] || { echo "FAIL no layout at $gds"; exit 1; }
[ -f "$deck" ] || { echo "FAIL no DRC deck at $deck"; exit 1; }

rm -rf "$out"
mkdir -p "$out"

# the flow draws the shapes of the block's own pins on the pin datatype (2) only, where the deck does not
# count them as metal, so they are copied to the drawing datatype (0) of each metal layer
python3 - "$gds" "$out/$top.gds" <<'PY'
import sys
import klayout.db as db
metals = (8, 10, 30, 50, 67, 126, 134)
layout = db.Layout()
layout.read(sys.argv[1])
copied = 0
for index in list(layout.layer_indexes()):
    info = layout.get_info(index)
    if info.layer not in metals or info.datatype != 2:
        continue
    target = layout.layer(info.layer, 0)
    for cell in layout.each_cell():
        cell.shapes(target).insert(cell.shapes(index))
    copied += 1
layout.write(sys.argv[2])
print(f"pin layers copied to drawing: {copied}")
PY

# Above one part the deck runs each of its tables apart, and each reads the whole layout again, which took
# about 20 minutes a table on MS. One part reads it once, and KLayout runs the rules on several threads.
start=$(date +%s)
python3 "$deck" --path="$out/$top.gds" --topcell="$top" --run_dir="$out" --mp="${DRC_CORES:-1}" \
  --disable_extra_rules --no_density >"$out/drc.log" 2>&1
echo "drc_wall_s $(($(date +%s) - start))" | tee "$out/wall.txt"

python3 - "$out" <<'PY'
import sys
import xml.etree.ElementTree as tree
from pathlib import Path
databases = sorted(Path(sys.argv[1]).glob("*.lyrdb"))
if not databases:
    sys.exit("FAIL no DRC result database")
counts = {}
for database in databases:
    for item in tree.parse(database).getroot().iter("item"):
        rule = item.findtext("category").strip("'")
        counts[rule] = counts.get(rule, 0) + 1
lines = [f"{count:8d}  {rule}" for rule, count in sorted(counts.items())]
lines.append(f"violations {sum(counts.values())}")
print("\n".join(lines))
(Path(sys.argv[1]) / "summary.txt").write_text("\n".join(lines) + "\n")
sys.exit(1 if counts else 0)
PY
result=$?

# the deck exits with 1 on violations too, so only its closing line tells that it ran to the end
if ! grep -q "KLayout DRC Check \(Passed\|Failed\)" "$out/drc.log"; then
  tail -n 20 "$out/drc.log"
  echo "FAIL the DRC run did not finish, log in $out/drc.log"
  exit 1
fi
exit $result
