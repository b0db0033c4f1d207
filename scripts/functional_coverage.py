#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import Counter

RESULT = re.compile(r'\d+ passed, \d+ failed')


def read_holes(path):
    holes = []
    try:
        f = open(path)
    except OSError as error:
        sys.exit(f'FAIL {path}: {error.strerror}')
    with f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith('#'):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                sys.exit(f'FAIL {path}:{number}: hole without a reason')
            holes.append({'pattern': fields[0], 'reason': fields[1], 'matched': 0})
    return holes


# The testbench prints its cover points and then its result line on every
# exit, so points without a result line after them come from a cut log.
def read_log(path, counts):
    found = Counter()
    closed = False
    try:
        f = open(path, errors='replace')
    except OSError as error:
        print(f'FAIL {path}: {error.strerror}')
        return False
    with f:
        for text in f:
            if RESULT.fullmatch(text.strip()):
                closed = bool(found)
                continue
            if not text.startswith('cover '):
                continue
            match = re.fullmatch(r'cover (\S+) (\d+)', text.strip())
            if not match:
                print(f'FAIL {path}: unparsed line "{text.strip()}"')
                return False
            if closed or match.group(1) in found:
                print(f'FAIL {path}: second set of cover points')
                return False
            found[match.group(1)] += int(match.group(2))
    if not found:
        print(f'FAIL {path}: no cover points')
        return False
    if not closed:
        print(f'FAIL {path}: no result line after the cover points')
        return False
    counts.update(found)
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--holes', required=True)
    parser.add_argument('logs', nargs='+')
    args = parser.parse_args()

    holes = read_holes(args.holes)
    counts = Counter()
    status = 0
    read = 0
    for log in args.logs:
        if read_log(log, counts):
            read += 1
        else:
            status = 1

    hit = missed = waived = 0
    for point in sorted(counts):
        hole = next((h for h in holes if fnmatch.fnmatchcase(point, h['pattern'])), None)
        if hole:
            hole['matched'] += 1
        if counts[point]:
            hit += 1
            if hole:
                print(f'{point:<48} {counts[point]:>8}  FAIL: listed as a hole but hit')
                status = 1
            else:
                print(f'{point:<48} {counts[point]:>8}')
        elif hole:
            waived += 1
            print(f'{point:<48} {0:>8}  hole: {hole["reason"]}')
        else:
            missed += 1
            print(f'{point:<48} {0:>8}  FAIL: never hit')
            status = 1
    for hole in holes:
        if not hole['matched']:
            print(f'FAIL {args.holes}: {hole["pattern"]} matches no cover point')
            status = 1

    verdict = 'FAIL' if status or not counts else 'PASS'
    print(f'{verdict} functional coverage: {hit} of {len(counts)} points hit, {waived} known holes, '
          f'{missed} missed, from {read} of {len(args.logs)} logs')
    return 1 if verdict == 'FAIL' else 0


if __name__ == '__main__':
    sys.exit(main())
