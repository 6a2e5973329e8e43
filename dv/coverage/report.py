#!/usr/bin/env python3
# ============================================================================
# report.py : Merge coverage data and report RTL line and branch figures
# ============================================================================
# usage: report.py BUILD_DIR EXCLUDE_FILE TARGET TOP_LIST TOP_BUILD UNIT...
# Reads the verdicts and data of the instrumented test runs under BUILD_DIR and
# writes the merged data and the report to BUILD_DIR/coverage.
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

build_dir, exclude_file, target, top_list, top_build = sys.argv[1:6]
cov_dir = os.path.join(build_dir, "coverage")
units = sys.argv[6:]
target = float(target)
problems = []
notes = []


def listed(path, build=None):
    names = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] == "known-fail":
                words = words[1:]
            if build is not None:
                if words[0] != build:
                    continue
                words = words[1:]
            names.append(words[0])
    return names


def verdict_of(path, label, name):
    text = open(path).read() if os.path.exists(path) else ""
    found = re.search(r"^(PASS|KNOWN-FAIL|FAIL) %s/%s\b" % (re.escape(label), re.escape(name)),
                      text, re.M)
    return found.group(1) if found else None


# ----------------------------------------------------------------------------
# Runs and their data files
# ----------------------------------------------------------------------------

runs = []
for unit in units:
    unit_dir = os.path.join(build_dir, "unit", unit)
    for name in listed(os.path.join("dv/unit", unit, "tests.txt")):
        result = os.path.join(unit_dir, name + ".result")
        runs.append(("unit/" + unit, name, verdict_of(result, unit, name),
                     os.path.join(unit_dir, "coverage", name + ".dat")))

top_dir = os.path.join(build_dir, "top", "b" + top_build)
for name in listed(top_list, top_build):
    result = os.path.join(top_dir, name + ".result")
    runs.append(("top/" + top_build, name, verdict_of(result, "top-b" + top_build, name),
                 os.path.join(top_dir, "coverage", name + ".dat")))

data = []
for label, name, verdict, path in runs:
    present = os.path.exists(path)
    if verdict is None:
        problems.append("%s/%s: no verdict" % (label, name))
    elif verdict == "FAIL":
        problems.append("%s/%s: failed" % (label, name))
    elif verdict == "KNOWN-FAIL" and not present:
        notes.append("%s/%s: known failure, stopped before writing coverage data" % (label, name))
    elif not present:
        problems.append("%s/%s: passed but wrote no coverage data" % (label, name))
    if present:
        data.append(path)

if not data:
    print("coverage: no coverage data")
    sys.exit(1)

# ----------------------------------------------------------------------------
# Merge and annotate
# ----------------------------------------------------------------------------

os.makedirs(cov_dir, exist_ok=True)
merged = os.path.join(cov_dir, "merged.dat")
tool = subprocess.run(["verilator_coverage", "--write", merged] + data,
                      capture_output=True, text=True)
if tool.returncode != 0 or not os.path.exists(merged):
    print(tool.stdout + tool.stderr)
    print("coverage: verilator_coverage could not merge the data")
    sys.exit(1)
subprocess.run(["verilator_coverage", "--annotate", os.path.join(cov_dir, "annotate"),
                "--annotate-min", "1", merged], capture_output=True, text=True)

# ----------------------------------------------------------------------------
# Exclusions, one rule and its reason per line
# ----------------------------------------------------------------------------

rules = []
with open(exclude_file) as handle:
    for number, line in enumerate(handle, 1):
        words = line.split(None, 1)
        if not words or words[0].startswith("#"):
            continue
        if len(words) < 2 or not words[1].strip():
            problems.append("%s:%d: exclusion without a reason" % (exclude_file, number))
            continue
        pattern, _, lines = words[0].partition(":")
        low, _, high = lines.partition("-")
        rules.append([pattern, int(low or 0), int(high or low or 1 << 30), words[1].strip(), 0])

# ----------------------------------------------------------------------------
# Points of RTL files, hit when any instance of any run hit them
# ----------------------------------------------------------------------------

counts = defaultdict(int)
with open(merged) as handle:
    for line in handle:
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        source = fields.get("f", "")
        if not source.startswith("rtl/") and fields.get("t") != "user":
            continue
        point = (source, int(fields.get("l", 0)), fields.get("n", ""), fields.get("t", ""),
                 fields.get("o", ""))
        counts[point] += int(count)

totals = defaultdict(lambda: [0, 0, 0, 0])
user = [0, 0]
uncovered = []
for point, count in sorted(counts.items()):
    source, line, _, kind, comment = point
    if kind not in ("user", "line", "branch"):
        continue
    rule = next((r for r in rules if fnmatch.fnmatch(source, r[0]) and r[1] <= line <= r[2]), None)
    if rule:
        rule[4] += 1
        continue
    if kind == "user":
        user[0] += count > 0
        user[1] += 1
        if count == 0:
            uncovered.append("%s:%d cover point" % (source, line))
        continue
    column = 0 if kind == "line" else 2
    totals[source][column] += count > 0
    totals[source][column + 1] += 1
    if count == 0:
        uncovered.append("%s:%d %s %s" % (source, line, kind, comment))

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


out = []
out.append("%-28s %15s %7s %15s %7s" % ("File", "Lines hit", "%", "Branches hit", "%"))
grand = [0, 0, 0, 0]
for source in sorted(totals):
    row = totals[source]
    grand = [a + b for a, b in zip(grand, row)]
    out.append("%-28s %7d of %5d %6.1f%% %7d of %5d %6.1f%%" %
               (source, row[0], row[1], percent(row[0], row[1]), row[2], row[3],
                percent(row[2], row[3])))
line_pct = percent(grand[0], grand[1])
branch_pct = percent(grand[2], grand[3])
out.append("%-28s %7d of %5d %6.1f%% %7d of %5d %6.1f%%" %
           ("Total", grand[0], grand[1], line_pct, grand[2], grand[3], branch_pct))
out.append("Cover points: %d of %d hit" % (user[0], user[1]))
for rule in rules:
    out.append("Excluded %d points by %s:%d-%d (%s)" % (rule[4], rule[0], rule[1], rule[2],
                                                        rule[3]))
out.append("Runs: %d data files merged from %d listed tests" % (len(data), len(runs)))
out += notes

if grand[1] == 0 or grand[3] == 0:
    problems.append("no RTL line or branch points in the data")
if line_pct < target or branch_pct < target:
    problems.append("lines %.1f%% and branches %.1f%% against a target of %.0f%% each" %
                    (line_pct, branch_pct, target))
if user[1] == 0:
    problems.append("no cover points in the build")
elif user[0] < user[1]:
    problems.append("%d cover points never hit (see uncovered.txt)" % (user[1] - user[0]))
out += ["FAIL " + problem for problem in problems]
out.append("coverage: %s" % ("FAIL" if problems else "PASS"))

with open(os.path.join(cov_dir, "report.txt"), "w") as handle:
    handle.write("\n".join(out) + "\n")
with open(os.path.join(cov_dir, "uncovered.txt"), "w") as handle:
    handle.write("\n".join(uncovered) + "\n")
print("\n".join(out))
sys.exit(1 if problems else 0)
