#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from the unit and top-level tests under Verilator."""

import argparse
import concurrent.futures as futures
import hashlib
import os
import re
import resource
import subprocess
import sys
import time
from collections import defaultdict

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

BUILD_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--output-split", "20000", "--output-split-cfuncs", "2000", "--output-groups", "16",
    "-o", "sim",
]

# Verilator's gate and lifetime passes stay on: with them off (-fno-gate
# -fno-life -fno-life-post), hub_putback_windows and hub_saturation_2 failed,
# and Verilator warns that switching off the gate pass may cause ordering
# problems. Only the duplicate logic search of the gate pass is switched off
# for the hub testbench. Every test task is inlined into its one test
# process, and the search walks all the variables that process reads once for
# each of its own locals, so its time grows with the square of the test code.
# It had run for more than 15 CPU minutes when stopped, where the rest of the
# gate pass takes under one. It merges duplicate logic only, so the model
# behaves the same without it.
TOP_FLAGS = {"tb_hub": ["-fno-dedup"]}

# The generated C++ is large and runs briefly, so a light optimisation level
# builds far sooner than Verilator's default and runs nearly as fast
OPTIMIZE = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# Verilator cannot split a coroutine, so a testbench process with much
# inlined code can give one very large file. Such a file alone would hold up
# the build for many minutes at -O1, so a compile unit holding a file past
# this size is compiled at -O0 beside the rest, from the plain header because
# the precompiled one is built with other options. Small groups keep a large
# file apart from the rest.
LARGE_CPP_BYTES = 4_000_000


def largest_member(obj, name):
    """Size of the largest .cpp in a compile unit, which may be a group of includes."""
    path = os.path.join(obj, name[:-2] + ".cpp")
    with open(path, errors="replace") as handle:
        members = re.findall(r'^#include "(\w+\.cpp)"', handle.read(), re.MULTILINE)
    return max([os.path.getsize(path)] +
               [os.path.getsize(os.path.join(obj, member)) for member in members])

# Test plan cover points, bound into the hub for every build of these tops
COVER_TOPS = {"tb_hub"}
COVER_MODULE = os.path.join(ROOT, "dv/coverage/ptl_hub_cover.sv")
COVER_FILES = [COVER_MODULE, os.path.join(ROOT, "dv/coverage/ptl_hub_cover_bind.sv")]

# Files whose name does not start with their unit
UNIT_ALIASES = {"cbs": "gate", "count": "stats", "port": "hub"}


def parse_lists(paths):
    tests = []
    for path in paths:
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if not fields or fields[0].startswith("#"):
                    continue
                name, flist, top, seed = fields[:4]
                extra = [arg.replace("@ROOT@", ROOT) for arg in fields[4:]]
                tests.append(dict(name=name, flist=flist, top=top, seed=seed, extra=extra))
    return tests


def split_args(test):
    """Sort a test's extra arguments into build options, run arguments and
    options Verilator has no counterpart for."""
    build, run, unknown = [], [], []
    args = list(test["extra"])
    while args:
        arg = args.pop(0)
        if arg.startswith("+"):
            run.append(arg)
        elif arg.startswith("-G") or arg.startswith("-D"):
            build.append(arg)
        elif arg.startswith("random-init="):
            # Random start state of the whole model, seeded by the test seed
            run.append("+verilator+rand+reset+2")
        else:
            unknown.append(arg)
    return build, run, unknown


def source_bytes(flist):
    """Size of every source a file list names, through nested -F lists."""
    total = 0
    base = os.path.dirname(flist)
    with open(flist) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith(("//", "#", "+")):
                continue
            if fields[0] in ("-F", "-f") and len(fields) > 1:
                total += source_bytes(os.path.join(base, fields[1]))
            elif not fields[0].startswith("-"):
                path = os.path.join(base, fields[0])
                total += os.path.getsize(path) if os.path.exists(path) else 0
    return total


def expected_length(run):
    """Sort key that starts tests with a longer watchdog (+timeout_us) first,
    since the longest test of a build bounds the end of the run."""
    _, _, run_args = run
    limits = [int(arg.split("=", 1)[1]) for arg in run_args
              if arg.startswith("+timeout_us=") and arg.split("=", 1)[1].isdigit()]
    return -max(limits, default=0)


def build_key(test, options):
    stem = os.path.splitext(os.path.basename(test["flist"]))[0]
    key = f"{stem}_{test['top']}"
    if options:
        key += "_" + hashlib.sha1(" ".join(options).encode()).hexdigest()[:8]
    return key


def make_objects(log, obj, prefix, jobs, targets, options=OPTIMIZE):
    log.flush()
    command = ["make", "-C", obj, "-f", f"{prefix}.mk", "--no-print-directory",
               f"-j{jobs}", *options, *targets]
    return subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)


def run_build(verilator, directory, test, options, make_jobs):
    os.makedirs(directory, exist_ok=True)
    obj = os.path.join(directory, "obj")
    prefix = "V" + test["top"]
    cover = COVER_FILES if test["top"] in COVER_TOPS else []
    command = [verilator, *BUILD_FLAGS, *TOP_FLAGS.get(test["top"], []), "--top-module", test["top"],
               "-F", os.path.join(ROOT, test["flist"]), *cover,
               "-Mdir", obj, "-j", str(make_jobs), *options]
    start = time.time()
    with open(os.path.join(directory, "build.log"), "w") as log:

        def step(processes):
            return max((process.wait() for process in processes), default=0)

        log.write(" ".join(command) + "\n")
        log.flush()
        code = subprocess.run(command, cwd=directory, stdout=log,
                              stderr=subprocess.STDOUT).returncode
        if code:
            return code, time.time() - start

        # Precompiled headers first, then the large files and the rest side by side
        listing = subprocess.run(
            ["make", "-C", obj, "-f", f"{prefix}.mk", "--no-print-directory",
             "--eval", "cover-objects: ; @echo $(VK_OBJS_FAST) $(VK_OBJS_SLOW)", "cover-objects"],
            capture_output=True, text=True)
        objects = listing.stdout.split()
        if listing.returncode or not objects:
            log.write(f"no object list from {prefix}.mk\n{listing.stdout}{listing.stderr}")
            return 1, time.time() - start
        large = [name for name in objects if largest_member(obj, name) > LARGE_CPP_BYTES]
        rest = [name for name in objects if name not in large]
        code = step([make_objects(log, obj, prefix, 2, [f"{prefix}__pch.h.fast.gch",
                                                   f"{prefix}__pch.h.slow.gch"])])
        if code:
            return code, time.time() - start
        log.write(f"compiled at -O0: {' '.join(large) or 'none'}\n")
        plain = [f"VK_PCH_I_FAST=-include {prefix}__pch.h", f"VK_PCH_I_SLOW=-include {prefix}__pch.h"]
        processes = [make_objects(log, obj, prefix, 1, [name], ["OPT_FAST=-O0", "OPT_SLOW=-O0", *plain])
                     for name in large]
        if rest:
            processes.append(make_objects(log, obj, prefix, make_jobs, rest))
        code = step(processes)
        if code:
            return code, time.time() - start
        code = step([make_objects(log, obj, prefix, make_jobs, [])])
    return code, time.time() - start


def run_test(directory, binary, test, run_args, timeout):
    os.makedirs(directory, exist_ok=True)
    data = os.path.join(directory, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    # Verilator stops at the first $error, so a failing test would end early
    # and leave no coverage data. The limit lets it run on as in the simulator,
    # and the failure is still read from the log.
    # Line buffering keeps the log of a test stopped at its time limit up to
    # the stop, so its testbench seed can still be repeated in the simulator
    command = ["stdbuf", "-oL", binary, f"+verilator+seed+{test['seed']}",
               "+verilator+error+limit+100000", *run_args]
    log_path = os.path.join(directory, "run.log")
    start = time.time()
    cpu = 0.0
    with open(log_path, "w") as log:
        # The test is reaped here rather than by subprocess, so that its own
        # CPU time can be read on a machine shared with other work
        process = subprocess.Popen(command, cwd=directory, stdout=log, stderr=subprocess.STDOUT)
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                code = os.waitstatus_to_exitcode(status)
                cpu = usage.ru_utime + usage.ru_stime
                process.returncode = code
                break
            if time.time() - start > timeout:
                process.kill()
                _, _, usage = os.wait4(process.pid, 0)
                cpu = usage.ru_utime + usage.ru_stime
                process.returncode = -9
                code = "timeout"
                break
            time.sleep(0.2)
    with open(log_path, errors="replace") as log:
        text = log.read()
    if code == "timeout":
        outcome = "TIMEOUT"
    elif code not in (0, 1):
        # Killed by a signal, or an exit code that neither $finish nor $fatal gives
        outcome = "CRASH"
    elif (code == 0 and re.search(r"^PASS", text, re.M)
          and not re.search(r"^(FAIL|ERROR)|Error:|Assertion failed", text, re.M)):
        outcome = "PASS"
    else:
        outcome = "FAIL"
    return outcome, code, time.time() - start, cpu, data if os.path.exists(data) else None


def parse_ranges(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    """Coverage points of files under rtl/, merged over instances."""
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for line in handle:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            source = os.path.relpath(os.path.normpath(fields.get("f", "")), ROOT)
            if not source.startswith("rtl" + os.sep):
                continue
            kind = fields.get("t", "")
            if kind not in ("line", "branch"):
                continue
            lines = parse_ranges(fields.get("S", "")) or {int(fields["l"])}
            point = (source, kind, int(fields["l"]), fields.get("n", ""),
                     fields.get("o", ""), tuple(sorted(lines)))
            points[point] = max(points[point], int(match.group(2)))
    return points


def expected_bins(path):
    """Covergroups of the cover module, each with its coverpoint.bin names in source order."""
    groups = []
    point = None
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*covergroup\s+(\w+)", line)
            if match:
                groups.append((match.group(1), []))
                continue
            match = re.match(r"\s*(\w+)\s*:\s*coverpoint\b", line)
            if match:
                point = match.group(1)
            if groups:
                groups[-1][1].extend(f"{point}.{name}" for name in
                                     re.findall(r"\bbins\s+(\w+)\s*=", line))
    return groups


def read_bins(path):
    """Hits of every covergroup bin, summed over instances, by group.point.bin."""
    hits = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for line in handle:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.partition("\002")[::2] for item in match.group(1).split("\001")[1:])
            if fields.get("t") == "covergroup" and "h" in fields:
                hits[fields["h"]] += int(match.group(2))
    return hits


def cover_report(groups, hits):
    """One line per bin, hit or missed; a bin with no data at all is absent."""
    rows = ["cover point                                        hits  result"]
    counts = {"HIT": 0, "MISSED": 0, "ABSENT": 0}
    for group, bins in groups:
        for name in bins:
            key = f"{group}.{name}"
            if key not in hits:
                result = "ABSENT"
            else:
                result = "HIT" if hits[key] > 0 else "MISSED"
            counts[result] += 1
            rows.append(f"{key:<48} {hits.get(key, 0):>6}  {result}")
    rows.append(f"cover points: {counts['HIT']} of {sum(counts.values())} bins hit, "
                f"{counts['MISSED']} missed, {counts['ABSENT']} absent from the data")
    return rows, counts


def read_exclusions(path):
    exclusions = {}
    if not os.path.exists(path):
        return exclusions
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2 or ":" not in fields[0]:
                sys.exit(f"{path}:{number}: expected FILE:LINES or FILE:FUNCTION, and a reason")
            source, span = fields[0].rsplit(":", 1)
            source = os.path.normpath(source)
            lines = parse_ranges(span) if span[0].isdigit() else function_lines(source, span)
            if not lines:
                sys.exit(f"{path}:{number}: no function {span} in {source}")
            for line_number in lines:
                exclusions[(source, line_number)] = fields[0]
    return exclusions


def function_lines(source, name):
    """Lines of a named function, so an exclusion survives edits elsewhere in the file."""
    lines = set()
    inside = False
    with open(os.path.join(ROOT, source)) as handle:
        for number, text in enumerate(handle, 1):
            if not inside and re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text):
                inside = True
            if inside:
                lines.add(number)
                if re.search(r"\bendfunction\b", text):
                    break
    return lines


def unit_of(source):
    parts = source.split(os.sep)
    if len(parts) > 1 and parts[1] == "common":
        return "common"
    name = os.path.splitext(parts[-1])[0]
    if name.startswith("ptl_"):
        name = name[4:]
    token = name.split("_")[0]
    return UNIT_ALIASES.get(token, token)


def tabulate(points, exclusions):
    """Per-file line and branch figures: [lines hit, lines, branches hit, branches]."""
    line_hits = defaultdict(int)
    branches = {}
    used = set()
    for (source, kind, line, column, comment, lines), count in points.items():
        for number in lines:
            if (source, number) in exclusions:
                used.add((source, number))
            else:
                line_hits[(source, number)] = max(line_hits[(source, number)], count)
        if kind == "branch":
            if (source, line) in exclusions:
                used.add((source, line))
                continue
            key = (source, line, column, comment)
            branches[key] = max(branches.get(key, 0), count)
    files = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in line_hits.items():
        files[source][1] += 1
        files[source][0] += count > 0
    for (source, *_), count in branches.items():
        files[source][3] += 1
        files[source][2] += count > 0
    missed_lines = sorted(key for key, count in line_hits.items() if count == 0)
    missed_branches = sorted(key for key, count in branches.items() if count == 0)
    stale = sorted(set(exclusions.values()) - {exclusions[key] for key in used})
    return files, missed_lines, missed_branches, stale


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(files, target):
    units = defaultdict(lambda: [0, 0, 0, 0])
    for source, figures in files.items():
        for index in range(4):
            units[unit_of(source)][index] += figures[index]
    total = [sum(figures[index] for figures in units.values()) for index in range(4)]
    rows = [f"{'unit':<12} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}"]
    for name in sorted(units) + ["total"]:
        hit_lines, lines, hit_branches, branch_count = total if name == "total" else units[name]
        rows.append(f"{name:<12} {f'{hit_lines}/{lines}':>13} {percent(hit_lines, lines):>7.1f}"
                    f" {f'{hit_branches}/{branch_count}':>13} {percent(hit_branches, branch_count):>8.1f}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    verdict = "MET" if min(line_percent, branch_percent) >= target else "MISS"
    rows.append(f"{verdict} target {target:.0f}%: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv/coverage/exclusions"))
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--only", help="regular expression of test names to run")
    parser.add_argument("--report-only", action="store_true", help="tabulate the last merge")
    parser.add_argument("lists", nargs="+")
    options = parser.parse_args()

    build_root = os.path.abspath(options.build)
    os.makedirs(build_root, exist_ok=True)
    merged = os.path.join(build_root, "merged.dat")
    start = time.time()
    failures = []
    notes = []
    results = {}
    build_seconds = 0.0

    if not options.report_only:
        known = set()
        known_path = os.path.join(ROOT, "dv/known_failures.txt")
        if os.path.exists(known_path):
            known = {line.strip() for line in open(known_path) if line.strip()}

        # Group tests by build
        builds = {}
        runs = []
        for test in parse_lists(options.lists):
            if options.only and not re.search(options.only, test["name"]):
                continue
            build_options, run_args, unknown = split_args(test)
            if unknown:
                notes.append(f"SKIP {test['name']}: simulator-only option {' '.join(unknown)}")
                continue
            key = build_key(test, build_options)
            builds.setdefault(key, (test, build_options))
            runs.append((key, test, run_args))
        if not runs:
            sys.exit("no test to run")

        # Builds of the whole hub (the hub's many tests and the ring's one long test)
        # take longest, so the largest sources start first. The build with the most
        # tests goes ahead of them all, because with a single builder (fewer than
        # four jobs) the hub's tests would otherwise wait for the ring's build.
        users = defaultdict(int)
        for key, _, _ in runs:
            users[key] += 1
        size = {key: source_bytes(os.path.join(ROOT, builds[key][0]["flist"])) for key in builds}
        order = sorted(builds, key=lambda key: (-size[key], -users[key], key))
        busiest = max(order, key=lambda key: users[key])
        order.remove(busiest)
        order.insert(0, busiest)
        data_files = []
        # Two builds share the jobs, so that the hub and the ring build side by side
        # and tests of finished builds start early. More builds at once would
        # only crowd the memory with compilers.
        builders = max(1, min(2, options.jobs // 2))
        make_jobs = max(1, options.jobs // builders)
        with futures.ThreadPoolExecutor(max_workers=builders) as builder, \
                futures.ThreadPoolExecutor(max_workers=options.jobs) as runner:
            pending = {}
            for key in order:
                test, build_options = builds[key]
                future = builder.submit(run_build, options.verilator, os.path.join(build_root, key),
                                     test, build_options, make_jobs)
                pending[future] = ("build", key)
            while pending:
                done, _ = futures.wait(pending, return_when=futures.FIRST_COMPLETED)
                for future in done:
                    kind, item = pending.pop(future)
                    if kind == "build":
                        code, seconds = future.result()
                        log = os.path.join(build_root, item, "build.log")
                        if code != 0:
                            print(f"FAIL build {item} ({seconds:.0f} s, log {log})", flush=True)
                            failures.append(f"build {item}")
                            continue
                        print(f"built {item} ({seconds:.0f} s)", flush=True)
                        build_seconds = max(build_seconds, seconds)
                        binary = os.path.join(build_root, item, "obj", "sim")
                        for key, test, run_args in sorted(runs, key=expected_length):
                            if key == item:
                                directory = os.path.join(build_root, "run", test["name"])
                                run = runner.submit(run_test, directory, binary, test, run_args,
                                                  options.timeout)
                                pending[run] = ("run", test["name"])
                    else:
                        outcome, code, seconds, cpu, data = future.result()
                        log = os.path.join(build_root, "run", item, "run.log")
                        if outcome == "FAIL" and item in known:
                            outcome = "KNOWN"
                        if outcome not in ("PASS", "KNOWN"):
                            failures.append(f"{outcome.lower()} {item}")
                        if data:
                            data_files.append(data)
                        else:
                            failures.append(f"no data {item}")
                        detail = f"{seconds:.0f} s, {cpu:.0f} s CPU, exit {code}"
                        if not data:
                            detail += ", no coverage data"
                        if outcome != "PASS" or not data:
                            detail += f", log {log}"
                        print(f"{outcome} {item} ({detail})", flush=True)
                        results[item] = (outcome if data else f"{outcome} NO DATA", code, seconds, cpu)

        for _, test, _ in runs:
            if test["name"] not in results:
                results[test["name"]] = ("NOT RUN", "-", 0.0, 0.0)
                failures.append(f"not run {test['name']}")

        if not data_files:
            sys.exit("no coverage data")
        subprocess.run(["verilator_coverage", "--write", merged, *sorted(data_files)], check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", os.path.join(build_root, "annotated"),
                        "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    # Tables
    rows = [f"{'test':<32} {'result':<16} {'exit':>7} {'wall s':>8} {'CPU s':>8}"] if results else []
    for name, (outcome, code, seconds, cpu) in results.items():
        rows.append(f"{name:<32} {outcome:<16} {str(code):>7} {seconds:>8.0f} {cpu:>8.0f}")
    exclusions = read_exclusions(options.exclusions)
    files, missed_lines, missed_branches, stale = tabulate(read_points(merged), exclusions)
    with open(os.path.join(build_root, "files.txt"), "w") as handle:
        for source in sorted(files):
            hit_lines, lines, hit_branches, branch_count = files[source]
            handle.write(f"{source:<40} {f'{hit_lines}/{lines}':>11} {percent(hit_lines, lines):6.1f}"
                         f" {f'{hit_branches}/{branch_count}':>11} {percent(hit_branches, branch_count):6.1f}\n")
    with open(os.path.join(build_root, "missed.txt"), "w") as handle:
        for source, line in missed_lines:
            handle.write(f"line   {source}:{line}\n")
        for source, line, column, comment in missed_branches:
            handle.write(f"branch {source}:{line}:{column} {comment}\n")
    rows += report(files, options.target)
    if not files:
        rows.append("FAIL no line or branch point of rtl/ in the data")
        failures.append("line and branch data")
    elif not rows[-1].startswith("MET"):
        failures.append(f"line and branch target {options.target:.0f}%")

    # Test plan cover points: a missed bin is reported, a missing one fails
    groups = expected_bins(COVER_MODULE)
    if not groups or not all(bins for _, bins in groups):
        sys.exit(f"no covergroups or bins found in {COVER_MODULE}")
    cover_rows, counts = cover_report(groups, read_bins(merged))
    with open(os.path.join(build_root, "cover_points.txt"), "w") as handle:
        handle.write("\n".join(cover_rows) + "\n")
    rows += cover_rows
    if counts["ABSENT"] and not options.only:
        failures.append(f"cover point data ({counts['ABSENT']} bins absent)")

    # Verilator counts no continuous assignment, so a file of only those and
    # instances has no points, like a module that no test instantiates
    for directory, _, names in [] if options.only else sorted(os.walk(os.path.join(ROOT, "rtl"))):
        for name in sorted(names):
            source = os.path.relpath(os.path.join(directory, name), ROOT)
            if name.endswith(".sv") and not name.endswith("_pkg.sv") and source not in files:
                notes.append(f"NO POINTS {source}: not instantiated, or assignments only")
    for entry in [] if options.only else stale:
        notes.append(f"STALE exclusion {entry}: no coverage point there")
    rows += notes
    if not options.report_only:
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        rows.append(f"build time {build_seconds:.0f} s for the longest build, "
                    f"wall time {time.time() - start:.0f} s with {options.jobs} jobs, "
                    f"CPU time {usage.ru_utime + usage.ru_stime:.0f} s")
    with open(os.path.join(build_root, "report.txt"), "w") as handle:
        handle.write("\n".join(rows) + "\n")
    print("\n".join(rows))
    if failures:
        print("failed: " + ", ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
