#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

PLATFORM = 'ihp-sg13g2'
CORNERS = ('slow', 'fast')


class Missing(Exception):
    pass


def section(text, title, source):
    match = re.search(r'^== ' + re.escape(title) + r'\n(.*?)(?=^== |\Z)', text, re.M | re.S)
    if match is None:
        raise Missing(f'section "{title}" missing in {source}')
    return match.group(1)


def number(body, pattern, source, what):
    match = re.search(pattern, body, re.M)
    if match is None:
        raise Missing(f'{what}: no parsable line in {source}')
    return match.groups() if len(match.groups()) > 1 else match.group(1)


def path_summary(body, source):
    start = number(body, r'^Startpoint: (\S+)', source, 'path startpoint')
    end = number(body, r'^Endpoint: (\S+)', source, 'path endpoint')
    slack = float(number(body, r'^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)', source, 'path slack'))
    arrival = body.split('data arrival time')[0]
    instances = []
    for pin, cell in re.findall(r'^\s*-?[\d.]+\s+-?[\d.]+ [\^v] (\S+) \((\S+)\)$', arrival,
                                re.M):
        instance = pin.rsplit('/', 1)[0]
        if not re.match(r'sg13g2_(buf|dlygate)', cell) and (not instances or instances[-1] != instance):
            instances.append(instance)
    # the launching flop or port starts the path, every further gate but a buffer is one level
    return start, end, slack, max(len(instances) - 1, 0)


def run_figures(work, nickname):
    logs = work / 'logs' / PLATFORM / nickname / 'base'
    reports = work / 'reports' / PLATFORM / nickname / 'base'
    sta_log = logs / 'pnr_sta.log'
    drc_report = reports / '5_route_drc.rpt'
    for path in (sta_log, drc_report):
        if not path.exists():
            raise Missing(f'{path} is missing')
    text = sta_log.read_text(errors='replace')

    design = section(text, 'design', sta_log)
    figures = {
        'cells': int(number(design, r'^cells (\d+)$', sta_log, 'cells')),
        'macros': int(number(design, r'^macros (\d+)$', sta_log, 'macros')),
    }
    area, utilization = number(design, r'^Design area ([\d.]+) um\^2 ([\d.]+)% utilization',
                               sta_log, 'design area')
    figures['area'] = float(area)
    figures['utilization'] = float(utilization)

    routing = section(text, 'routing', sta_log)
    figures['unrouted'] = int(number(routing, r'^unrouted nets (\d+)$', sta_log, 'unrouted nets'))
    drc = drc_report.read_text(errors='replace')
    figures['drc'] = len(re.findall(r'^\s*violation type:', drc, re.M))

    for corner in CORNERS:
        body = section(text, f'timing {corner}', sta_log)
        for check in ('setup', 'hold'):
            figures[f'{check} {corner}'] = float(
                number(body, rf'^{check} (-?[\d.]+)$', sta_log, f'{check} slack {corner}'))
        for check in ('setup', 'hold'):
            body = section(text, f'{check} path {corner}', sta_log)
            figures[f'{check} path {corner}'] = path_summary(body, sta_log)
    return figures


def main():
    parser = argparse.ArgumentParser(description='Figures of finished layout runs.')
    parser.add_argument('--work', type=Path, default=Path('build/syn'),
                        help='flow work folder (default build/syn)')
    parser.add_argument('nicknames', nargs='+', help='design nicknames of the runs')
    args = parser.parse_args()

    failed = False
    for nickname in args.nicknames:
        print(f'{nickname}')
        try:
            figures = run_figures(args.work, nickname)
        except Missing as error:
            print(f'  FAIL  {error}')
            failed = True
            continue
        print(f'  cells {figures["cells"]} ({figures["macros"]} macros), '
              f'area {figures["area"]:.0f} um2, utilization {figures["utilization"]:.1f} %')
        for corner in CORNERS:
            print(f'  {corner:4} corner: worst setup slack {figures[f"setup {corner}"]:8.3f} ns, '
                  f'worst hold slack {figures[f"hold {corner}"]:8.3f} ns')
        print(f'  unrouted nets {figures["unrouted"]}, router DRC violations {figures["drc"]}')
        misses = []
        if figures['unrouted']:
            misses.append('unrouted nets')
        if figures['drc']:
            misses.append('DRC violations')
        for corner in CORNERS:
            for check in ('setup', 'hold'):
                if figures[f'{check} {corner}'] < 0:
                    start, end, slack, depth = figures[f'{check} path {corner}']
                    misses.append(f'{check} at {corner}')
                    print(f'  worst {check} path at {corner}: {start} -> {end}, '
                          f'slack {slack:.3f} ns, {depth} logic levels without buffers')
        if misses:
            print(f'  FAIL  {", ".join(misses)}')
            failed = True
        else:
            print('  PASS')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
