#!/usr/bin/env python3
"""Line and branch coverage of rtl/ per unit from a merged lcov file, and the
hits of the test plan's cover points from the test logs."""
import fnmatch
import glob
import os
import re
import sys

REQUIRED = 90.0
KNOWN = ("TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH")


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


def read_exclusions(path):
    rules = []
    with open(path) as file:
        for number, text in enumerate(file, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 1)
            if len(words) < 2 or len(words[1].split()) < 3:
                fail(f"{path}:{number}: an exclusion needs a written reason")
            pattern, _, span = words[0].partition(":")
            first, _, last = span.partition("-")
            try:
                lines = (int(first), int(last or first)) if span else None
            except ValueError:
                fail(f"{path}:{number}: cannot parse line span '{span}'")
            rules.append([pattern, lines, words[1], 0])
    return rules


def read_info(path, root):
    lines, branches = {}, {}
    source = None
    with open(path) as file:
        for number, text in enumerate(file, 1):
            text = text.strip()
            key, _, value = text.partition(":")
            try:
                if key == "SF":
                    full = os.path.normpath(os.path.join(root, value))
                    source = os.path.relpath(full, root)
                elif key == "DA":
                    line, count = value.split(",")[:2]
                    spot = (source, int(line))
                    lines[spot] = lines.get(spot, 0) + int(count)
                elif key == "BRDA":
                    # Arms are counted once per line and kind, over every instance
                    line, _, kind, count = value.split(",")
                    if kind != "block":
                        spot = (source, int(line), kind)
                        hits = 0 if count == "-" else int(count)
                        branches[spot] = branches.get(spot, 0) + hits
                elif text == "end_of_record":
                    source = None
                elif key not in KNOWN:
                    raise ValueError
            except (ValueError, TypeError):
                fail(f"{path}:{number}: cannot parse '{text}'")
    return lines, branches


def excluded(rules, source, line):
    for rule in rules:
        pattern, span = rule[0], rule[1]
        if fnmatch.fnmatch(source, pattern) and (span is None or span[0] <= line <= span[1]):
            rule[3] += 1
            return True
    return False


def unit_of(source):
    folder = source.split("/")[1]
    name = os.path.basename(source)
    if folder == "cfg":
        return "recfg" if name.startswith("chw_recfg") else "csr"
    return folder


def read_reasons(path, what):
    entries = {}
    with open(path) as file:
        for number, text in enumerate(file, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 1)
            if len(words) < 2 or len(words[1].split()) < 3:
                fail(f"{path}:{number}: {what} needs a written reason")
            entries[words[0]] = words[1]
    return entries


def cover_points(plan_file, uncovered_file, logs):
    """Prints every planned point with its hits; returns False on a miss."""
    plan = read_reasons(plan_file, "a cover point")
    uncovered = read_reasons(uncovered_file, "an uncovered point")
    hits, tests = {}, {}
    pattern = re.compile(r"^COVER (\S+) (\d+)$")
    for log in logs:
        with open(log, errors="replace") as file:
            for text in file:
                match = pattern.match(text.strip())
                if match:
                    name = match.group(1)
                    hits[name] = hits.get(name, 0) + int(match.group(2))
                    tests.setdefault(name, set()).add(log)
    ok = True
    rows = ["cover point                          hits     tests"]
    for name in plan:
        rows.append(f"{name:<36} {hits.get(name, 0):<8} {len(tests.get(name, ()))}")
    missed = [name for name in plan if hits.get(name, 0) == 0]
    for name in uncovered:
        if name not in plan:
            print(f"coverage: uncovered point {name} is not in the plan")
            ok = False
        elif name not in missed:
            print(f"coverage: uncovered point {name} was hit, remove its entry")
            ok = False
    failed = [name for name in missed if name not in uncovered]
    print("\n".join(rows))
    print(f"coverage: {len(plan) - len(missed)} of {len(plan)} cover points hit, "
          f"{len(missed) - len(failed)} listed as uncovered")
    if failed:
        print(f"coverage: cover points never hit: {' '.join(failed)}")
        ok = False
    return ok, rows


def main():
    info, exclusion_file, root, report = sys.argv[1:5]
    cover_ok, cover_rows = True, []
    if len(sys.argv) > 5:
        plan_file, uncovered_file, log_folder = sys.argv[5:8]
        logs = sorted(glob.glob(os.path.join(log_folder, "*.log")))
        cover_ok, cover_rows = cover_points(plan_file, uncovered_file, logs)
    if not os.path.isfile(info):
        fail(f"{info} not found")
    rules = read_exclusions(exclusion_file)
    lines, branches = read_info(info, root)
    totals = {}
    per_file = {}
    for kind, points in (("line", lines), ("branch", branches)):
        for spot, count in points.items():
            source, line = spot[0], spot[1]
            if not source.startswith("rtl/") or excluded(rules, source, line):
                continue
            for name in (unit_of(source), "total"):
                hit, all_points = totals.get((name, kind), (0, 0))
                totals[(name, kind)] = (hit + (count > 0), all_points + 1)
            hit, all_points = per_file.get((source, kind), (0, 0))
            per_file[(source, kind)] = (hit + (count > 0), all_points + 1)
    if not totals:
        fail("no RTL line found in the coverage data")
    def percent(name, kind):
        hit, all_points = totals.get((name, kind), (0, 0))
        return 100.0 * hit / all_points if all_points else 0.0, hit, all_points

    units = sorted({name for name, _ in totals if name != "total"}) + ["total"]
    rows = ["unit        lines                 branches"]
    for name in units:
        line = percent(name, "line")
        branch = percent(name, "branch")
        rows.append(f"{name:<10} {line[0]:6.1f}% {line[1]:6}/{line[2]:<6} "
                    f"{branch[0]:6.1f}% {branch[1]:6}/{branch[2]:<6}")
    with open(report, "w") as file:
        file.write("\n".join(rows) + "\n\nfile lines branches\n")
        for source in sorted({source for source, _ in per_file}):
            line = per_file.get((source, "line"), (0, 0))
            branch = per_file.get((source, "branch"), (0, 0))
            file.write(f"{source} {line[0]}/{line[1]} {branch[0]}/{branch[1]}\n")
        file.write("\n" + "\n".join(cover_rows) + "\n")
    print("\n".join(rows))

    # Every module of rtl/ outside the checkers must have been built. The
    # dependency files of the builds name every source that was read.
    counted = set()
    for deps in glob.glob(os.path.join(os.path.dirname(info), "deps", "*.d")):
        with open(deps) as file:
            for word in file.read().split():
                if word.endswith(".sv"):
                    counted.add(os.path.relpath(os.path.normpath(os.path.join(root, word)), root))
    if not counted:
        fail("no dependency file of a coverage build found")
    missing = []
    for path in sorted(glob.glob(os.path.join(root, "rtl", "**", "*.sv"), recursive=True)):
        source = os.path.relpath(path, root)
        if source.startswith("rtl/sva/") or source in counted:
            continue
        with open(path) as file:
            if re.search(r"^\s*module\b", file.read(), re.M):
                missing.append(source)

    # Every check is reported before the exit status is set
    ok = cover_ok
    if missing:
        print(f"coverage: modules with no coverage data: {' '.join(missing)}")
        ok = False
    unused = [rule[0] for rule in rules if rule[3] == 0]
    if unused:
        print(f"coverage: exclusions that match no point: {' '.join(unused)}")
        ok = False
    line, branch = percent("total", "line")[0], percent("total", "branch")[0]
    if line < REQUIRED or branch < REQUIRED:
        print(f"coverage: {line:.1f}% of lines and {branch:.1f}% of branches, "
              f"below the required {REQUIRED:.0f}% (report {report})")
        ok = False
    else:
        print(f"coverage: {line:.1f}% of lines and {branch:.1f}% of branches (report {report})")
    if not ok:
        sys.exit(1)


if __name__ == "__main__":
    main()
