#!/usr/bin/env python3
"""Checks that the port delays of the units add up to a period at every boundary."""
import re
import sys
from collections import defaultdict

DELAY = re.compile(r'^set_(input|output)_delay\s+(\S+)\s+.*-max\b.*\[get_ports \{([^}]*)\}\]\s*$')
PERIOD = re.compile(r'^create_clock\b.*-period\s+(\S+)')


def read(path):
    period = None
    delays = {'input': {}, 'output': {}}
    with open(path) as text:
        for line in text:
            found = PERIOD.match(line)
            if found:
                period = float(found.group(1))
            found = DELAY.match(line)
            if found:
                kind, value, names = found.groups()
                for name in names.split():
                    bus = re.sub(r'\[.*$', '', name)
                    delays[kind][bus] = max(delays[kind].get(bus, float('-inf')), float(value))
    if period is None:
        sys.exit(f'{path}: no clock period')
    return period, delays


def main():
    units = {}
    period = None
    for argument in sys.argv[1:]:
        unit, path = argument.split('=', 1)
        period, units[unit] = read(path)
    senders = defaultdict(list)
    receivers = defaultdict(list)
    for unit, delays in units.items():
        for signal, value in delays['output'].items():
            senders[signal].append((unit, value))
        for signal, value in delays['input'].items():
            receivers[signal].append((unit, value))

    failures = 0
    checked = 0
    for signal in sorted(set(senders) & set(receivers)):
        for sender, output_delay in senders[signal]:
            for receiver, input_delay in receivers[signal]:
                checked += 1
                total = output_delay + input_delay
                status = 'ok' if total >= period - 0.01 else 'OVERLAP'
                if status != 'ok':
                    failures += 1
                print(f'{status:8s} {signal:28s} {sender:14s} out {output_delay:8.1f}  '
                      f'{receiver:14s} in {input_delay:8.1f}  sum {total / period:.3f} T')
    external = sorted(s for s in set(senders) ^ set(receivers)
                      if s.startswith('bth_') or '_bth_' in s)
    unmatched = sorted(s for s in set(senders) ^ set(receivers)
                       if not (s.startswith('bth_') or '_bth_' in s) and s != 'rst_n')
    print(f'{checked} unit boundaries checked, {failures} overlap, '
          f'{len(external)} signals at the top\'s ports')
    for signal in unmatched:
        print(f'no partner: {signal}')
    return 1 if failures or not checked else 0


if __name__ == '__main__':
    sys.exit(main())
