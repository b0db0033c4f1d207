#!/usr/bin/env python3
import argparse
import fnmatch
import math
import re
import sys
from collections import defaultdict


def open_input(path):
    try:
        return open(path)
    except OSError as error:
        sys.exit(f'FAIL {path}: {error.strerror}')


# A row is a path (a pattern for whole files) and its reason. A line exclusion
# follows its row with the stripped source text of each line it names, one
# indented line each, and is found in the file by that text.
def read_exclusions(path):
    rules = []
    with open_input(path) as f:
        for number, raw in enumerate(f, 1):
            text = raw.strip()
            if not text or text.startswith('#'):
                continue
            if raw[0].isspace():
                if not rules:
                    sys.exit(f'FAIL {path}:{number}: source text without an exclusion above it')
                rules[-1]['anchor'].append(text)
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                sys.exit(f'FAIL {path}:{number}: exclusion without a reason')
            where, reason = fields
            if ':' in where:
                sys.exit(f'FAIL {path}:{number}: line number in "{where}", name the lines by their text')
            rules.append({'pattern': where, 'first': 0, 'last': 0, 'reason': reason, 'where': where,
                          'row': f'{path}:{number}', 'anchor': [], 'used': 0})
    return rules


def collapse(text):
    return ' '.join(text.split())


# Each line exclusion must match exactly one run of consecutive lines of its file.
def anchor_exclusions(rules):
    failed = []
    for rule in rules:
        if not rule['anchor']:
            continue
        if any(c in rule['pattern'] for c in '*?['):
            failed.append(f'FAIL {rule["row"]}: {rule["where"]} is a pattern, a line exclusion names one file')
            rule['anchor'] = None
            continue
        with open_input(rule['pattern']) as source:
            text = [collapse(line) for line in source.read().splitlines()]
        anchor = [collapse(line) for line in rule['anchor']]
        found = [n + 1 for n in range(len(text) - len(anchor) + 1) if text[n:n + len(anchor)] == anchor]
        named = f'"{rule["anchor"][0]}"' + (f' and the {len(anchor) - 1} lines after it' if len(anchor) > 1 else '')
        if not found:
            failed.append(f'FAIL {rule["row"]}: {rule["where"]} has no {named}')
        elif len(found) > 1:
            failed.append(f'FAIL {rule["row"]}: {rule["where"]} has {named} at lines '
                          f'{", ".join(map(str, found))}, ambiguous')
        if len(found) != 1:
            rule['anchor'] = None
            continue
        rule['first'], rule['last'] = found[0], found[0] + len(anchor) - 1
    for line in failed:
        print(line)
    return [rule for rule in rules if rule['anchor'] is not None], bool(failed)


def excluded(rules, path, line):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule['pattern']):
            continue
        if rule['first'] and not rule['first'] <= line <= rule['last']:
            continue
        rule['used'] += 1
        return True
    return False


def read_info(path):
    lines = defaultdict(dict)  # file -> line -> count
    branches = defaultdict(dict)  # file -> (line, block, name) -> count
    current = None
    with open_input(path) as f:
        for text in f:
            text = text.strip()
            try:
                if text.startswith('SF:'):
                    current = text[3:]
                elif text.startswith(('DA:', 'BRDA:')) and current is None:
                    raise ValueError
                elif text.startswith('DA:'):
                    line, count = text[3:].split(',')[:2]
                    lines[current][int(line)] = lines[current].get(int(line), 0) + int(count)
                elif text.startswith('BRDA:'):
                    line, block, name, count = text[5:].split(',')
                    key = (int(line), block, name, len(branches[current]))
                    branches[current][key] = 0 if count == '-' else int(count)
                elif text in ('end_of_record', 'TN:verilator_coverage') or text.startswith(('BRF:', 'BRH:', 'TN:')):
                    pass
                elif text:
                    raise ValueError
            except ValueError:
                sys.exit(f'FAIL {path}: unparsed line "{text}"')
    return lines, branches


def procedural_files(file_list):
    with open_input(file_list) as f:
        paths = [p.strip() for p in f if p.strip().startswith('rtl/')]
    if not paths:
        sys.exit(f'FAIL {file_list}: no design files')
    found = []
    for path in paths:
        with open_input(path) as source:
            if re.search(r'^\s*(always\w*|initial)\b', source.read(), re.M):
                found.append(path)
    return found


# Rounded down, so that 100.0% means every point and a figure never passes on rounding.
def percent(hit, total):
    return math.floor(1000 * hit / total) / 10 if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('info')
    parser.add_argument('--exclude', required=True)
    parser.add_argument('--min', type=float, required=True)
    parser.add_argument('--design', default='rtl/cn_top.f')
    args = parser.parse_args()

    rules, unanchored = anchor_exclusions(read_exclusions(args.exclude))
    lines, branches = read_info(args.info)

    # Tally by unit
    units = defaultdict(lambda: [0, 0, 0, 0])  # lines hit, lines, branches hit, branches
    missed = []
    status = 1 if unanchored else 0
    for path in sorted(set(lines) | set(branches)):
        if not path.startswith('rtl/'):
            # design files named some other way would drop out of the tally
            if '/rtl/' in path:
                print(f'FAIL {path}: design file outside the rtl/ path of the file list')
                status = 1
            continue
        unit = path.split('/')[1]
        for line, count in sorted(lines[path].items()):
            if excluded(rules, path, line):
                continue
            units[unit][0] += count > 0
            units[unit][1] += 1
            if count == 0:
                missed.append(f'{path}:{line} line')
        for key, count in sorted(branches[path].items()):
            if excluded(rules, path, key[0]):
                continue
            units[unit][2] += count > 0
            units[unit][3] += 1
            if count == 0:
                missed.append(f'{path}:{key[0]} branch {key[2]}')

    # A design file with procedural code must have points unless it is excluded whole.
    for path in procedural_files(args.design):
        if path in lines:
            continue
        whole = [r for r in rules if not r['anchor'] and fnmatch.fnmatch(path, r['pattern'])]
        for rule in whole:
            rule['used'] += 1
        if not whole:
            print(f'FAIL {path}: no coverage data')
            status = 1
    for rule in rules:
        if rule['used'] == 0:
            print(f'FAIL {rule["row"]}: {rule["where"]} matches no coverage point')
            status = 1

    # Report
    print(f'{"unit":<10} {"lines":<17} {"branches":<17}')
    total = [0, 0, 0, 0]
    low = []
    for unit in sorted(units):
        counts = units[unit]
        total = [a + b for a, b in zip(total, counts)]
        print(f'{unit:<10} {percent(counts[0], counts[1]):6.1f}% {counts[0]:>4}/{counts[1]:<4}'
              f' {percent(counts[2], counts[3]):6.1f}% {counts[2]:>4}/{counts[3]:<4}')
        if percent(counts[0], counts[1]) < args.min or (counts[3] and percent(counts[2], counts[3]) < args.min):
            low.append(unit)
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    print(f'{"total":<10} {line_pct:6.1f}% {total[0]:>4}/{total[1]:<4}'
          f' {branch_pct:6.1f}% {total[2]:>4}/{total[3]:<4}')

    # Line exclusions print where their text was found.
    for rule in rules:
        if not rule['anchor']:
            continue
        for offset, text in enumerate(rule['anchor']):
            print(f'excluded {rule["pattern"]}:{rule["first"] + offset}  {text}')

    with open(args.info + '.missed', 'w') as f:
        f.write('\n'.join(missed) + '\n')
    if total[1] == 0 or total[3] == 0:
        status = 1
    if line_pct < args.min or branch_pct < args.min:
        status = 1
    for unit in low:
        print(f'FAIL rtl/{unit}: below {args.min:.0f}% of lines or branches')
        status = 1
    verdict = 'FAIL' if status else 'PASS'
    print(f'{verdict} coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, minimum {args.min:.0f}%')
    return status


if __name__ == '__main__':
    sys.exit(main())
