#!/usr/bin/env python3
"""Line, branch and cover point coverage of rtl/ over the regression list, in Verilator."""

import argparse
import fnmatch
import heapq
import itertools
import os
import re
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Cover point modules, added to a build whose file list holds the module they bind into
COVER_BINDS = {
    "rtl/gd_switch.sv": "dv/coverage/gd_cover_switch.sv",
    "rtl/gd_csr.sv": "dv/coverage/gd_cover_csr.sv",
    "rtl/gd_reconf.sv": "dv/coverage/gd_cover_reconf.sv",
}

# The testbench classes come out as a few very large C++ functions, which the compiler took over
# an hour to optimize at -O1 for the network build, so the builds are not optimized. The tests
# then run a few times slower, which costs far less.
VERILATOR_FLAGS = [
    "--cc", "--main", "--exe", "--timing", "--assert",
    "--coverage-line", "--coverage-user", "--no-coverage-toggle",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-CFLAGS", "-O0",
]

# The input buffer testbenches are small and their tests run for minutes, so these builds are
# optimized. At -O2 ibuf_small took about a quarter of the CPU time it took at -O0, build
# included, and wrote the same coverage data.
OPTIMIZED = {"tb_ibuf", "tb_ibuf_small"}

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


# Test list

class Test:
    def __init__(self, fields):
        self.name, self.flist, self.top, self.seed, self.mark = fields[:5]
        self.plusargs = fields[5:]
        self.build = None


def read_list(path):
    tests = []
    for raw in Path(path).read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) < 5:
            sys.exit(f"coverage: cannot parse test list line: {raw}")
        tests.append(Test(fields))
    return tests


def flist_files(flist):
    files = []
    tokens = (ROOT / flist).read_text().split()
    i = 0
    while i < len(tokens):
        token = tokens[i]
        if token == "-f":
            files += flist_files(tokens[i + 1])
            i += 2
            continue
        if token.startswith("--timescale"):
            i += 1 if "=" in token else 2
            continue
        if not token.startswith(("+", "-")):
            files.append(token)
        i += 1
    return files


# Builds

# A large build's C++ compiler jobs take over 2 GB each, and under make ci the builds share the
# machine with the simulator's tests. The C++ is compiled after Verilator has exited, which frees
# its own 1.4 to 2.6 GB, and a compile starts only when there is room for its jobs, one minute
# after the last one started so that its memory shows, unless no other compile runs. A build
# whose compiler the system killed is built once more with no other compile beside it. The log's
# tail is printed for any build that fails.
JOB_MEMORY_GIB = 3
SETTLE_SECONDS = 60
KILLED = re.compile(r"Killed|signal terminated program|Cannot allocate memory|bad_alloc|"
                    r"virtual memory exhausted")


def available_gib():
    try:
        for line in Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) / 2**20
    except OSError:
        pass
    return float("inf")


class Gate:
    """Admits C++ compiles by free memory, or one at a time."""

    def __init__(self):
        self.cond = threading.Condition()
        self.running = 0
        self.last_start = 0.0
        self.alone = threading.Lock()

    def enter(self, need_gib, alone=False):
        with self.cond:
            while self.running and (alone or available_gib() < need_gib or
                                    time.time() - self.last_start < SETTLE_SECONDS):
                self.cond.wait(timeout=5)
            self.running += 1
            self.last_start = time.time()

    def leave(self):
        with self.cond:
            self.running -= 1
            self.cond.notify_all()


class Build:
    def __init__(self, flist, top, build_dir):
        self.flist = flist
        self.top = top
        self.name = f"{Path(flist).stem}.{top}"
        self.dir = build_dir / "obj" / self.name
        self.binary = self.dir / f"V{top}"
        self.sources = flist_files(flist)
        self.covers = [c for f, c in COVER_BINDS.items() if f in self.sources]
        self.ok = None
        self.seconds = 0

    def up_to_date(self):
        if not self.binary.exists():
            return False
        built = self.binary.stat().st_mtime
        inputs = self.sources + self.covers + [self.flist]
        return all((ROOT / f).stat().st_mtime < built for f in inputs)

    def compile(self, threads, gate, alone=False):
        self.dir.mkdir(parents=True, exist_ok=True)
        flags = VERILATOR_FLAGS
        if Path(self.flist).stem in OPTIMIZED:
            flags = [("-O2" if flag == "-O0" else flag) for flag in flags]
        verilate = ["verilator", *flags, "-j", str(threads), "--top-module", self.top,
                    "-Mdir", str(self.dir), "-f", self.flist, *self.covers]
        compile_cpp = ["make", "-C", str(self.dir), "-f", f"V{self.top}.mk", "-j", str(threads)]
        with open(self.dir / "build.log", "w") as log:
            result = subprocess.run(verilate, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
            if result.returncode != 0:
                return False
            gate.enter(JOB_MEMORY_GIB * threads, alone)
            try:
                result = subprocess.run(compile_cpp, cwd=ROOT, stdout=log,
                                        stderr=subprocess.STDOUT)
            finally:
                gate.leave()
        return result.returncode == 0 and self.binary.exists()

    def run(self, threads, reuse, gate):
        start = time.time()
        if reuse and self.up_to_date():
            self.ok = True
            say(f"build  {self.name:34s} reused")
            return
        log_path = self.dir / "build.log"
        self.ok = self.compile(threads, gate)
        if not self.ok and KILLED.search(log_path.read_text(errors="replace")):
            say(f"build  {self.name:34s} killed, built again alone")
            with gate.alone:
                self.ok = self.compile(threads, gate, alone=True)
        self.seconds = time.time() - start
        verdict = "ok" if self.ok else "FAILED"
        say(f"build  {self.name:34s} {verdict:6s} {self.seconds:5.0f}s  {log_path}")
        if not self.ok:
            tail = log_path.read_text(errors="replace").splitlines()[-15:]
            say("\n".join(f"       {line}" for line in tail))


# Test runs

PASS_LINE = re.compile(r"(^|[^a-z])passed", re.I)
FAIL_LINE = re.compile(r"FAILED|Error|error:")


def judge(test, code, log_path, data, seconds):
    text = log_path.read_text(errors="replace") if log_path.exists() else ""
    passed = (code == 0 and PASS_LINE.search(text) is not None
              and FAIL_LINE.search(text) is None and data.exists())
    verdict = "PASS" if passed else "FAIL"
    say(f"run    {test.name:34s} {verdict:6s} {seconds:5.0f}s  {log_path}")
    return test.name, passed, seconds, data


def last_run(test, run_dir):
    out = run_dir / test.name
    code_file = out / "exit_code"
    code = int(code_file.read_text()) if code_file.exists() else None
    return judge(test, code, out / "sim.log", out / "coverage.dat", 0)


def run_test(test, run_dir, timeout):
    out = run_dir / test.name
    out.mkdir(parents=True, exist_ok=True)
    data = out / "coverage.dat"
    if data.exists():
        data.unlink()
    command = [str(test.build.binary), f"+verilator+seed+{test.seed}", f"+seed={test.seed}",
               f"+verilator+coverage+file+{data}", *test.plusargs]
    start = time.time()
    log_path = out / "sim.log"
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    (out / "exit_code").write_text(f"{code if code != 'timeout' else -1}\n")
    return judge(test, code, log_path, data, time.time() - start)


def read_times(path):
    times = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            fields = raw.split()
            if len(fields) == 3 and not raw.startswith("#"):
                times[(fields[0], fields[1])] = float(fields[2])
    return times


def build_and_run(builds, chosen, jobs, args, run_dir, times):
    """Longest path first: a build ranks by its own time and its longest test's, a test by its
    own, and the tests of a build join the queue when it is done."""
    unknown = 1e6
    tests_of = defaultdict(list)
    for test in chosen:
        tests_of[test.build].append(test)

    def rank(kind, name):
        return times.get((kind, name), unknown)

    ready = []
    sequence = itertools.count()
    cond = threading.Condition()
    results = []
    errors = []
    builds_left = [len(builds)]
    gate = Gate()

    def push(priority, kind, item):
        heapq.heappush(ready, (-priority, next(sequence), kind, item))
        cond.notify_all()

    with cond:
        for build in builds.values():
            longest = max(rank("run", test.name) for test in tests_of[build])
            push(rank("build", build.name) + longest, "build", build)

    def worker():
        while True:
            with cond:
                while not ready and builds_left[0] and not errors:
                    cond.wait()
                if not ready or errors:
                    return
                _, _, kind, item = heapq.heappop(ready)
            try:
                if kind == "build":
                    try:
                        item.run(args.threads, args.reuse, gate)
                    finally:
                        with cond:
                            builds_left[0] -= 1
                            for test in tests_of[item] if item.ok else []:
                                push(rank("run", test.name), "run", test)
                            cond.notify_all()
                else:
                    result = run_test(item, run_dir, args.timeout)
                    with cond:
                        results.append(result)
            except Exception as error:
                with cond:
                    errors.append(error)
                    cond.notify_all()
                return

    workers = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in workers:
        thread.start()
    for thread in workers:
        thread.join()
    if errors:
        raise errors[0]
    return results


def write_times(path, builds, results):
    lines = [f"build {b.name} {b.seconds:.0f}" for b in builds.values() if b.ok and b.seconds]
    lines += [f"run {name} {seconds:.0f}" for name, passed, seconds, _ in results if seconds]
    path.write_text("\n".join(lines) + "\n")


# Coverage data

def parse_dat(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in Path(path).read_text(encoding="latin-1").splitlines():
        if not line.startswith("C "):
            continue
        match = pattern.match(line)
        if not match:
            sys.exit(f"coverage: cannot parse point in {path}: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def span_lines(point):
    span = point.get("S")
    if not span:
        return [int(point["l"])]
    lines = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines += range(int(low), int(high or low) + 1)
    return lines


class Exclusion:
    def __init__(self, number, file_glob, selector, reason):
        self.number = number
        self.file_glob = file_glob
        self.selector = selector
        self.reason = reason
        self.regex = None
        self.low = self.high = None
        self.kind = None
        if selector.startswith("/") and selector.endswith("/") and len(selector) > 2:
            self.regex = re.compile(selector[1:-1])
        else:
            lines, _, self.kind = selector.partition(":")
            low, _, high = lines.partition("-")
            self.low, self.high = int(low), int(high or low)
            self.kind = self.kind or None
        self.used = 0

    def covers(self, path, line, source, kind=None):
        if not fnmatch.fnmatch(path, self.file_glob):
            return False
        # A kind names one branch outcome (if, else, case, cond_then...) and leaves the lines
        if self.kind is not None and self.kind != kind:
            return False
        if self.regex is not None:
            text = source[line - 1] if 0 < line <= len(source) else ""
            return self.regex.search(text) is not None
        return self.low <= line <= self.high


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3 or len(parts[2].split()) < 3:
            sys.exit(f"coverage: exclusion line {number} needs a file, lines and a written reason")
        try:
            exclusions.append(Exclusion(number, *parts))
        except (ValueError, re.error) as error:
            sys.exit(f"coverage: exclusion line {number}: {error}")
    return exclusions


def summarize(points, exclusions):
    """Per RTL file: line and branch items, hit or not, after exclusions."""
    sources = {}
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(dict)
    excluded = defaultdict(lambda: [0, 0])

    def source_of(path):
        if path not in sources:
            sources[path] = (ROOT / path).read_text(errors="replace").splitlines()
        return sources[path]

    def excluded_by(path, line, kind=None):
        for exclusion in exclusions:
            if exclusion.covers(path, line, source_of(path), kind):
                exclusion.used += 1
                return True
        return False

    for point in points:
        path = point.get("f", "")
        if not path.startswith("rtl/") or point.get("t") == "user":
            continue
        count = point["count"]
        if point.get("t") == "line":
            for line in span_lines(point):
                if excluded_by(path, line):
                    excluded[path][0] += 1
                    continue
                line_hits[path][line] = max(line_hits[path].get(line, 0), count)
        # Case items are decision outcomes too, so they count as branches
        if point.get("t") == "branch" or (point.get("t") == "line" and point.get("o") == "case"):
            key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
            if excluded_by(path, key[0], key[2]):
                excluded[path][1] += 1
                continue
            branch_hits[path][key] = branch_hits[path].get(key, 0) + count
    return line_hits, branch_hits, excluded


def uncovered_blocks(lines):
    blocks = []
    missed = sorted(line for line, count in lines.items() if count == 0)
    for line in missed:
        if blocks and line - blocks[-1][1] <= 2:
            blocks[-1][1] = line
        else:
            blocks.append([line, line])
    blocks = [(low, high, sum(1 for m in missed if low <= m <= high)) for low, high in blocks]
    return sorted(blocks, key=lambda block: -block[2])


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def planned_points(path):
    text = Path(path).read_text()
    return sorted(set(re.findall(r"``(c_[a-z0-9_]+)``", text)))


# Main

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests/list.txt")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--testplan", default="dv/coverage/testplan.rst")
    parser.add_argument("--known-gaps", default="dv/coverage/known_gaps.txt")
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--threads", type=int, default=2, help="compile jobs per build")
    parser.add_argument("--skip-flist", action="append", default=[],
                        help="leave out the tests of this file list")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test")
    parser.add_argument("--times", default="dv/coverage/times.txt",
                        help="seconds per build and per run, for the order of the queue")
    parser.add_argument("--threshold", type=float, default=90.0)
    parser.add_argument("--reuse", action="store_true", help="keep builds newer than their sources")
    parser.add_argument("--report-only", action="store_true",
                        help="judge the runs already in the build folder again, build and run nothing")
    args = parser.parse_args()

    started = time.time()
    jobs = max(1, min(args.jobs, 4))
    build_dir = (ROOT / args.build).resolve()
    run_dir = build_dir / "run"
    build_dir.mkdir(parents=True, exist_ok=True)
    read_exclusions(ROOT / args.exclusions)
    if not planned_points(ROOT / args.testplan):
        sys.exit("coverage: the test plan names no cover point")

    tests = read_list(ROOT / args.list)
    chosen = [t for t in tests if t.mark != "known" and t.flist not in args.skip_flist]
    for test in tests:
        if test not in chosen:
            why = "listed known failure" if test.mark == "known" else "build left out"
            say(f"skip   {test.name:34s} {why}")

    builds = {}
    for test in chosen:
        key = (test.flist, test.top)
        if key not in builds:
            builds[key] = Build(test.flist, test.top, build_dir)
        test.build = builds[key]

    if args.report_only:
        for build in builds.values():
            build.ok = build.binary.exists()
        results = [last_run(t, run_dir) for t in chosen if t.build.ok]
    else:
        results = build_and_run(builds, chosen, jobs, args, run_dir, read_times(ROOT / args.times))
        write_times(build_dir / "times.txt", builds, results)

    failed_builds = [b.name for b in builds.values() if not b.ok]
    failed_tests = [name for name, passed, _, _ in results if not passed]
    ran = [test.name for test in chosen if test.build.ok]
    missing = [name for name in ran if name not in {r[0] for r in results}]

    # Merge
    data = [str(d) for _, passed, _, d in results if d.exists()]
    merged = build_dir / "merged.dat"
    if not data:
        sys.exit("coverage: no coverage data was written")
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(build_dir / "merged.info"),
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(build_dir / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, cwd=ROOT,
                   stdout=subprocess.DEVNULL)

    # Read again, because a long run may outlast an edit of either file
    exclusions = read_exclusions(ROOT / args.exclusions)
    plan = planned_points(ROOT / args.testplan)
    points = parse_dat(merged)
    line_hits, branch_hits, excluded = summarize(points, exclusions)
    rtl_files = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*.sv"))

    report = []
    report.append(f"{'file':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}"
                  f" {'excluded':>9s}")
    total = [0, 0, 0, 0]
    low_files = []
    for path in rtl_files:
        lines = line_hits.get(path, {})
        branches = branch_hits.get(path, {})
        if not lines and not branches and path not in excluded:
            continue
        lh = sum(1 for c in lines.values() if c)
        bh = sum(1 for c in branches.values() if c)
        total[0] += lh
        total[1] += len(lines)
        total[2] += bh
        total[3] += len(branches)
        lp, bp = percent(lh, len(lines)), percent(bh, len(branches))
        ex = excluded.get(path, [0, 0])
        report.append(f"{path:28s} {lh:6d}/{len(lines):<6d} {lp:6.1f} {bh:6d}/{len(branches):<6d}"
                      f" {bp:6.1f} {ex[0]:4d}/{ex[1]:<4d}")
        if lp < args.threshold or bp < args.threshold:
            low_files.append(path)
    # Per unit, the files grouped by the word after gd_
    units = defaultdict(lambda: [0, 0, 0, 0])
    for path in rtl_files:
        unit = Path(path).stem.split("_")[1]
        lines = line_hits.get(path, {})
        branches = branch_hits.get(path, {})
        figures = units[unit]
        figures[0] += sum(1 for c in lines.values() if c)
        figures[1] += len(lines)
        figures[2] += sum(1 for c in branches.values() if c)
        figures[3] += len(branches)
    unit_report = [f"{'unit':28s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}"]
    for unit, (lh, lt, bh, bt) in sorted(units.items()):
        if lt or bt:
            unit_report.append(f"{unit:28s} {lh:6d}/{lt:<6d} {percent(lh, lt):6.1f} "
                               f"{bh:6d}/{bt:<6d} {percent(bh, bt):6.1f}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    report.append(f"{'total':28s} {total[0]:6d}/{total[1]:<6d} {line_total:6.1f} "
                  f"{total[2]:6d}/{total[3]:<6d} {branch_total:6.1f}")

    # Uncovered blocks of the files under the threshold
    gaps = []
    for path in low_files:
        gaps.append(f"{path}:")
        for low, high, count in uncovered_blocks(line_hits.get(path, {}))[:8]:
            text = (ROOT / path).read_text(errors="replace").splitlines()[low - 1].strip()
            gaps.append(f"  {low}-{high} ({count} lines)  {text[:70]}")
        missed = sorted(k for k, c in branch_hits.get(path, {}).items() if c == 0)
        if missed:
            gaps.append("  branches never taken: " +
                        ", ".join(f"{line} {kind}" for line, _, kind in missed[:20]))

    # Cover points: planned ones must be hit; RTL ones outside the plan are listed
    user = defaultdict(int)
    for point in points:
        if point.get("t") == "user":
            user[point.get("o", "")] += point["count"]
    hit_by = defaultdict(list)
    for name, _, _, path in sorted(results):
        if not path.exists():
            continue
        counts = defaultdict(int)
        for point in parse_dat(path):
            if point.get("t") == "user":
                counts[point.get("o", "")] += point["count"]
        for point_name, count in counts.items():
            if count:
                hit_by[point_name].append(name)
    cover_lines = []
    unhit = []
    for name in plan:
        if name not in user:
            cover_lines.append(f"  {name:34s} not in the coverage data")
            unhit.append(name)
        else:
            tests = ", ".join(hit_by[name][:6]) + (" ..." if len(hit_by[name]) > 6 else "")
            cover_lines.append(f"  {name:34s} {user[name]:8d}  {tests}")
            if user[name] == 0:
                unhit.append(name)
    unplanned = sorted(set(user) - set(plan))

    # Cover points still unhit that the known issues list, each with its reason
    known_gaps = {}
    known_path = ROOT / args.known_gaps
    if known_path.exists():
        for raw in known_path.read_text().splitlines():
            if raw.strip() and not raw.lstrip().startswith("#"):
                fields = raw.split(None, 1)
                if len(fields) < 2:
                    sys.exit(f"coverage: known gap needs a reason: {raw}")
                known_gaps[fields[0]] = fields[1]
    listed = [name for name in unhit if name in known_gaps]
    unhit = [name for name in unhit if name not in known_gaps]
    for name in listed:
        cover_lines.append(f"  {name:34s} known gap: {known_gaps[name]}")

    unused = [e for e in exclusions if e.used == 0]
    measured = set()
    for build in builds.values():
        if build.ok:
            measured.update(build.sources)
    unmeasured = [path for path in rtl_files if path not in measured]
    no_points = [path for path in rtl_files if path in measured
                 and path not in line_hits and path not in branch_hits]

    out = []
    out.append("Line and branch coverage of rtl/ (Verilator, merged over the runs below)")
    out.append("")
    out.extend(report)
    out.append("")
    out.extend(unit_report)
    out.append("")
    out.append(f"builds: {', '.join(b.name for b in builds.values())}")
    out.append(f"tests run: {len(results)}, passed: {len(results) - len(failed_tests)}")
    out.append("")
    out.append("cover points of the test plan (hits):")
    out.extend(cover_lines)
    if unplanned:
        out.append("cover points outside the test plan: " + ", ".join(unplanned))
    if no_points:
        out.append("files with no line or branch point: " + ", ".join(no_points))
    if unmeasured:
        out.append("files in no measured build: " + ", ".join(unmeasured))
    if gaps:
        out.append("")
        out.append(f"largest uncovered blocks of files under {args.threshold:.0f}%:")
        out.extend(gaps)
    out.append("")
    out.append(f"run time {time.time() - started:.0f}s")
    text = "\n".join(out)
    (build_dir / "report.txt").write_text(text + "\n")
    say("")
    say(text)

    errors = []
    if failed_builds:
        errors.append(f"builds failed: {', '.join(failed_builds)}")
    if failed_tests or missing:
        errors.append(f"tests failed: {', '.join(failed_tests + missing)}")
    if line_total < args.threshold:
        errors.append(f"line coverage {line_total:.1f}% is below {args.threshold:.0f}%")
    if branch_total < args.threshold:
        errors.append(f"branch coverage {branch_total:.1f}% is below {args.threshold:.0f}%")
    if low_files:
        errors.append(f"files below {args.threshold:.0f}% of lines or branches: "
                      f"{', '.join(low_files)}")
    if unmeasured:
        errors.append(f"RTL files in no measured build: {', '.join(unmeasured)}")
    if unhit:
        errors.append(f"cover points not hit: {', '.join(unhit)}")
    if unused:
        errors.append("exclusions that match nothing: lines " +
                      ", ".join(str(e.number) for e in unused))
    for error in errors:
        say(f"coverage: {error}")
    if errors:
        sys.exit(1)
    say("coverage: passed")


if __name__ == "__main__":
    main()
