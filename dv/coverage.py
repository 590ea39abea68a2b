#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the CI test list in Verilator."""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from regress import LONG, ROOT, SLOTS, run, select  # noqa: E402

MANIFESTS = ['dv/tests.txt', 'dv/tests/top_tests.txt']
EXCLUDE = 'dv/coverage_exclude.txt'
VERILATOR_KNOWN = 'dv/coverage_known.txt'
SKIP = 'dv/coverage_skip.txt'
CONFIG = 'dv/coverage.vlt'
LINE_GOAL = 90.0
BRANCH_GOAL = 90.0

# The target rows measure their targets in full in make test. Here they run on
# fewer pages, which reach the same code in far less time, and a total row
# over parts that ran short is left to make test. The latency rows count their
# D and E pages with a plusarg of their own, so that count is cut as well, to
# one page of each kind.
SHORT_PAGES = [(re.compile(r'top_detect_\d+$'), {'PAGES': 500}),
               (re.compile(r'top_(pasid_|dict_)?(throughput|ratio)(_\d)?$'), {'PAGES': 128}),
               (re.compile(r'top_(pasid_)?latency$'), {'PAGES': 2, 'DE_PAGES': 1, 'FGH_PAGES': 1})]

VFLAGS = ['--binary', '--timing', '--assert', '--timescale', '1ns/1ps', '-Wno-fatal',
          '--x-initial', 'unique', '--x-assign', 'unique', '--coverage-line', '--coverage-user']

# The build of the long rows is optimised, and so is that of the match
# finder's testbench, one of whose rows takes 13 CPU-s at -O1 against 80 at
# -O0 for 50 CPU-s more of build. Every other build is not, because its rows
# run for seconds and its C++ would take minutes at -O1.
OPT_LONG = 'OPT_FAST=-O1 OPT_SLOW=-O0'
OPT_SHORT = 'OPT_FAST=-O0 OPT_SLOW=-O0'
OPT_FILELISTS = {'dv/unit/cmf/tmc_cmf_tb.f'}

# Every build compiles the same run-time library of Verilator, which is most
# of the C++ of a unit testbench, so ccache keeps it from the first build.
if shutil.which('ccache'):
    VFLAGS += ['-MAKEFLAGS', 'OBJCACHE=ccache']

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def split_extra(words):
    """Sort a row's extra words into build inputs and run arguments."""
    libraries, sources, plusargs = [], [], []
    for word in (os.path.expandvars(w) for w in words):
        if word.startswith('+'):
            plusargs.append(word)
        elif word.startswith('random-init:'):
            plusargs += ['+verilator+rand+reset+2', '+verilator+seed+' + word.split(':', 1)[1]]
        elif word.endswith(('.so', '.a', '.o')):
            libraries.append(os.path.abspath(os.path.join(ROOT, word)))
        elif word.endswith('.c'):
            sources.append(word)
        else:
            sys.exit(f'coverage: cannot place extra word {word!r}')
    return libraries, sources, plusargs


class Build:
    def __init__(self, name, filelist, top, libraries, sources, directory):
        self.name = name
        self.filelist = filelist
        self.top = top
        self.libraries = libraries
        self.sources = sources
        self.directory = directory
        self.binary = os.path.join(directory, 'vsim')
        self.log = os.path.join(directory, 'build.log')
        self.ok = None
        self.done = threading.Event()
        self.seconds = 0.0
        self.first = False

    # A build holds one job slot and compiles on that slot's CPU. The build of
    # the long rows holds none, starts at once and compiles on every core,
    # because it and the longest run after it are the longest chain of the step.
    def run(self, jobs, timeout):
        if self.first:
            return self.build(jobs, timeout)
        with SLOTS.hold():
            return self.build(jobs, timeout)

    def build(self, jobs, timeout):
        start = time.time()
        os.makedirs(self.directory, exist_ok=True)
        libraries = list(self.libraries)
        with open(self.log, 'w') as log:
            if self.sources:
                # C sources are compiled as C, not by the testbench's C++ build
                shared = os.path.join(self.directory, 'libtb_c.so')
                command = ['cc', '-O2', '-fPIC', '-shared', '-o', shared] + \
                    [os.path.join(ROOT, s) for s in self.sources] + ['-llz4', '-lz']
                log.write(' '.join(command) + '\n')
                log.flush()
                if subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode:
                    return self.finish(False, start)
                libraries.append(shared)
            optimised = self.first or self.filelist in OPT_FILELISTS
            command = ['verilator'] + VFLAGS + ['-MAKEFLAGS', OPT_LONG if optimised else OPT_SHORT,
                                                '-j', str(jobs), CONFIG, '-f', self.filelist,
                                                '--top', self.top,
                                                '-Mdir', os.path.join(self.directory, 'obj'),
                                                '-o', '../vsim'] + libraries + \
                ['-LDFLAGS', '-llz4 -lz -Wl,-rpath,' + ':'.join(sorted({os.path.dirname(l) for l in libraries}) or ['.'])]
            log.write(' '.join(command) + '\n')
            log.flush()
            try:
                code = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                      timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                code = 'timeout'
        return self.finish(code == 0 and os.path.exists(self.binary), start)

    def finish(self, ok, start):
        self.ok = ok
        self.seconds = time.time() - start
        self.done.set()
        say(f'{"BUILT" if ok else "BUILD FAILED":20s} {self.name:32s} {self.seconds:7.1f} s  '
            f'{os.path.relpath(self.log, ROOT)}')
        return ok


def shorten(test):
    for pattern, counts in SHORT_PAGES:
        if pattern.match(test['name']):
            extra = [word for word in test['extra']
                     if not (word.startswith('+') and word[1:].split('=', 1)[0] in counts)]
            return dict(test, extra=extra + [f'+{name}={count}' for name, count in counts.items()])
    return test


def run_test(test, build, directory, timeout):
    build.done.wait()
    log = os.path.join(directory, test['name'] + '.log')
    data = os.path.join(directory, test['name'] + '.dat')
    if os.path.exists(data):
        os.remove(data)
    if not build.ok:
        with open(log, 'w') as handle:
            handle.write(f'no binary: build {build.name} failed\n')
        return test, False, 'build', 0.0, log, []
    _, _, plusargs = split_extra(test['extra'])
    command = [build.binary, '+verilator+seed+' + test['seed']] + plusargs + \
        ['+verilator+coverage+file+' + data]
    try:
        with open(log, 'w') as handle, SLOTS.hold(LONG.match(test['name']) is not None):
            start = time.time()
            code = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        code = 'timeout'
    text = open(log, errors='replace').read()
    passed = code == 0 and re.search(r'^TEST PASSED\b', text, re.M) is not None \
        and re.search(r'^TEST FAILED\b', text, re.M) is None
    if not os.path.exists(data):
        # a run that leaves no coverage file counts as failed
        passed = False
        code = f'{code}, no coverage file'
    return test, passed, code, time.time() - start, log, re.findall(r'^FIGURE .*$', text, re.M)


def whole_top(filelist):
    """True when a file list pulls in the whole block."""
    with open(os.path.join(ROOT, filelist)) as handle:
        return any(line.split()[:2] == ['-f', 'rtl/tmc_top.f'] for line in handle)


def read_rules():
    """Exclusions and explained empty bins: KIND WHERE PATTERN REASON..."""
    rules = []
    with open(os.path.join(ROOT, EXCLUDE)) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith('#'):
                continue
            words = text.split(None, 3)
            if len(words) < 4 or words[0] not in ('line', 'branch', 'any', 'bin'):
                sys.exit(f'{EXCLUDE}:{number}: expected line|branch|any|bin WHERE PATTERN REASON')
            rules.append(dict(kind=words[0], where=words[1], pattern=re.compile(words[2]),
                              reason=words[3], number=number, matched=0, hit=0))
    return rules


def read_known():
    known = {}
    path = os.path.join(ROOT, VERILATOR_KNOWN)
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split('#', 1)[0].split(None, 1)
                if words:
                    known[words[0]] = words[1].strip() if len(words) > 1 else ''
    return known


def parse_points(path):
    """Yield (keys, count) for every point of a coverage data file."""
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors='replace') as handle:
        header = handle.readline()
        if not header.startswith('# SystemC::Coverage'):
            raise ValueError(f'{path}: not a coverage data file')
        for number, line in enumerate(handle, 2):
            match = record.match(line.rstrip('\n'))
            if not match:
                raise ValueError(f'{path}:{number}: unparsed line')
            keys = {}
            for field in match.group(1).split('\x01')[1:]:
                name, _, value = field.partition('\x02')
                keys[name] = value
            yield keys, int(match.group(2))


def source_line(cache, path, number):
    if path not in cache:
        try:
            with open(os.path.join(ROOT, path), errors='replace') as handle:
                cache[path] = handle.read().split('\n')
        except OSError:
            cache[path] = []
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ''


def enclosing_function(cache, path, number):
    """Name of the function whose body holds a source line, or ''."""
    source_line(cache, path, number)
    for index in range(number - 1, -1, -1):
        text = cache[path][index] if index < len(cache[path]) else ''
        if re.search(r'\bendfunction\b', text) and index != number - 1:
            return ''
        match = re.search(r'\bfunction\b.*?(\w+)\s*\(', text)
        if match:
            return match.group(1)
    return ''


def point_key(keys):
    """A bin's name, or (path, line, column, kind, comment) of an rtl/ point, or None."""
    kind = keys.get('t', '')
    path = keys.get('f', '')
    if kind == 'covergroup':
        return bin_name(keys)
    if kind not in ('line', 'branch') or not path.startswith('rtl/'):
        return None
    return (path, int(keys.get('l', 0)), keys.get('n', ''), kind, keys.get('o', ''))


def report(merged, rules, out, echo=True):
    code_points = {}
    bins = {}
    for keys, count in parse_points(merged):
        key = point_key(keys)
        if key is None:
            continue
        if isinstance(key, str):
            bins[key] = bins.get(key, 0) + count
        else:
            code_points[key] = code_points.get(key, 0) + count
    if not code_points:
        raise ValueError(f'{merged}: no line or branch point of rtl/')

    cache = {}
    modules = {}
    excluded = []
    for (path, line, column, kind, comment), count in sorted(code_points.items()):
        module = os.path.splitext(os.path.basename(path))[0]
        text = source_line(cache, path, line)
        scope = 'function:' + enclosing_function(cache, path, line)
        rule = next((r for r in rules if r['kind'] in (kind, 'any') and r['where'] == module
                     and (r['pattern'].search(text) if not r['pattern'].pattern.startswith('function:')
                          else r['pattern'].fullmatch(scope))), None)
        if rule:
            rule['matched'] += 1
            if count:
                rule['hit'] += 1
            excluded.append((module, line, kind, count, rule))
            continue
        figures = modules.setdefault(module, {'line': [0, 0], 'branch': [0, 0]})
        figures[kind][1] += 1
        if count:
            figures[kind][0] += 1

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    lines = ['Line and branch coverage of rtl/ (points hit / points)', '',
             f'{"module":24s} {"lines":>15s} {"":>7s}  {"branches":>15s} {"":>7s}']
    total = {'line': [0, 0], 'branch': [0, 0]}
    for module in sorted(modules):
        figures = modules[module]
        for kind in total:
            total[kind][0] += figures[kind][0]
            total[kind][1] += figures[kind][1]
        lines.append(f'{module:24s} {figures["line"][0]:7d}/{figures["line"][1]:<7d} '
                     f'{percent(figures["line"]):6.1f}%  {figures["branch"][0]:7d}/'
                     f'{figures["branch"][1]:<7d} {percent(figures["branch"]):6.1f}%')
    lines.append(f'{"total":24s} {total["line"][0]:7d}/{total["line"][1]:<7d} '
                 f'{percent(total["line"]):6.1f}%  {total["branch"][0]:7d}/'
                 f'{total["branch"][1]:<7d} {percent(total["branch"]):6.1f}%')
    problems = []
    if percent(total['line']) < LINE_GOAL:
        problems.append(f'line coverage {percent(total["line"]):.1f}% is below {LINE_GOAL:.0f}%')
    if percent(total['branch']) < BRANCH_GOAL:
        problems.append(f'branch coverage {percent(total["branch"]):.1f}% is below {BRANCH_GOAL:.0f}%')

    lines += ['', f'Exclusions ({EXCLUDE})']
    for rule in rules:
        if rule['kind'] == 'bin':
            continue
        lines.append(f'  line {rule["number"]}: {rule["kind"]} {rule["where"]} '
                     f'{rule["pattern"].pattern}: {rule["matched"]} points, {rule["hit"]} hit')
        if not rule['matched']:
            problems.append(f'{EXCLUDE}:{rule["number"]} matches no point')
        if rule['hit']:
            problems.append(f'{EXCLUDE}:{rule["number"]} excludes a point that a test reached')

    lines += ['', 'Cover points (count of every bin)']
    if not bins:
        problems.append('no cover-point bin in the coverage data')
    explained = [r for r in rules if r['kind'] == 'bin']
    unexplained = 0
    for name in sorted(bins):
        count = bins[name]
        note = ''
        if not count:
            rule = next((r for r in explained if r['where'] == name.split('.')[0]
                         and r['pattern'].search(name)), None)
            if rule:
                rule['matched'] += 1
                note = f'  empty: {rule["reason"]}'
            else:
                note = '  empty, no reason given'
                unexplained += 1
        lines.append(f'  {name:64s} {count:10d}{note}')
    for rule in explained:
        if not rule['matched']:
            problems.append(f'{EXCLUDE}:{rule["number"]} names no empty bin')
    if unexplained:
        problems.append(f'{unexplained} empty bins have no reason in {EXCLUDE} (listed above)')
    empty = sum(1 for count in bins.values() if not count)
    lines.append(f'  {len(bins)} bins, {empty} empty')

    with open(out, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    if echo:
        for line in lines:
            print(line)
    return problems


def bin_name(keys):
    """covergroup.coverpoint.bin from a covergroup point."""
    return re.sub(r'^__vlAnonCG_', '', keys.get('h', ''))


def read_skip():
    names = set()
    path = os.path.join(ROOT, SKIP)
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                names.update(line.split('#', 1)[0].split())
    return names


def hit_points(path, index):
    """Numbers of the points that a data file hits, numbered in index as met."""
    points = set()
    for keys, count in parse_points(path):
        key = point_key(keys)
        if count and key is not None:
            points.add(index.setdefault(key, len(index)))
    return points


def choose(hits, seconds):
    """Rows that keep every point hit by min(2, rows that hit it) of them."""
    hitters = {}
    for points in hits.values():
        for point in points:
            hitters[point] = hitters.get(point, 0) + 1
    need = {point: min(2, count) for point, count in hitters.items()}

    # most points still wanted per second first
    kept = []
    left = set(hits)
    while any(need.values()):
        def gain(name):
            return sum(1 for point in hits[name] if need[point]) / max(seconds[name], 0.1)
        best = max(sorted(left), key=gain)
        kept.append(best)
        left.remove(best)
        for point in hits[best]:
            if need[point]:
                need[point] -= 1

    # then drop every kept row that the others make up for, longest first
    cover = {}
    for name in kept:
        for point in hits[name]:
            cover[point] = cover.get(point, 0) + 1
    for name in sorted(kept, key=lambda n: -seconds[n]):
        if all(cover[point] > min(2, hitters[point]) for point in hits[name]):
            kept.remove(name)
            for point in hits[name]:
                cover[point] -= 1
    return kept


def merge_and_report(data, build_root, name):
    merged = os.path.join(build_root, name + '.dat')
    if os.path.exists(merged):
        os.remove(merged)
    subprocess.run(['verilator_coverage', '--write', merged] + data, cwd=ROOT,
                   stdout=subprocess.DEVNULL, check=True)
    out = os.path.join(build_root, name + '.txt')
    problems = report(merged, read_rules(), out, echo=False)
    # bins compare as hit or empty, because their counts add up over the rows
    with open(out) as handle:
        text = re.sub(r'^  (\S+) +[1-9]\d*$', r'  \1 hit', handle.read(), flags=re.M)
    return text, problems


def rank(tests, build_root, run_dir):
    """Write the skip list from the data and run times of a full coverage run."""
    if not os.path.exists(os.path.join(run_dir, 'whole_list')):
        sys.exit('coverage: the data is not that of a whole list; run make coverage COVERAGE_ALL=1 first')
    rows = [t['name'] for t in tests if t['filelist'] not in ('make', 'total')]
    index = {}
    hits = {}
    seconds = {}
    for name in rows:
        data = os.path.join(run_dir, name + '.dat')
        if not os.path.exists(data):
            say(f'{name}: no data file, so it is not ranked and always runs')
            continue
        # the CPU time that the run prints, because its wall time depends on the load
        with open(os.path.join(run_dir, name + '.log'), errors='replace') as handle:
            match = re.search(r'^- Verilator: cpu ([\d.]+) s', handle.read(), re.M)
        if not match:
            say(f'{name}: no CPU time in its log, so it is not ranked and always runs')
            continue
        seconds[name] = float(match.group(1))
        hits[name] = hit_points(data, index)
    kept = choose(hits, seconds)
    skipped = sorted(set(hits) - set(kept))
    total = sum(seconds.values())
    kept_seconds = sum(seconds[n] for n in kept)
    for name in kept:
        say(f'{"KEPT":20s} {name:32s} {seconds[name]:7.1f} s')

    # the kept rows must give the whole list's report, bin for bin
    full_text, full_problems = merge_and_report([os.path.join(run_dir, n + '.dat') for n in sorted(hits)],
                                    build_root, 'rank_all')
    kept_text, kept_problems = merge_and_report([os.path.join(run_dir, n + '.dat') for n in sorted(kept)],
                                    build_root, 'rank_kept')
    if full_text != kept_text or full_problems != kept_problems:
        sys.exit('coverage: the kept rows do not give the report of all rows '
                 '(compare rank_all.txt and rank_kept.txt)')

    lines = ['# Generated by make coverage-rank from the data of make coverage COVERAGE_ALL=1.',
             '# Rows that make coverage does not run. Every line, branch and bin point that',
             '# the full list hits stays hit by two kept rows, or by the one row that hits it.',
             f'# {len(kept)} of {len(hits)} rows kept, {kept_seconds:.0f} of {total:.0f} CPU-seconds.'] + skipped
    with open(os.path.join(ROOT, SKIP), 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    print(f'{len(kept)} of {len(hits)} rows kept ({kept_seconds:.0f} of {total:.0f} s), '
          f'{len(skipped)} written to {SKIP}; their report equals that of all rows')
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'coverage'))
    parser.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    parser.add_argument('--top-jobs', type=int, default=0)
    parser.add_argument('--timeout', type=int, default=3600)
    parser.add_argument('--only', default='')
    parser.add_argument('--report-only', action='store_true')
    parser.add_argument('--all', action='store_true', help='run the rows of the skip list too')
    parser.add_argument('--rank', action='store_true', help='write the skip list from the last full run')
    args = parser.parse_args()
    build_root = os.path.abspath(args.build)
    run_dir = os.path.join(build_root, 'run')
    os.makedirs(run_dir, exist_ok=True)
    for tool in ('verilator', 'verilator_coverage', 'cc'):
        if not shutil.which(tool):
            sys.exit(f'coverage: {tool} is not on PATH')
    rules = read_rules()
    known = read_known()
    os.environ.setdefault('CCACHE_DIR', os.path.join(build_root, 'ccache'))
    start = time.time()

    tests = select([os.path.join(ROOT, m) for m in MANIFESTS], args.only)
    if not tests:
        sys.exit('no test selected')
    if args.rank:
        return rank(tests, build_root, run_dir)
    skip = set() if args.all else read_skip()
    builds = {}
    simulated = []
    totals = []
    short = {t['name'] for t in tests if shorten(t) is not t}
    for test in tests:
        if test['name'] in skip:
            say(f'{"NOT RUN":20s} {test["name"]:32s} ranked out ({SKIP})')
            continue
        if test['filelist'] == 'make':
            say(f'{"NOT RUN":20s} {test["name"]:32s} runs no RTL (make {test["top"]}), so only make test runs it')
            continue
        if test['filelist'] == 'total':
            if skip & set(test['extra']):
                say(f'{"NOT RUN":20s} {test["name"]:32s} a part is ranked out ({SKIP})')
            elif short & set(test['extra']):
                say(f'{"NOT RUN":20s} {test["name"]:32s} its parts run short here, so only make test runs it')
            else:
                totals.append(test)
            continue
        test = shorten(test)
        libraries, sources, _ = split_extra(test['extra'])
        key = (test['filelist'], test['top'], tuple(libraries), tuple(sources))
        if key not in builds:
            name = test['name']
            builds[key] = Build(name, test['filelist'], test['top'], libraries, sources,
                                os.path.join(build_root, 'obj', name))
        simulated.append((test, builds[key]))
        if LONG.match(test['name']):
            builds[key].first = True
    # should the ranking drop every long row, the top-level build still goes first
    tops = [b for b in builds.values() if whole_top(b.filelist)]
    if not args.only and tops and not any(b.first for b in builds.values()):
        max(tops, key=lambda b: sum(1 for _, owner in simulated if owner is b)).first = True

    counts = dict(passed=0, failed=0, known=0)
    failures = []

    def count(result):
        test, passed, code, seconds, log, figures = result
        if passed:
            verdict = 'PASS'
            counts['passed'] += 1
        elif test['kind'] == 'known' or test['name'] in known:
            verdict = 'FAIL (known issue)'
            counts['known'] += 1
        else:
            verdict = 'FAIL'
            counts['failed'] += 1
            failures.append(test['name'])
        say(f'{verdict:20s} {test["name"]:32s} {seconds:7.1f} s  exit {code}  '
            f'{os.path.relpath(log, ROOT)}')
        for figure in figures:
            say(f'    {figure}')

    # only the data of a whole list may be ranked, so a partial run drops the mark
    whole_list = os.path.join(run_dir, 'whole_list')
    if not args.report_only and os.path.exists(whole_list):
        os.remove(whole_list)

    if not args.report_only:
        # the build of the long rows takes every job, and the others and the runs fill in
        top_jobs = args.top_jobs or args.jobs
        ordered = sorted(builds.values(), key=lambda b: (not b.first, not whole_top(b.filelist)))
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:

            # rows queue once their binary exists, so that no worker waits on a build
            def build_then_queue(build):
                build.run(top_jobs if build.first else 1, args.timeout)
                return [pool.submit(run_test, test, build, run_dir, args.timeout)
                        for test, owner in simulated if owner is build]

            pending = {pool.submit(build_then_queue, build) for build in ordered}
            while pending:
                done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    result = future.result()
                    if isinstance(result, list):
                        pending.update(result)
                    else:
                        count(result)
        for test in totals:
            count(run(test, run_dir, None, args.timeout))

    problems = [f'build {b.name} failed ({os.path.relpath(b.log, ROOT)})'
                for b in builds.values() if b.ok is False]
    expected = {os.path.join(run_dir, t['name'] + '.dat') for t, _ in simulated}
    data = sorted(path for path in expected if os.path.exists(path))
    missing = sorted(expected - set(data))
    known_rows = {t['name'] for t, _ in simulated if t['kind'] == 'known'}
    for path in missing:
        name = os.path.basename(path)[:-4]
        if name in known or name in known_rows:
            say(f'no coverage file from {name}, a known failure; its points count as not hit')
        else:
            problems.append(f'no coverage file from {name}')
    merged = os.path.join(build_root, 'merged.dat')
    annotated = os.path.join(build_root, 'annotated')
    if data:
        if os.path.exists(merged):
            os.remove(merged)
        shutil.rmtree(annotated, ignore_errors=True)
        code = subprocess.run(['verilator_coverage', '--write', merged] + data, cwd=ROOT,
                              stdout=subprocess.DEVNULL).returncode
        if code or not os.path.exists(merged):
            problems.append('verilator_coverage could not merge the data')
        else:
            subprocess.run(['verilator_coverage', '--annotate', annotated, '--annotate-min', '1',
                            merged], cwd=ROOT, stdout=subprocess.DEVNULL)
            try:
                problems += report(merged, rules, os.path.join(build_root, 'report.txt'))
            except ValueError as error:
                problems.append(str(error))
    else:
        problems.append('no coverage data')

    if args.all and not args.only and not args.report_only:
        open(whole_list, 'w').close()

    minutes = (time.time() - start) / 60
    print(f'coverage run took {minutes:.1f} minutes; annotated sources in '
          f'{os.path.relpath(annotated, ROOT)}')
    for problem in problems:
        print(f'COVERAGE FAIL: {problem}')
    for name in failures:
        print(f'COVERAGE FAIL: test {name} failed in Verilator')
    if counts['known']:
        print(f'{counts["known"]} test(s) failed that the known-issues list names; they do not fail the run')
    print(f'{counts["passed"]} passed, {counts["failed"] + counts["known"]} failed')
    return 1 if problems or counts['failed'] else 0


if __name__ == '__main__':
    sys.exit(main())
