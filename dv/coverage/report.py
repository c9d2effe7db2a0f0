#!/usr/bin/env python3
"""Code and functional coverage report and verdict from the data files of a coverage run."""
import argparse
import collections
import fnmatch
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
CODE_KINDS = ('line', 'branch', 'expr', 'toggle')
TARGET_KINDS = ('line', 'branch')
TARGET = 90.0


class ReportError(Exception):
    pass


def parse_data(path):
    """Coverage points as dicts of their fields, with the count under 'count'."""
    points = []
    with open(path, encoding='utf-8', errors='strict') as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip('\n')
            if not text or text.startswith('#'):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ReportError(f'{path}:{number}: unparsed line')
            fields = {}
            for item in match.group(1).split('\x01'):
                if not item:
                    continue
                key, sep, value = item.partition('\x02')
                if not sep:
                    raise ReportError(f'{path}:{number}: unparsed field {item!r}')
                fields[key] = value
            for key in ('f', 'l', 't', 'page'):
                if key not in fields:
                    raise ReportError(f'{path}:{number}: point without {key}')
            fields['count'] = int(match.group(2))
            points.append(fields)
    if not points:
        raise ReportError(f'{path}: no coverage point')
    return points


def read_units(path, rtl_files):
    units = collections.OrderedDict()
    owner = {}
    for text in path.read_text().splitlines():
        text = text.split('#', 1)[0].split()
        if not text:
            continue
        name, globs = text[0], text[1:]
        units[name] = []
        for rtl in rtl_files:
            if any(fnmatch.fnmatch(rtl, pattern) for pattern in globs):
                if rtl in owner:
                    raise ReportError(f'{rtl} is in units {owner[rtl]} and {name}')
                owner[rtl] = name
                units[name].append(rtl)
    missing = [rtl for rtl in rtl_files if rtl not in owner]
    if missing:
        raise ReportError(f'no unit for {" ".join(missing)} in {path}')
    return units, owner


def read_waivers(path, failures):
    """Code waivers (file, kind, text, class, reason) and bin waivers (bin, reason)."""
    code = []
    bins = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith('#'):
            continue
        fields = text.split('\t')
        if fields[0] == 'bin' and len(fields) == 3 and fields[2].strip():
            bins[fields[1]] = fields[2]
            continue
        if len(fields) != 5 or not fields[4].strip():
            raise ReportError(f'{path}:{number}: expected file, kind, text, class and reason')
        rtl, kind, source, waiver_class, reason = fields
        if kind not in CODE_KINDS + ('any',):
            raise ReportError(f'{path}:{number}: unknown kind {kind}')
        if waiver_class != 'gap' and not waiver_class.startswith('unreachable:'):
            raise ReportError(f'{path}:{number}: class must be gap or unreachable:<assertion text>')
        lines = (ROOT / rtl).read_text().splitlines() if (ROOT / rtl).is_file() else []
        if not any(source.strip() in line.strip() for line in lines):
            failures.append(f'waiver line {number} names code that no longer exists: '
                            f'{rtl}: {source.strip()}')
        if waiver_class.startswith('unreachable:'):
            guard = waiver_class.split(':', 1)[1].strip()
            asserted = any(guard and guard in line and 'assert' in ' '.join(lines[max(0, i - 2):i + 1])
                           for i, line in enumerate(lines))
            if not asserted:
                failures.append(f'waiver line {number}: no assertion in {rtl} contains {guard!r}')
        code.append({'file': rtl, 'kind': kind, 'text': source.strip(), 'class': waiver_class,
                     'reason': reason, 'used': 0, 'number': number})
    return code, bins


def source_line(cache, rtl, number):
    if rtl not in cache:
        cache[rtl] = (ROOT / rtl).read_text().splitlines()
    lines = cache[rtl]
    return lines[number - 1].strip() if 0 < number <= len(lines) else ''


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def bit_ranges(bits):
    bits = sorted(set(bits))
    spans = []
    for bit in bits:
        if spans and bit == spans[-1][1] + 1:
            spans[-1][1] = bit
        else:
            spans.append([bit, bit])
    return ','.join(str(a) if a == b else f'{b}:{a}' for a, b in spans)


def top_ports(path):
    """Port names of the top module, from its header."""
    text = path.read_text()
    header = re.search(r'module\s+tmc_top\b.*?\(\s*(.*?)\);', text, re.S)
    if not header:
        raise ReportError(f'{path}: no port list')
    body = re.sub(r'//.*', '', header.group(1))
    ports = []
    for declaration in body.split(','):
        words = re.findall(r'[A-Za-z_]\w*', re.sub(r'\[[^\]]*\]', ' ', declaration))
        if words and any(w in ('input', 'output', 'inout') for w in words):
            ports.append(words[-1])
    if not ports:
        raise ReportError(f'{path}: no port found')
    return ports


def code_report(points, args, failures, out):
    rtl_files = [line.strip() for line in (ROOT / 'rtl/tmc.f').read_text().splitlines()
                 if line.strip() and not line.strip().startswith(('#', '//', '+', '-'))]
    units, owner = read_units(args.units, rtl_files)
    waivers, bin_waivers = read_waivers(args.waivers, failures)
    cache = {}
    failed = False

    # Instances of a module share its points
    merged = collections.OrderedDict()
    for point in points:
        rtl = point['f']
        if rtl not in owner or point['t'] not in CODE_KINDS:
            continue
        key = (rtl, int(point['l']), point.get('n', ''), point['t'], point.get('o', ''))
        merged[key] = merged.get(key, 0) + point['count']

    per_file = collections.defaultdict(lambda: collections.Counter())
    uncovered = []
    gaps = []
    for (rtl, number, _column, kind, comment), count in merged.items():
        text = source_line(cache, rtl, number)
        waiver = None
        if count == 0 and kind != 'toggle':
            for candidate in waivers:
                if candidate['file'] == rtl and candidate['kind'] in (kind, 'any') \
                        and candidate['text'] in text:
                    waiver = candidate
                    break
        if waiver and waiver['class'].startswith('unreachable'):
            waiver['used'] += 1
            per_file[rtl][kind + '_waived'] += 1
            continue
        per_file[rtl][kind + '_total'] += 1
        if count:
            per_file[rtl][kind + '_hit'] += 1
        elif waiver:
            waiver['used'] += 1
            gaps.append((rtl, number, kind, comment, text))
        elif kind != 'toggle':
            uncovered.append((rtl, number, kind, comment, text))

    print('Code coverage per unit (hit of total points, unreachable waivers left out)', file=out)
    print(f'{"unit":10} ' + ' '.join(f'{k:>21}' for k in CODE_KINDS) + '  waived', file=out)
    unit_figures = {}
    for unit, files in units.items():
        sums = collections.Counter()
        for rtl in files:
            sums.update(per_file[rtl])
        cells = []
        for kind in CODE_KINDS:
            hit, total = sums[kind + '_hit'], sums[kind + '_total']
            cells.append(f'{hit:6}/{total:6} {percent(hit, total):6.1f}%' if total else f'{"missing":>21}')
        waived = sum(sums[k + '_waived'] for k in CODE_KINDS)
        print(f'{unit:10} ' + ' '.join(cells) + f'  {waived:6}', file=out)
        unit_figures[unit] = sums

    print('\nCode coverage per file', file=out)
    for unit, files in units.items():
        for rtl in files:
            sums = per_file[rtl]
            cells = []
            for kind in CODE_KINDS:
                hit, total = sums[kind + '_hit'], sums[kind + '_total']
                cells.append(f'{kind} {hit}/{total} {percent(hit, total):.1f}%' if total else f'{kind} -')
            print(f'  {unit:9} {rtl:32} ' + '  '.join(cells), file=out)

    # Line and branch figures are required of every unit
    print('\nTargets: line and branch at least 90% per unit', file=out)
    for unit, sums in unit_figures.items():
        for kind in TARGET_KINDS:
            hit, total = sums[kind + '_hit'], sums[kind + '_total']
            if not total:
                print(f'  FAIL {unit} {kind}: figure missing', file=out)
                failures.append(f'unit {unit} has no {kind} figure')
                failed = True
            elif percent(hit, total) < TARGET:
                print(f'  BELOW {unit} {kind} {percent(hit, total):.1f}%', file=out)
                failures.append(f'unit {unit} is below {TARGET:.0f}% {kind} coverage '
                                f'({hit}/{total}, {percent(hit, total):.1f}%)')
                failed = True
        for kind in ('expr', 'toggle'):
            if kind in args.kinds and not sums[kind + '_total']:
                print(f'  FAIL {unit}: {kind} figure missing', file=out)
                failures.append(f'unit {unit} has no {kind} figure')
                failed = True
    if not failed:
        print('  every unit meets the target', file=out)

    # Missed points go to a file of their own
    with open(args.build / 'uncovered.txt', 'w') as listing:
        for rtl, number, kind, comment, text in sorted(uncovered):
            listing.write(f'{rtl}:{number}\t{kind}\t{comment}\t{text}\n')
        for rtl, number, kind, comment, text in sorted(gaps):
            listing.write(f'{rtl}:{number}\t{kind}\t{comment}\t{text}\t(known gap)\n')
    print(f'\n{len(uncovered)} line, branch and expression points missed without a waiver, '
          f'{len(gaps)} missed as known gaps (listed in {args.build / "uncovered.txt"})', file=out)
    for waiver in waivers:
        if not waiver['used']:
            print(f'  waiver line {waiver["number"]} matches no missed point: {waiver["text"]}', file=out)

    # Toggle of every top-level port bit, where the builds had toggle points
    if 'toggle' not in args.kinds:
        print('\nToggle coverage of the tmc_top ports: not built in this run', file=out)
        return bin_waivers
    ports = top_ports(ROOT / 'rtl/tmc_top.sv')
    toggles = collections.defaultdict(lambda: collections.defaultdict(dict))
    for point in points:
        if point['t'] != 'toggle' or point['f'] != 'rtl/tmc_top.sv':
            continue
        match = re.fullmatch(r'([A-Za-z_]\w*)((?:\[\d+\])*)(?:\.\S+)?:([01])->([01])', point.get('o', ''))
        if not match:
            raise ReportError(f'unparsed toggle point {point.get("o")!r}')
        name, index, edge = match.group(1), match.group(2), match.group(3)
        if name not in ports:
            continue
        slot = toggles[name][index]
        slot[edge] = slot.get(edge, 0) + point['count']
    print('\nToggle coverage of the tmc_top ports', file=out)
    port_bits = port_hit = 0
    for name in ports:
        if name not in toggles:
            print(f'  {name:28} FAIL no toggle point (wider than the coverage width limit?)', file=out)
            failures.append(f'tmc_top port {name} has no toggle point')
            continue
        bits = toggles[name]
        dead = [index for index, edges in bits.items() if not (edges.get('0') and edges.get('1'))]
        port_bits += len(bits)
        port_hit += len(bits) - len(dead)
        note = 'every bit toggled'
        if dead:
            # bits of a packed array are grouped under their outer indices, [1][3][39:32]
            rows = collections.defaultdict(list)
            for index in dead:
                if index:
                    outer, last = index.rsplit('[', 1)
                    rows[outer].append(int(last.rstrip(']')))
            spans = ' '.join(f'{outer}[{bit_ranges(numbers)}]' for outer, numbers in sorted(
                rows.items(), key=lambda item: [int(n) for n in re.findall(r'\d+', item[0])]))
            note = f'{len(dead)} of {len(bits)} bits untoggled: ' + (spans or 'scalar')
        print(f'  {name:28} {note}', file=out)
    print(f'  {port_hit} of {port_bits} port bits toggled both ways', file=out)
    return bin_waivers


def bin_matches(name, pattern):
    """Exact name, or a glob whose only wildcard is *, because bin names contain brackets."""
    return name == pattern or ('*' in pattern and fnmatch.fnmatchcase(name, pattern.replace('[', '[[]')))


def read_required(path):
    """Glob patterns over group.coverpoint.bin of the bins that must be hit."""
    patterns = []
    for text in path.read_text().splitlines():
        text = text.split('#', 1)[0].split()
        if text:
            patterns.append(text[0])
    if not patterns:
        raise ReportError(f'{path}: no required bin')
    return patterns


def functional_report(points, bin_waivers, required, failures, out):
    """Bins hit of total per covergroup, with every empty bin named."""
    groups = collections.OrderedDict()
    for point in points:
        if not point['page'].startswith('v_covergroup/'):
            continue
        group = point['page'].split('/', 1)[1].replace('__vlAnonCG_', '')
        path = point.get('h', '').replace('__vlAnonCG_', '')
        name = path.split('.', 1)[1] if '.' in path else point.get('bin', path)
        if not name:
            raise ReportError(f'covergroup point of {group} without a bin name')
        bins = groups.setdefault(group, collections.OrderedDict())
        bins[name] = bins.get(name, 0) + point['count']
    print('\nFunctional coverage (bins hit of total per covergroup)', file=out)
    if not groups:
        print('  FAIL no covergroup point in the data file', file=out)
        failures.append('no covergroup point in the data')
        return
    count_before = len(failures)
    total_hit = total_bins = 0
    used = set()
    used_reasons = set()
    for group, bins in groups.items():
        hit = sum(1 for count in bins.values() if count)
        total_hit += hit
        total_bins += len(bins)
        print(f'  {group:20} {hit:5}/{len(bins):5} {percent(hit, len(bins)):6.1f}%', file=out)
        for name, count in bins.items():
            full = f'{group}.{name}'
            reasons = [key for key in bin_waivers if bin_matches(full, key)]
            reason = bin_waivers[reasons[0]] if reasons else None
            used_reasons.update(reasons)
            patterns = [p for p in required if bin_matches(full, p)]
            used.update(patterns)
            if reason and full in patterns:
                print(f'      FAIL {name} is required by name and given a reason', file=out)
                failures.append(f'bin {full} is required by name and given a reason')
            elif reason:
                if not count:
                    print(f'      empty {name}  ({reason})', file=out)
            elif not patterns:
                print(f'      FAIL {name} is neither required nor given a reason', file=out)
                failures.append(f'bin {full} is neither required nor given a reason')
            elif not count:
                print(f'      FAIL empty required bin {name}', file=out)
                failures.append(f'required bin {full} is empty')
    print(f'  all groups {total_hit}/{total_bins} {percent(total_hit, total_bins):.1f}%', file=out)
    for pattern in required:
        if pattern not in used:
            print(f'  FAIL required pattern {pattern} matches no bin', file=out)
            failures.append(f'required pattern {pattern} matches no bin')
    for key in bin_waivers:
        if key not in used_reasons:
            print(f'  FAIL bin reason for {key}, which matches no bin', file=out)
            failures.append(f'bin reason for {key} matches no bin')
    if len(failures) == count_before:
        print('  every required bin is hit, and every other bin has a reason', file=out)


def test_ids():
    """bench/test of every line of the test lists, as dv/run_tests.sh runs them."""
    lists = [('top', ROOT / 'dv/tests/tests.txt')]
    lists += [(path.parent.name, path) for path in sorted((ROOT / 'dv/unit').glob('*/tests.txt'))]
    ids = []
    for bench, path in lists:
        for text in path.read_text().splitlines():
            words = text.split()
            if words and not words[0].startswith('#'):
                ids.append(f'{bench}/{words[0]}')
    if not ids:
        raise ReportError('no test in the test lists')
    return ids


def known_issues():
    path = ROOT / 'dv/known_issues.txt'
    if not path.exists():
        return set()
    return {text.split()[0] for text in path.read_text().splitlines()
            if text.split() and not text.lstrip().startswith('#')}


def merge_data(folder, failures, out):
    """Merge the data file of every listed test into folder/merged.dat."""
    known = known_issues()
    present = []
    missing = []
    for test in test_ids():
        data = folder / 'dat' / (test.replace('/', '.') + '.dat')
        if data.is_file() and data.stat().st_size:
            # a run killed while writing leaves a file cut in the middle of a line
            with open(data, 'rb') as handle:
                handle.seek(-1, 2)
                if handle.read(1) != b'\n':
                    failures.append(f'coverage data of {test} is cut short')
                    continue
            present.append(data)
        elif test in known:
            print(f'no data from {test}, a known issue whose failing run writes none', file=out)
        else:
            missing.append(test)
    for test in missing:
        failures.append(f'no coverage data from {test}')
    if not present:
        raise ReportError(f'no coverage data in {folder / "dat"}')
    tool = shutil.which('verilator_coverage')
    if not tool:
        raise ReportError('verilator_coverage not found')
    merged = folder / 'merged.dat'
    result = subprocess.run([tool, '--write', str(merged)] + [str(p) for p in present],
                            capture_output=True, text=True, check=False)
    if result.returncode or not merged.is_file():
        raise ReportError(f'verilator_coverage --write failed: {result.stderr.strip()[-400:]}')
    print(f'{len(present)} data files merged, {len(missing)} listed tests without data', file=out)
    return merged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('folder', type=pathlib.Path,
                        help='coverage run folder, with one data file per test in its dat folder')
    parser.add_argument('--units', type=pathlib.Path, default=ROOT / 'dv/coverage/units.txt')
    parser.add_argument('--waivers', type=pathlib.Path, default=ROOT / 'dv/coverage/waivers.txt')
    parser.add_argument('--required', type=pathlib.Path,
                        default=ROOT / 'dv/coverage/required_bins.txt')
    parser.add_argument('--kinds', default=' '.join(CODE_KINDS),
                        help='kinds of code point that the builds carried (line and branch at least)')
    args = parser.parse_args()
    args.build = args.folder
    args.kinds = args.kinds.split()
    if not set(TARGET_KINDS) <= set(args.kinds) or not set(args.kinds) <= set(CODE_KINDS):
        print(f'coverage: FAIL, --kinds must hold {" and ".join(TARGET_KINDS)} and only '
              f'{", ".join(CODE_KINDS)}')
        return 1
    out = sys.stdout
    failures = []
    try:
        points = parse_data(merge_data(args.folder, failures, out))
        required = read_required(args.required)
        bin_waivers = code_report(points, args, failures, out)
        functional_report(points, bin_waivers, required, failures, out)
    except (ReportError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f'coverage: FAIL, the report could not be made: {error}', file=out)
        return 1
    if failures:
        print(f'\ncoverage: FAIL, {len(failures)} reasons', file=out)
        for reason in failures:
            print(f'  {reason}', file=out)
        return 1
    print('\ncoverage: PASS', file=out)
    return 0


if __name__ == '__main__':
    sys.exit(main())
