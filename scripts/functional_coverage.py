#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import Counter


def read_holes(path):
    holes = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith('#'):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                sys.exit(f'FAIL {path}:{number}: hole without a reason')
            holes.append({'pattern': fields[0], 'reason': fields[1], 'matched': 0})
    return holes


def read_log(path, counts):
    found = 0
    with open(path, errors='replace') as f:
        for text in f:
            if not text.startswith('cover '):
                continue
            match = re.fullmatch(r'cover (\S+) (\d+)', text.strip())
            if not match:
                print(f'FAIL {path}: unparsed line "{text.strip()}"')
                return False
            counts[match.group(1)] += int(match.group(2))
            found += 1
    if not found:
        print(f'FAIL {path}: no cover points')
        return False
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--holes', required=True)
    parser.add_argument('logs', nargs='+')
    args = parser.parse_args()

    holes = read_holes(args.holes)
    counts = Counter()
    status = 0
    for log in args.logs:
        if not read_log(log, counts):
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
          f'{missed} missed, from {len(args.logs)} runs')
    return 1 if verdict == 'FAIL' else 0


if __name__ == '__main__':
    sys.exit(main())
