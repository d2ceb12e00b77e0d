#!/usr/bin/env python3
# =============================================================================
# jm_cover_report.py : coverage table by unit and cover point list
# =============================================================================

import argparse
import fnmatch
import re
import sys
from collections import defaultdict

TARGET = 90.0


def read_waivers(path):
    files, lines, points, errors = [], [], [], []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith('#'):
                continue
            match = re.match(r'(file|lines|point)\s+(\S+)(?:\s+(\d+)-(\d+))?\s*:\s*(\S.*)$', text)
            if not match:
                errors.append(f'{path}:{number}: unparsed waiver: {text}')
                continue
            kind, name, first, last, _ = match.groups()
            if kind == 'file':
                files.append(name)
            elif kind == 'lines' and first:
                lines.append((name, int(first), int(last)))
            elif kind == 'point':
                points.append(name)
            else:
                errors.append(f'{path}:{number}: a lines waiver needs a range: {text}')
    return files, lines, points, errors


def waived(path, line, files, lines):
    if any(fnmatch.fnmatch(path, pattern) for pattern in files):
        return True
    return any(path == name and first <= line <= last for name, first, last in lines)


def unit_of(path):
    parts = path.split('/')
    return parts[1] if len(parts) > 2 else 'top'


def read_lines(path, files, lines):
    # Lines found and hit per unit, as the info file gives them
    counts = defaultdict(lambda: [0, 0, 0, 0])
    source = None
    with open(path) as handle:
        for text in handle:
            text = text.rstrip('\n')
            if text.startswith('SF:'):
                source = text[3:]
            elif text.startswith('DA:') and source and source.startswith('rtl/'):
                line, hits = text[3:].split(',')[:2]
                if not waived(source, int(line), files, lines):
                    counts[unit_of(source)][0] += 1
                    counts[unit_of(source)][1] += int(hits) > 0
    return counts


def read_data(path):
    # Every point of the data file as its fields and count
    with open(path) as handle:
        for text in handle:
            match = re.match(r"C '(.*)' (\d+)$", text.strip())
            if match:
                # Fields are key and value apart by 0x02, each led by 0x01
                fields = dict(field.split('\x02', 1) for field in match.group(1).split('\x01')[1:]
                              if '\x02' in field)
                yield fields, int(match.group(2))


def add_branches(counts, path, files, lines):
    # A branch is one arm of an if or a conditional operator at one place in
    # the source, hit when any instance takes it
    arms = defaultdict(int)
    for fields, count in read_data(path):
        source = fields.get('f', '')
        if fields.get('t') != 'branch' or not source.startswith('rtl/'):
            continue
        if waived(source, int(fields['l']), files, lines):
            continue
        arms[(source, fields['l'], fields.get('n'), fields.get('o'))] += count
    for (source, _, _, _), count in arms.items():
        counts[unit_of(source)][2] += 1
        counts[unit_of(source)][3] += count > 0


def read_points(path):
    # Cover points by group, coverpoint and bin, summed over instances
    points = defaultdict(int)
    for fields, count in read_data(path):
        kind = fields.get('t')
        if kind == 'covergroup':
            group = fields['page'].split('/', 1)[1]
            name = group + '.' + '.'.join(fields['h'].split('.')[1:])
        elif kind == 'user':
            name = fields['f'] + ':' + fields['l'] + ' ' + fields.get('o', '')
        else:
            continue
        points[name] += count
    return points


def known_name(name):
    return 'cover/' + ''.join(name.split())


def read_known(path):
    names = set()
    with open(path) as known_file:
        for line in known_file:
            if line.lstrip().startswith('#'):
                continue
            head = line.split(': ', 1)[0]
            if head.strip():
                names.add(''.join(head.split()))
    return names


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def cell(found, hit):
    return f'{hit:>6}/{found:<6} {percent(hit, found):6.1f}%'


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--info', required=True)
    parser.add_argument('--dat', required=True)
    parser.add_argument('--waivers', required=True)
    parser.add_argument('--known', required=True)
    args = parser.parse_args()
    known = read_known(args.known)

    files, lines, point_waivers, errors = read_waivers(args.waivers)
    counts = read_lines(args.info, files, lines)
    add_branches(counts, args.dat, files, lines)
    points = read_points(args.dat)
    status = 0
    for error in errors:
        print(error)
        status = 1

    # Lines and branches
    print('1. Line and branch coverage of the RTL')
    print()
    print(f'{"Unit":<10} {"Lines":<21} {"Branches":<21}')
    total = [0, 0, 0, 0]
    for unit in sorted(counts):
        total = [a + b for a, b in zip(total, counts[unit])]
        print(f'{unit:<10} {cell(*counts[unit][0:2])} {cell(*counts[unit][2:4])}')
    print(f'{"total":<10} {cell(*total[0:2])} {cell(*total[2:4])}')
    line_total = percent(total[1], total[0])
    branch_total = percent(total[3], total[2])
    if not counts:
        print('no RTL coverage data')
        status = 1
    if line_total < TARGET or branch_total < TARGET:
        status = 1
        print()
        print(f'Below the target of {TARGET:.0f}%. Shortfall by unit, lines and branches '
              'still to be hit for the unit to reach the target:')
        for unit in sorted(counts):
            line_found, line_hit, branch_found, branch_hit = counts[unit]
            line_short = max(0, -(-int(TARGET * line_found) // 100) - line_hit)
            branch_short = max(0, -(-int(TARGET * branch_found) // 100) - branch_hit)
            if line_short or branch_short:
                print(f'  {unit:<10} {line_short:>5} lines {branch_short:>5} branches')

    # Cover points
    print()
    print('2. Cover points')
    print()
    missed = 0
    missed_known = 0
    for name in sorted(points):
        note = ''
        if any(fnmatch.fnmatch(name, pattern) for pattern in point_waivers):
            note = '  (waived)'
        elif points[name] == 0 and known_name(name) in known:
            note = '  NEVER HIT (known issue)'
            missed_known += 1
        elif points[name] == 0:
            note = '  NEVER HIT'
            missed += 1
        print(f'{name:<60} {points[name]:>10}{note}')
    for pattern in point_waivers:
        if not any(fnmatch.fnmatch(name, pattern) for name in points):
            print(f'waiver matches no cover point: {pattern}')
            status = 1
    if not points:
        print('no cover point data')
        status = 1
    print()
    print(f'{len(points)} cover points, {missed + missed_known} never hit, '
          f'{missed_known} of them known issues')
    if missed:
        status = 1
    print(f'coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, '
          f'target {TARGET:.0f}%: {"met" if status == 0 else "not met"}')
    return status


if __name__ == '__main__':
    sys.exit(main())
