#!/usr/bin/env python3
"""Line and branch coverage of rtl/ per unit from a merged lcov file, and the
hits of the test plan's cover points from the test step's logs."""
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


def flatten(path):
    """Source files of a file list, with its nested lists expanded."""
    files = []
    folder = os.path.dirname(path)
    with open(path) as file:
        for text in file:
            words = text.split()
            if not words or words[0].startswith(("#", "//", "+")):
                continue
            if words[0] in ("-F", "-f") and len(words) > 1:
                nested = words[1] if words[0] == "-f" else os.path.join(folder, words[1])
                files += flatten(nested)
            elif not words[0].startswith("-"):
                files.append(os.path.normpath(os.path.join(folder, words[0])))
    return files


def cover_points(plan_file, uncovered_file, root, test_folder, report):
    """Counts the COVER lines of the test step's logs against the plan."""
    plan = read_reasons(plan_file, "a cover point")
    uncovered = read_reasons(uncovered_file, "an uncovered point")
    ok = True

    # The test step must have run every test of the lists
    selected = os.path.join(test_folder, "selected.txt")
    results = os.path.join(test_folder, "results.txt")
    for path in (selected, results):
        if not os.path.isfile(path):
            fail(f"{path} not found, so the cover points cannot be counted")
    listed = []
    for path in sorted(glob.glob(os.path.join(root, "dv", "lists", "*.list"))):
        with open(path) as file:
            listed += [text.split() for text in file if text.strip() and not text.lstrip().startswith("#")]
    with open(selected) as file:
        ran = {text.split()[0] for text in file if text.strip()}
    with open(results) as file:
        ended = {text.split()[1] for text in file if len(text.split()) > 1}
    absent = [words[0] for words in listed if words[0] not in ran or words[0] not in ended]
    if absent:
        print(f"coverage: {len(absent)} tests of the lists have no result in {results}, "
              f"for example {absent[0]}")
        ok = False

    # Every test whose bench holds the channel model prints a COVER block.
    # The channel model's own bench holds no RTL, so its hits say nothing
    # about the controller and are not counted.
    hits, tests = {}, {}
    pattern = re.compile(r"^COVER (\S+) (\d+)$")
    count_line = re.compile(r"^COVERS \d+$")
    models, designs = {}, {}
    no_block, no_log = [], []
    for words in listed:
        name, file_list = words[0], words[1]
        if file_list not in models:
            sources = [os.path.relpath(s, root) for s in flatten(os.path.join(root, file_list))]
            models[file_list] = any(os.path.basename(s) == "hbm3_channel_model.sv" for s in sources)
            designs[file_list] = any(s.startswith("rtl/") and not s.startswith(("rtl/pkg/", "rtl/sva/"))
                                     for s in sources)
        if not designs[file_list]:
            continue
        log = os.path.join(test_folder, name + ".log")
        if not os.path.isfile(log):
            no_log.append(name)
            continue
        block = False
        with open(log, errors="replace") as file:
            for text in file:
                if count_line.match(text.strip()):
                    block = True
                match = pattern.match(text.strip())
                if match:
                    block = True
                    point = match.group(1)
                    hits[point] = hits.get(point, 0) + int(match.group(2))
                    tests.setdefault(point, set()).add(name)
        if models[file_list] and not block:
            no_block.append(name)
    for names, what in ((no_log, "have no log"), (no_block, "have a log without COVER lines")):
        if names:
            shown = " ".join(names[:10]) + (" ..." if len(names) > 10 else "")
            print(f"coverage: {len(names)} tests of the lists {what}: {shown}")
            ok = False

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
    with open(report, "w") as file:
        file.write("\n".join(rows) + "\n")
    print(f"coverage: {len(plan) - len(missed)} of {len(plan)} cover points hit in the "
          f"test step's logs, {len(missed) - len(failed)} listed as uncovered (report {report})")
    if failed:
        print(f"coverage: cover points never hit: {' '.join(failed)}")
        ok = False
    return ok


def line_coverage(info, exclusion_file, root, report):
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
    ok = True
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
    return ok


def main():
    usage = ("usage: coverage_report.py lines INFO EXCLUSIONS ROOT REPORT\n"
             "       coverage_report.py points PLAN UNCOVERED ROOT TEST_FOLDER REPORT")
    if len(sys.argv) != 6 + (sys.argv[1:2] == ["points"]) or sys.argv[1] not in ("lines", "points"):
        fail(usage)
    if sys.argv[1] == "lines":
        ok = line_coverage(*sys.argv[2:6])
    else:
        ok = cover_points(*sys.argv[2:7])
    if not ok:
        sys.exit(1)


if __name__ == "__main__":
    main()
