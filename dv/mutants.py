#!/usr/bin/env python3
"""Deliberate test bugs (mutants): draw them once, then run each on a copy of the RTL.

draw: picks RTL lines with shuf from a fixed seed, half of them control logic, and
      appends rows to dv/mutants.tsv (never rewrites existing rows). With --since REV
      it picks only lines added or changed since that git revision.
follow: moves the line number of each row whose text has moved to the nearest line
      that still holds it; a row whose text is gone is reported and left as it is.
run:  applies each row whose unit is enabled in dv/mutants_units.txt to a copy of the
      tree, at the nearest line that holds its old text, builds it, runs the row's test
      and reports killed or survived.
"""
import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, 'dv', 'mutants.tsv')
UNITS = os.path.join(ROOT, 'dv', 'mutants_units.txt')
FIELDS = ['id', 'unit', 'file', 'line', 'kind', 'operator', 'old', 'new', 'test']

# fixed operator list, tried in this order on a line; the first that applies is used
OPERATORS = [
    ('eq_to_ne', r'(?<![=!<>])==(?!=)', '!='),
    ('ne_to_eq', r'!=(?!=)', '=='),
    ('and_to_or', r'&&', '||'),
    ('or_to_and', r'\|\|', '&&'),
    ('lt_to_le', r'(?<![<\s])\s<\s(?![<=])', ' <= '),
    ('ge_to_gt', r'\s>=\s', ' > '),
    ('gt_to_ge', r'(?<![>\s-])\s>\s(?![>=])', ' >= '),
    ('plus_to_minus', r"\+\s*1'b1", "- 1'b1"),
    ('minus_to_plus', r"-\s*1'b1", "+ 1'b1"),
    ('drop_not', r'!(?=[a-zA-Z_(])', ''),
    ('true_to_false', r"1'b1", "1'b0"),
    ('false_to_true', r"1'b0", "1'b1"),
    ('bitand_to_bitor', r'(?<![&])&(?![&])', '|'),
    ('bitor_to_bitand', r'(?<![|])\|(?![|])', '&'),
]

# never drawn: declarations, block ends and loop heads, but an "end else if"
# line is a branch and is drawn
SKIP = re.compile(r'\s*(input|output|logic|localparam|parameter|typedef|module|import|end(?!\s+else\s+if\b)|begin|for|`)')
CONTROL = re.compile(r'\b(if|case|valid|ready|state|busy|idle|count|stop|done|grant|full|empty|abort)\b|_(en|valid|ready|state)\b')


def unit_of(path):
    name = os.path.basename(path)
    for prefix, unit in [('tmc_axi_rd', 'axi_rd'), ('tmc_axi_wr', 'axi_wr'), ('tmc_cmf', 'cmf'),
                         ('tmc_clane', 'clane'), ('tmc_classify', 'clane'), ('tmc_cenc', 'clane'),
                         ('tmc_dlane', 'dlane'), ('tmc_d', 'dlane'), ('tmc_crc32', 'dlane'),
                         ('tmc_regs', 'ctl'), ('tmc_queue_mgr', 'ctl'), ('tmc_qm', 'ctl'),
                         ('tmc_desc_fetch', 'ctl'), ('tmc_cpl_writer', 'ctl'), ('tmc_ctl', 'ctl'),
                         ('tmc_dispatch', 'sched'), ('tmc_job_table', 'sched'), ('tmc_ras', 'sched'),
                         ('tmc_sched', 'sched')]:
        if name.startswith(prefix):
            if prefix == 'tmc_d' and name.startswith(('tmc_desc_fetch', 'tmc_dispatch')):
                continue
            return unit
    if '/common/' in path:
        return name[len('tmc_'):-len('.sv')].replace('_enc', '').replace('_dec', '')
    return None


def candidates():
    lines = []
    for folder, _, files in os.walk(os.path.join(ROOT, 'rtl')):
        for name in sorted(files):
            if not name.endswith('.sv') or name.endswith('_pkg.sv') or name == 'tmc_top.sv':
                continue
            path = os.path.relpath(os.path.join(folder, name), ROOT)
            unit = unit_of(path)
            if unit is None:
                continue
            in_assert = False
            for number, text in enumerate(open(os.path.join(ROOT, path)), 1):
                stripped = text.split('//', 1)[0]
                if re.search(r'`ifndef SYNTHESIS|\bassert\b|\bproperty\b|\bcover\b', stripped):
                    in_assert = True
                if in_assert or not stripped.strip() or re.match(SKIP, stripped):
                    continue
                for operator, pattern, replacement in OPERATORS:
                    if re.search(pattern, stripped):
                        kind = 'control' if CONTROL.search(stripped) else 'data'
                        lines.append((path, number, unit, kind))
                        break
    return lines


def apply(text, operator):
    for name, pattern, replacement in OPERATORS:
        if name == operator:
            code, sep, comment = text.partition('//')
            return re.sub(pattern, replacement, code, count=1) + sep + comment
    raise KeyError(operator)


def shuffled(items, seed):
    data = '\n'.join(f'{i}' for i in range(len(items))) + '\n'
    source = b''.join(hashlib.sha256(f'{seed}:{i}'.encode()).digest() for i in range(4096))
    seed_file = os.path.join(ROOT, 'build', 'mutants', 'seed.bin')
    os.makedirs(os.path.dirname(seed_file), exist_ok=True)
    open(seed_file, 'wb').write(source)
    order = subprocess.run(['shuf', f'--random-source={seed_file}'], input=data, text=True,
                           capture_output=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [row for row in csv.DictReader((l for l in handle if not l.startswith('#')), delimiter='\t')]


def changed_lines(revision):
    """(file, line) of every RTL line added or changed since the revision."""
    diff = subprocess.run(['git', 'diff', '-U0', revision, '--', 'rtl'], cwd=ROOT, text=True,
                          capture_output=True, check=True).stdout
    lines = set()
    path = None
    for text in diff.split('\n'):
        if text.startswith('+++ '):
            path = text[len('+++ b/'):] if text != '+++ /dev/null' else None
        match = re.match(r'@@ -\S+ \+(\d+)(?:,(\d+))? @@', text)
        if match and path:
            first, count = int(match.group(1)), int(match.group(2) or 1)
            lines.update((path, n) for n in range(first, first + count))
    return lines


def draw(args, tests):
    rows = read_table()
    taken = {(r['file'], r['line']) for r in rows}
    pool = [c for c in candidates() if (c[0], str(c[1])) not in taken]
    if args.since:
        changed = changed_lines(args.since)
        pool = [c for c in pool if (c[0], c[1]) in changed]
    want = {'control': args.count // 2, 'data': args.count - args.count // 2}
    # rows whose line is gone leave the table, so number on from the highest id
    last = max((int(r['id'][1:]) for r in rows), default=0)
    new = []
    for path, number, unit, kind in shuffled(pool, args.seed):
        if want[kind] == 0:
            continue
        text = open(os.path.join(ROOT, path)).read().split('\n')[number - 1]
        for operator, pattern, _ in OPERATORS:
            if re.search(pattern, text.split('//', 1)[0]):
                break
        want[kind] -= 1
        new.append(dict(id=f'M{last + len(new) + 1:02d}', unit=unit, file=path, line=number,
                        kind=kind, operator=operator, old=text.strip(), new=apply(text, operator).strip(),
                        test=tests.get(unit, '')))
    with open(TABLE, 'a') as handle:
        if not rows:
            handle.write('# deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n')
            handle.write('\t'.join(FIELDS) + '\n')
        for row in new:
            handle.write('\t'.join(str(row[f]) for f in FIELDS) + '\n')
    print(f'drew {len(new)} rows into {os.path.relpath(TABLE, ROOT)}')
    for kind, missing in want.items():
        if missing:
            print(f'{missing} {kind} rows short: the pool holds too few {kind} lines')


def follow():
    with open(TABLE) as handle:
        text = handle.read().split('\n')
    moved = gone = 0
    for index, line in enumerate(text):
        if line.startswith('#') or not line.strip() or line.startswith('id\t'):
            continue
        fields = line.split('\t')
        row = dict(zip(FIELDS, fields))
        source = open(os.path.join(ROOT, row['file'])).read().split('\n')
        number = int(row['line'])
        if number <= len(source) and source[number - 1].strip() == row['old']:
            continue
        hits = [n for n, s in enumerate(source, 1) if s.strip() == row['old']]
        if not hits:
            gone += 1
            print(f'{row["id"]} {row["file"]}:{number} text gone: {row["old"]}')
            continue
        best = min(hits, key=lambda n: abs(n - number))
        fields[FIELDS.index('line')] = str(best)
        text[index] = '\t'.join(fields)
        moved += 1
        print(f'{row["id"]} {row["file"]}:{number} -> {best}')
    with open(TABLE, 'w') as handle:
        handle.write('\n'.join(text))
    print(f'{moved} rows moved, {gone} rows whose text is gone')
    return 1 if gone else 0


def run_group(command, cwd, timeout):
    """Exit code of a command, or None when it ran past the timeout.

    The command starts a session of its own, and a time-out kills the whole
    group, because the simulator would otherwise run on after the script that
    started it was killed.
    """
    process = subprocess.Popen(command, cwd=cwd, start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        return None
    finally:
        if process.returncode is None:
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
            process.wait()


def run_one(row, args, manifest):
    work = os.path.join(args.build, row['id'])
    shutil.rmtree(work, ignore_errors=True)
    for part in ('rtl', 'dv', 'tools'):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(work, part))
    if row['file']:
        path = os.path.join(work, row['file'])
        lines = open(path).read().split('\n')
        # a row whose line has moved takes the nearest line with its text, as follow does
        number = int(row['line'])
        hits = [n for n, text in enumerate(lines, 1) if text.strip() == row['old']]
        if not hits:
            return row, 'line gone', ''
        number = min(hits, key=lambda n: abs(n - number))
        row = dict(row, line=str(number))
        lines[number - 1] = lines[number - 1].replace(row['old'], row['new'])
        open(path, 'w').write('\n'.join(lines))
    test = manifest[row['test']]
    log = os.path.join(work, 'run.log')
    sim = os.path.join(work, 'tools', os.path.basename(args.sim))
    extra = [os.path.expandvars(w) for w in test['extra']]
    env = dict(os.environ, SIM_LINT_ONLY='1')
    if subprocess.run([sim, test['filelist'], test['top'], test['seed'], log + '.build'] + extra,
                      cwd=work, env=env).returncode != 0:
        return row, 'no build', log + '.build'
    code = run_group([sim, test['filelist'], test['top'], test['seed'], log] + extra, work, args.timeout)
    if code is None:
        return row, 'timeout', log
    text = open(log, errors='replace').read()
    passed = code == 0 and re.search(r'^TEST PASSED\b', text, re.M) and not re.search(r'^TEST FAILED\b', text, re.M)
    return row, 'survived' if passed else 'killed', log


def run(args):
    sys.path.insert(0, os.path.join(ROOT, 'dv'))
    import regress
    manifest = {t['name']: t for m in ('tests.txt', os.path.join('tests', 'top_tests.txt'))
                for t in regress.load(os.path.join(ROOT, 'dv', m))}
    enabled = set()
    if os.path.exists(UNITS):
        enabled = {l.split('#')[0].strip() for l in open(UNITS)
                   if not re.match(r'\s*(waive|proved|known)\s', l)} - {''}
    waived = {}
    proved = {}
    known = {}
    for line in open(UNITS) if os.path.exists(UNITS) else []:
        match = re.match(r'\s*(waive|proved|known)\s+(\S+)\s+(.*)', line)
        if match:
            dict(waive=waived, proved=proved, known=known)[match.group(1)][match.group(2)] = match.group(3)
    if len(waived) > 2:
        print(f'more than two waivers: {" ".join(sorted(waived))}')
        print('0 passed, 1 failed')
        return 1
    rows = [r for r in read_table() if r['unit'] in enabled]
    if not rows:
        print('no unit enabled for mutants')
        print('0 passed, 0 failed')
        return 0
    killed = failed = known_failed = 0

    # each copy holds one of the job slots that CI shares between its steps
    def run_held(row):
        with regress.SLOTS.hold():
            return run_one(row, args, manifest)

    # every test first runs on an unchanged copy, so a failure of the copy itself is never a kill
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        pristine = [dict(id=f'base-{name}', file='', test=name) for name in sorted({r['test'] for r in rows})]
        for row, verdict, log in pool.map(run_held, pristine):
            baseline[row['test']] = verdict
            print(f'{row["id"]} {"":7s} unchanged copy {verdict}')
    rows_ok = [r for r in rows if baseline.get(r['test']) == 'survived']
    for row in rows:
        if row not in rows_ok:
            failed += 1
            print(f'{row["id"]} {row["unit"]:7s} test {row["test"]} fails on an unchanged copy')
    rows = rows_ok
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, verdict, log in pool.map(run_held, rows):
            note = ''
            if verdict == 'killed':
                killed += 1
            elif verdict == 'survived' and row['id'] in waived:
                note = f' (waived: {waived[row["id"]]})'
                killed += 1
            elif verdict == 'survived' and row['id'] in proved:
                note = f' (proved equivalent: {proved[row["id"]]})'
                killed += 1
            elif row['id'] in known:
                note = f' (known issue: {known[row["id"]]})'
                known_failed += 1
            else:
                failed += 1
            print(f'{row["id"]} {row["unit"]:7s} {row["file"]}:{row["line"]} {row["operator"]:16s} {verdict}{note}')
    if known_failed:
        print(f'{known_failed} survivor(s) named in the known-issues list; they do not fail the run')
    print(f'{killed} passed, {failed + known_failed} failed')
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest='command', required=True)
    d = sub.add_parser('draw')
    d.add_argument('--count', type=int, default=30)
    d.add_argument('--seed', default='tellurite')
    d.add_argument('--test', action='append', default=[], help='UNIT=TEST')
    d.add_argument('--since', help='git revision: draw only from lines changed since it')
    sub.add_parser('follow')
    r = sub.add_parser('run')
    r.add_argument('--sim', required=True)
    r.add_argument('--build', default=os.path.join(ROOT, 'build', 'mutants'))
    r.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    r.add_argument('--timeout', type=int, default=600)
    args = parser.parse_args()
    if args.command == 'draw':
        draw(args, dict(t.split('=', 1) for t in args.test))
        return 0
    if args.command == 'follow':
        return follow()
    args.build = os.path.abspath(args.build)
    return run(args)


if __name__ == '__main__':
    sys.exit(main())
