#!/usr/bin/env python3
"""Lists the worst paths that cross a unit boundary, one a pair of register buses, from the log of
inter_unit_paths.tcl.

inter_unit_paths.py LOG COUNT
"""
import re
import sys

UNIT_LINE = re.compile(r'^UNIT (\S+)$')
END_LINE = re.compile(r'^Endpoint (\S+), slack (-?[0-9.]+)$')
START_LINE = re.compile(r'^Startpoint (\S+), ')
CELL_LINE = re.compile(r'^\s+-?[0-9.]+\s+-?[0-9.]+ [v^]\s+(\d+)\s.* -> ')
BIT = re.compile(r'\[\d+\]')


def unit_of(pin):
    return pin.split('.', 1)[0]


# Bits of one register or macro pin bus count as one path
def bus_of(pin):
    return BIT.sub('', pin.split('$', 1)[0].split('/', 1)[0])


def main():
    log, count = sys.argv[1], int(sys.argv[2])
    unit = None
    done = False
    paths = {}
    current = None
    with open(log) as handle:
        for line in handle:
            line = line.rstrip('\n')
            if line == 'UNITS DONE':
                done = True
                continue
            match = UNIT_LINE.match(line)
            if match:
                unit = match.group(1)
                continue
            match = END_LINE.match(line)
            if match:
                current = {'end': match.group(1), 'slack': float(match.group(2)), 'start': None, 'cells': 0,
                           'fanout': 0}
                continue
            match = START_LINE.match(line)
            if match and current is not None:
                current['start'] = match.group(1)
                if unit_of(current['start']) != unit:
                    sys.exit(f'{log}: path from {current["start"]} listed under {unit}')
                if unit_of(current['end']) != unit:
                    key = (bus_of(current['start']), bus_of(current['end']))
                    previous = paths.get(key)
                    if previous is None or current['slack'] < previous['slack']:
                        paths[key] = current
                continue
            match = CELL_LINE.match(line)
            if current is not None and match:
                current['cells'] += 1
                current['fanout'] = max(current['fanout'], int(match.group(1)))
    if not done:
        sys.exit(f'{log}: the report did not finish')
    if not paths:
        sys.exit(f'{log}: no path crosses a unit boundary within the slack limit')
    worst = sorted(paths.values(), key=lambda path: path['slack'])[:count]
    print('slack_ps\tcells\tlargest_fanout\tfrom\tto\tstartpoint\tendpoint')
    for path in worst:
        print(f'{path["slack"]:.1f}\t{path["cells"]}\t{path["fanout"]}\t{unit_of(path["start"])}\t'
              f'{unit_of(path["end"])}\t{path["start"]}\t{path["end"]}')


if __name__ == '__main__':
    main()
