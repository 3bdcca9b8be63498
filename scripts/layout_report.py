#!/usr/bin/env python3
"""Sign-off table of each layout run folder."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# Both figures are printed to 0.1 ps, one from the tree and one from the
# written constraints
LATENCY_TOLERANCE = 0.2


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    figures = {}
    patterns = [
        (re.compile(r"^cells (\d+)$"), lambda m: {"cells": int(m[1])}),
        (re.compile(r"^area_um2 ([\d.]+)$"), lambda m: {"area": float(m[1])}),
        (re.compile(r"^utilization_pct ([\d.]+)$"), lambda m: {"utilization": float(m[1])}),
        (re.compile(r"^unrouted_nets (\d+)$"), lambda m: {"unrouted": int(m[1])}),
        (
            re.compile(r"^corner (\w+) (setup|hold) worst_ps (-?[\d.]+) total_ps (-?[\d.]+)$"),
            lambda m: {(m[1], m[2]): (float(m[3]), float(m[4]))},
        ),
        (
            re.compile(r"^clock_tree (\w+) early_ps (-?[\d.]+) late_ps (-?[\d.]+)$"),
            lambda m: {("tree", m[1]): (float(m[2]), float(m[3]))},
        ),
        (
            re.compile(r"^port_clock (\w+) (early|late)_ps (-?[\d.]+)$"),
            lambda m: {("port clock", m[1], m[2]): float(m[3])},
        ),
    ]
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for pattern, take in patterns:
            match = pattern.match(line.strip())
            if match:
                figures.update(take(match))
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    needed = ["cells", "area", "utilization", "unrouted"]
    needed += [(corner, check) for corner in CORNERS for check in CHECKS]
    needed += [("tree", corner) for corner in CORNERS]
    needed += [("port clock", corner, which) for corner in CORNERS for which in ("early", "late")]
    missing = [str(key) for key in needed if key not in figures]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return figures


def read_route_violations(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return int(metrics[key])


def read_equivalence(folder):
    """Verdict of the equivalence check, whether x of the RTL was left free, and
    what else the job assumed."""
    result = folder / "result.json"
    job = folder / "job.yaml"
    for path in (result, job):
        if not path.is_file():
            raise ReportError(f"{path} is missing")
    try:
        outcome = json.loads(result.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{result}: {error}") from error
    if "verdict" not in outcome or "exit_code" not in outcome:
        raise ReportError(f"{result} has no verdict or exit code")
    text = job.read_text()
    golden_x = re.search(r"^golden_x: (\w+)$", text, re.MULTILINE)
    if not golden_x:
        raise ReportError(f"{job} has no golden_x line")
    limits_file = folder / "limits.txt"
    limits = limits_file.read_text().split("\n") if limits_file.is_file() else []
    limits = [line for line in limits if line]
    return outcome["verdict"], outcome["exit_code"], golden_x[1], limits


ELAPSED = re.compile(
    r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$"
)
STAGE_LOG = re.compile(r"^\d(_\d)?_\w+\.log$")


def read_stage_times(log_dir):
    """Wall time in seconds and peak memory in MB of each finished stage."""
    if not log_dir.is_dir():
        raise ReportError(f"{log_dir} is missing")
    stages = []
    for log in sorted(log_dir.iterdir()):
        if not STAGE_LOG.match(log.name):
            continue
        times = [ELAPSED.match(line) for line in log.read_text(errors="replace").splitlines()]
        times = [match for match in times if match]
        if len(times) != 1:
            raise ReportError(f"{log} has {len(times)} elapsed time lines, not one")
        hours, minutes, seconds, memory = times[0].groups()
        wall = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
        stages.append((log.stem, wall, int(memory) / 1024))
    if not stages:
        raise ReportError(f"{log_dir} has no stage logs")
    return stages


def minutes(seconds):
    return f"{int(seconds // 60)}:{int(seconds % 60):02d}"


def report(run):
    name = run.name
    base = Path("asap7") / name / "base"
    figures = read_signoff(run / "flow" / "reports" / base / "6_signoff.rpt")
    violations = read_route_violations(run / "flow" / "logs" / base / "5_2_route.json")
    stages = read_stage_times(run / "flow" / "logs" / base)
    verdict, exit_code, golden_x, limits = read_equivalence(run / "equiv")

    rows = [
        ("cells", f"{figures['cells']}"),
        ("area (um2)", f"{figures['area']:.1f}"),
        ("utilization", f"{figures['utilization']:.1f}%"),
    ]
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = figures[(corner, check)]
            rows.append((f"{corner} {check} worst / total (ps)", f"{worst:.1f} / {total:.1f}"))
    for corner in CORNERS:
        early, late = figures[("tree", corner)]
        rows.append((f"{corner} clock tree (ps)", f"{early:.1f} to {late:.1f}"))
        port_early = figures[("port clock", corner, "early")]
        port_late = figures[("port clock", corner, "late")]
        rows.append((f"{corner} port clock latency (ps)", f"{port_early:.1f} to {port_late:.1f}"))
    rows.append(("router DRC violations", f"{violations}"))
    rows.append(("unrouted nets", f"{figures['unrouted']}"))
    equivalence = f"{verdict.lower()}, exit {exit_code}, x of the RTL {golden_x}"
    rows.append(("equivalence", ", ".join([equivalence] + limits)))
    total = sum(wall for _, wall, _ in stages)
    peak = max(memory for _, _, memory in stages)
    rows.append(("layout wall time, peak memory", f"{minutes(total)}, {peak:.0f} MB"))

    faults = []
    for corner in CORNERS:
        for check in CHECKS:
            if figures[(corner, check)][0] < 0:
                faults.append(f"{check} at {corner}")
    # Each corner's port clock must be that corner's tree, or the port
    # delays were not counted from the registers
    for corner in CORNERS:
        tree = figures[("tree", corner)]
        port = (figures[("port clock", corner, "early")], figures[("port clock", corner, "late")])
        if any(abs(a - b) > LATENCY_TOLERANCE for a, b in zip(tree, port)):
            faults.append(f"port clock off the tree at {corner}")
    if violations:
        faults.append("router DRC violations")
    if figures["unrouted"]:
        faults.append("unrouted nets")
    if exit_code != 0:
        faults.append("equivalence not proved")

    width = max(len(label) for label, _ in rows)
    print(f"{name}")
    for label, value in rows:
        print(f"  {label:<{width}}  {value}")
    print(f"  {'result':<{width}}  {'met' if not faults else 'missed: ' + ', '.join(faults)}")
    stage_width = max(len(stage) for stage, _, _ in stages)
    print(f"  {'stage':<{stage_width}}  {'wall':>7}  {'peak MB':>7}")
    for stage, wall, memory in stages:
        print(f"  {stage:<{stage_width}}  {minutes(wall):>7}  {memory:>7.0f}")
    print()
    return not faults


def main(arguments):
    if not arguments:
        print("usage: layout_report.py RUN_FOLDER...", file=sys.stderr)
        return 2
    met = True
    for argument in arguments:
        try:
            met &= report(Path(argument))
        except ReportError as error:
            print(f"{Path(argument).name}: FAILED, {error}", file=sys.stderr)
            met = False
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
