#!/usr/bin/env python3
"""Add up the logs of the detect rows that share the 20,000 corrupted pages.

Usage: detect_total.py LOG... Each log must hold its page range and one line
per corruption kind. The ranges must cover pages 0 to 19,999 exactly once.
Prints the figures of the whole run and TEST PASSED or TEST FAILED.
"""
import re
import sys

PAGES = 20_000
TARGET_PER_MILLE = 999
KINDS = ['one bit flip', 'several bit flips', 'truncation', 'splice']


def main(logs):
    problems = []
    ranges = []
    sums = {kind: [0] * 5 for kind in KINDS}
    misses = []
    for log in logs:
        try:
            with open(log, errors='replace') as handle:
                text = handle.read()
        except OSError:
            problems.append(f'{log}: no log')
            continue
        match = re.search(r'^FIGURE detect: pages (\d+) to (\d+)$', text, re.M)
        if not match:
            problems.append(f'{log}: no page range')
            continue
        ranges.append((int(match[1]), int(match[2]), log))
        for kind in KINDS:
            match = re.search(rf'^FIGURE detect: {kind}: (\d+) pages, parser (\d+), stream CRC '
                              r'(\d+), page CRC (\d+), missed (\d+)$', text, re.M)
            if not match:
                problems.append(f'{log}: no line for {kind}')
                continue
            for index in range(5):
                sums[kind][index] += int(match[index + 1])
        misses += re.findall(r'^FIGURE detect: missed: (.*)$', text, re.M)

    # the parts must tile the page numbers
    following = 0
    for low, high, log in sorted(ranges):
        if low != following:
            problems.append(f'{log}: starts at page {low}, expected {following}')
        following = max(following, high + 1)
    if following != PAGES:
        problems.append(f'the parts end at page {following - 1}, expected {PAGES - 1}')

    tried = flagged = missed = 0
    for kind in KINDS:
        pages, parser, stream, page, lost = sums[kind]
        print(f'FIGURE detect: {kind}: {pages} pages, parser {parser}, stream CRC {stream}, '
              f'page CRC {page}, missed {lost}')
        tried += pages
        flagged += parser + stream + page
        missed += lost
    rate = 100.0 * flagged / tried if tried else 0.0
    print(f'FIGURE detect: {flagged} of {tried} corrupted pages flagged, {rate:.3f}% '
          f'(target at least {TARGET_PER_MILLE / 10}%)')
    for miss in misses:
        print(f'FIGURE detect: missed: {miss}')

    if tried != PAGES or flagged + missed != tried:
        problems.append(f'{tried} pages tried and {flagged + missed} ended, expected {PAGES}')
    if len(misses) != missed:
        problems.append(f'{missed} misses counted and {len(misses)} listed')
    if flagged * 1000 < TARGET_PER_MILLE * tried:
        problems.append(f'detection below {TARGET_PER_MILLE / 10}%')
    for problem in problems:
        print(f'ERROR: {problem}')
    print('TEST FAILED: detect' if problems else 'TEST PASSED: detect')
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main(sys.argv[1:]))
