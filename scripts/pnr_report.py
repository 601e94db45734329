#!/usr/bin/env python3
"""usage: pnr_report.py LAYOUT_DIR [LAYOUT_DIR ...]"""
import re
import sys
from pathlib import Path


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    return path.read_text(errors="replace")


def match(pattern, text, where, flags=re.M):
    found = re.search(pattern, text, flags)
    if not found:
        raise Missing(f"no line '{pattern}' in {where}")
    return found


def seconds(elapsed):
    total = 0.0
    for part in elapsed.split(":"):
        total = total * 60 + float(part)
    return total


def stage_figures(folder):
    """wall time and peak memory of each step, from the time command of the flow's step logs"""
    logs = sorted((folder / "logs").glob("*.log"))
    stages = []
    for path in logs:
        found = re.findall(r"Elapsed time: (\S+)\[h:\]min:sec\..*Peak memory: (\d+)KB", read(path))
        if found:
            wall = sum(seconds(elapsed) for elapsed, _ in found)
            peak = max(int(memory) for _, memory in found)
            stages.append((path.stem, wall, peak))
    if not stages:
        raise Missing(f"no timed step log in {folder / 'logs'}")
    return stages


def corner_figures(folder):
    path = folder / "reports" / "6_corners.rpt"
    text = read(path)
    figures = {}
    figures["parasitics"] = match(r"^parasitics extracted (\S+)$", text, path).group(1)
    failed = re.search(r"^hold_groups_failed (.*)$", text, re.M)
    if failed:
        raise Missing(f"hold buffers not traced in {path}: {failed.group(1)}")
    figures["hold_buffers"] = int(match(r"^hold_buffers (\d+) ", text, path).group(1))
    figures["hold_from_ports"] = int(match(r"^hold_endpoints_from_ports (\d+)$", text, path).group(1))
    figures["hold_endpoints"] = int(match(r"^hold_endpoints (\d+)$", text, path).group(1))
    figures["hold_groups"] = [
        (int(depth), int(count), prefix)
        for depth, count, prefix in re.findall(r"^hold_group (\d) (\d+) (\S+)$", text, re.M)
    ]
    if figures["hold_buffers"] and not figures["hold_groups"]:
        raise Missing(f"hold buffers without endpoint groups in {path}")
    figures["die"] = match(r"^die (\S+ x \S+) um$", text, path).group(1)
    for key in ("die_area", "core_area", "cell_area", "macro_area"):
        figures[key] = float(match(rf"^{key} (\S+) um2$", text, path).group(1))
    for key in ("cells", "macros"):
        figures[key] = int(match(rf"^{key} (\d+)$", text, path).group(1))
    figures["utilization"] = float(match(r"^utilization (\S+) %$", text, path).group(1))
    for net in ("VDD", "VSS"):
        figures["grid", net] = match(rf"^power_grid {net} (\S+)$", text, path).group(1)

    corners = re.findall(r"^(\S+) setup worst_slack", text, re.M)
    if not corners:
        raise Missing(f"no corner in {path}")
    figures["corners"] = corners
    for corner in corners:
        for check in ("setup", "hold"):
            line = match(rf"^{corner} {check} worst_slack (\S+) total_negative_slack (\S+) ns$", text, path)
            figures[corner, check] = (float(line.group(1)), float(line.group(2)))
        for check in ("recovery", "removal"):
            line = match(rf"^{corner} {check} (?:worst_slack (\S+) ns|(no_paths))$", text, path)
            if line.group(2):
                raise Missing(f"{corner} {check} has no timed path in {path}")
            figures[corner, check] = float(line.group(1))
        skew = match(rf"^clock_skew {corner}\n(?:.*\n)*?^\s*(\S+) setup skew", text, path)
        figures[corner, "skew"] = float(skew.group(1))
        power = match(rf"^power {corner}\n(?:.*\n)*?^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", text, path)
        figures[corner, "power"] = float(power.group(4))
    return figures


def route_figures(folder):
    figures = {}
    drc_path = folder / "reports" / "5_route_drc.rpt"
    figures["drc"] = len(re.findall(r"^\s*violation type", read(drc_path), re.M))

    log_path = folder / "logs" / "5_2_route.log"
    log = read(log_path)
    antenna = re.findall(r"\[INFO ANT-0002\] Found (\d+) net violations", log)
    if not antenna:
        raise Missing(f"no antenna check in {log_path}")
    figures["antenna"] = int(antenna[-1])
    if "Design has unrouted nets" in log:
        figures["unrouted"] = "yes"
    else:
        figures["unrouted"] = "none"
    return figures


def summarize(folder):
    figures = corner_figures(folder)
    figures.update(route_figures(folder))
    stages = stage_figures(folder)
    lines = [
        f"layout {folder}",
        f"die {figures['die']} um, {figures['die_area'] / 1e6:.2f} mm2, core {figures['core_area'] / 1e6:.2f} mm2",
        f"cells {figures['cells']}, {figures['cell_area'] / 1e6:.2f} mm2",
        f"macros {figures['macros']}, {figures['macro_area'] / 1e6:.2f} mm2",
        f"utilization {figures['utilization']:.1f} %",
        f"router DRC violations {figures['drc']}, antenna violations {figures['antenna']}, "
        f"unrouted nets {figures['unrouted']}",
        f"power grid VDD {figures['grid', 'VDD']}, VSS {figures['grid', 'VSS']}",
        f"timing on parasitics extracted from the routed layout ({figures['parasitics']})",
        "",
        "corner  check     worst ns  total ns",
    ]
    failures = []
    for corner in figures["corners"]:
        for check in ("setup", "hold"):
            worst, total = figures[corner, check]
            lines.append(f"{corner:7} {check:8} {worst:9.3f} {total:9.3f}")
            if worst < 0:
                failures.append(f"{corner} {check} slack {worst:.3f} ns")
        for check in ("recovery", "removal"):
            lines.append(f"{corner:7} {check:8} {figures[corner, check]:9.3f}")
    lines.append("")
    for corner in figures["corners"]:
        lines.append(f"clock skew {corner} {figures[corner, 'skew']:.3f} ns")
    for corner in figures["corners"]:
        lines.append(f"power {corner} {figures[corner, 'power'] * 1e3:.1f} mW")
    lines += [
        "",
        f"hold buffers {figures['hold_buffers']}, endpoints behind them {figures['hold_endpoints']}, "
        f"of which behind a buffer at an input port {figures['hold_from_ports']}",
        "hold-buffered endpoints by instance path, largest groups at each depth",
    ]
    for depth, count, prefix in figures["hold_groups"]:
        lines.append(f"  {depth} {count:7d}  {prefix}")
    lines += ["", "step                       wall s   peak MB"]
    for stage, wall, peak in stages:
        lines.append(f"{stage:24} {wall:8.0f} {peak / 1024:9.0f}")
    lines.append(f"{'all steps':24} {sum(wall for _, wall, _ in stages):8.0f} "
                 f"{max(peak for _, _, peak in stages) / 1024:9.0f}")
    if figures["drc"]:
        failures.append(f"{figures['drc']} router DRC violations")
    if figures["antenna"]:
        failures.append(f"{figures['antenna']} antenna violations")
    for net in ("VDD", "VSS"):
        if figures["grid", net] != "connected":
            failures.append(f"power grid {net} {figures['grid', net]}")
    if figures["unrouted"] != "none":
        failures.append("unrouted nets")
    lines.append("")
    lines += [f"FAIL {failure}" for failure in failures] or ["PASS"]
    return lines, not failures


def main(folders):
    passed = True
    for folder in map(Path, folders):
        try:
            lines, ok = summarize(folder)
        except Missing as error:
            lines, ok = [f"layout {folder}", f"FAIL {error}"], False
        passed &= ok
        text = "\n".join(lines) + "\n"
        print(text)
        if folder.is_dir():
            (folder / "summary.txt").write_text(text)
    return 0 if passed else 1


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit(__doc__)
    sys.exit(main(sys.argv[1:]))
