#!/usr/bin/env python3
"""Run one row of a test list over a range of seeds and name the seeds that fail.

The row is chosen by its name, or by the test name that follows "top_". Its seed
column, its +SEED plusarg and its random-init seed all take each new seed in turn.
A unit testbench reads +seed instead, and a unit row that has none gets one, since
its testbench would otherwise start every run from its own default seed.
A run passes as it does in dv/regress.py.
"""
import argparse
import concurrent.futures
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import regress  # noqa: E402


def choose(tests, wanted):
    for test in tests:
        if test['name'] in (wanted, 'top_' + wanted):
            return test
    for test in tests:
        if test['name'].startswith(('top_' + wanted + '_', wanted + '_')):
            return test
    sys.exit(f'no row for test {wanted}')


def reseed(test, seed):
    extra = []
    for word in test['extra']:
        word = re.sub(r'^\+(SEED|seed)=\d+$', rf'+\g<1>={seed}', word)
        word = re.sub(r'^random-init:\d+$', f'random-init:{seed}', word)
        extra.append(word)
    if not any(re.match(r'^\+(SEED|seed)=', word) for word in extra):
        extra.append(f'+seed={seed}')
    return dict(test, name=f'{test["name"]}_seed{seed}', seed=str(seed), extra=extra)


def first_error(log):
    if not os.path.exists(log):
        return 'no log'
    with open(log, errors='replace') as handle:
        for line in handle:
            if re.search(r'ERROR|[Aa]ssert|TEST FAILED|[Ff]atal', line):
                return line.strip()[:200]
    return 'no error line'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--manifest', default=os.path.join(regress.ROOT, 'dv', 'tests',
                                                           'top_tests.txt'))
    parser.add_argument('--build', default=os.path.join(regress.ROOT, 'build', 'seeds'))
    parser.add_argument('--sim', required=True)
    parser.add_argument('--test', required=True)
    parser.add_argument('--first', type=int, default=1)
    parser.add_argument('--count', type=int, default=20)
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--timeout', type=int, default=900)
    args = parser.parse_args()
    row = choose(regress.load(args.manifest), args.test)
    if row['filelist'] == 'make':
        sys.exit(f'{row["name"]} runs a make target and takes no seed')
    if row['filelist'] == 'total':
        sys.exit(f'{row["name"]} adds up the rows {", ".join(row["extra"])}; name one of them')
    build = os.path.join(args.build, row['name'])
    os.makedirs(build, exist_ok=True)
    seeds = range(args.first, args.first + args.count)
    failing = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(regress.run, reseed(row, seed), build, args.sim, args.timeout)
                   for seed in seeds]
        for future in concurrent.futures.as_completed(futures):
            test, passed, code, seconds, log, figures = future.result()
            if passed:
                print(f'PASS {test["name"]:40s} {seconds:7.1f} s', flush=True)
            else:
                failing.append(int(test['seed']))
                print(f'FAIL {test["name"]:40s} {seconds:7.1f} s  exit {code}  '
                      f'{os.path.relpath(log, regress.ROOT)}', flush=True)
                print(f'    {first_error(log)}', flush=True)
    failing.sort()
    print(f'{row["name"]} seeds {args.first} to {args.first + args.count - 1}')
    print('failing seeds: ' + (' '.join(str(seed) for seed in failing) or 'none'))
    print(f'{args.count - len(failing)} passed, {len(failing)} failed')
    return 1 if failing else 0


if __name__ == '__main__':
    sys.exit(main())
