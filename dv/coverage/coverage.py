#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from Verilator coverage files."""
import argparse
import collections
import os
import re
import sys

TARGET = 90.0

# report units by file name, first match wins
UNITS = [
    ('ingress', r'akb_ingress|akb_mb_store|akb_release_join'),
    ('neighbor', r'akb_neighbor'),
    ('header', r'akb_hdr_writer'),
    ('cavlc', r'akb_cavlc'),
    ('cabac_bin', r'akb_cabac_bin|akb_cabac_res'),
    ('cabac_ctx', r'akb_cabac_ctx'),
    ('cabac_bae', r'akb_cabac_bae'),
    ('assembler', r'akb_assembler|akb_ep'),
    ('regs', r'akb_regs'),
    ('top', r'akb_ec|akb_res_router|akb_pkg'),
    ('prim', r'prim/'),
]


def fail(message):
    print('coverage: ' + message, file=sys.stderr)
    sys.exit(1)


def unit_of(path):
    for name, pattern in UNITS:
        if re.search(pattern, path):
            return name
    return os.path.splitext(os.path.basename(path))[0]


def span_lines(span, line):
    lines = set()
    for part in (span or str(line)).split(','):
        if '-' in part:
            low, high = part.split('-')
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_file_list(path):
    # shipped RTL: the sources of the file list, relative to the repository
    base = os.path.dirname(path)
    files = set()
    with open(path) as handle:
        for entry in handle:
            entry = entry.split('//')[0].strip()
            if entry and not entry.startswith(('+', '-')):
                files.add(os.path.normpath(os.path.join(base, entry)))
    return files


def read_exclusions(path):
    # FILE[:LINE[-LINE]] REASON, or cover:NAME REASON
    lines, files, covers = set(), set(), set()
    if not path:
        return lines, files, covers
    with open(path) as handle:
        for number, entry in enumerate(handle, 1):
            entry = entry.strip()
            if not entry or entry.startswith('#'):
                continue
            parts = entry.split(None, 1)
            if len(parts) < 2 or not parts[1].strip():
                fail('%s:%d: exclusion without a reason' % (path, number))
            target = parts[0]
            if target.startswith('cover:'):
                covers.add(target[len('cover:'):])
                continue
            match = re.fullmatch(r'([^:]+)(?::(\d+)(?:-(\d+))?)?', target)
            if not match:
                fail('%s:%d: cannot read %s' % (path, number, target))
            name, low, high = match.groups()
            name = os.path.normpath(name)
            if low is None:
                files.add(name)
            else:
                for line in range(int(low), int(high or low) + 1):
                    lines.add((name, line))
    return lines, files, covers


def read_required(path):
    # NAME [MEANING]: a cover property or cover group that must be in the data
    names = []
    if not path:
        return names
    try:
        handle = open(path)
    except OSError as error:
        fail('cannot read %s: %s' % (path, error))
    with handle:
        for entry in handle:
            entry = entry.split('#')[0].strip()
            if entry:
                names.append(entry.split()[0])
    if not names:
        fail('%s names no cover point' % path)
    return names


def read_points(paths, root, zeroed=()):
    # counts summed over every file and instance, keyed by source position;
    # the files in zeroed give their points but none of their counts
    points = collections.Counter()
    info = {}
    for path in list(paths) + list(zeroed):
        try:
            handle = open(path, errors='replace')
        except OSError as error:
            fail('cannot read %s: %s' % (path, error))
        with handle:
            header = handle.readline()
            if not header.startswith('# SystemC::Coverage'):
                fail('%s is not a Verilator coverage file' % path)
            for text in handle:
                match = re.match(r"C '(.*)' (\d+)\s*$", text)
                if not match:
                    continue
                fields = dict(re.findall(r'\x01([^\x02]*)\x02([^\x01]*)', match.group(1)))
                kind = fields.get('t')
                source = fields.get('f', '')
                if not os.path.isabs(source):
                    source = os.path.join(root, source)
                source = os.path.relpath(os.path.normpath(source), root)
                if kind in ('line', 'branch'):
                    key = (kind, source, fields.get('l'), fields.get('n'), fields.get('o'))
                elif kind == 'user':
                    key = (kind, source, fields.get('page', '').split('/', 1)[-1], fields.get('o'))
                elif kind == 'covergroup':
                    key = (kind, source, fields.get('page', '').split('/', 1)[-1], fields.get('h'))
                else:
                    continue
                points[key] += 0 if path in zeroed else int(match.group(2))
                info.setdefault(key, fields)
    return points, info


def has_module(path):
    # a module of instances and continuous assignments alone has no points
    try:
        with open(path) as handle:
            text = handle.read()
        return re.search(r'^\s*module\b', text, re.M) is not None and \
            re.search(r'\b(always\w*|function|task|initial)\b', text) is not None
    except OSError:
        return True


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--root', default='.')
    parser.add_argument('--rtl', required=True, help='file list of the shipped RTL')
    parser.add_argument('--under', help='count only the sources of the file list in this folder')
    parser.add_argument('--exclusions')
    parser.add_argument('--report', required=True)
    parser.add_argument('--points-only', action='append', default=[],
                        help='coverage file of a failed run: its points count, its hits do not')
    parser.add_argument('--merge-parameter-sets', action='store_true',
                        help='count a cover property once for its source file, over every parameter set '
                             'that the runs built its module with')
    parser.add_argument('--require-covers',
                        help='file of the cover properties and cover groups that must be in the data; '
                             'the figures then fail without any cover point')
    parser.add_argument('data', nargs='*')
    args = parser.parse_intermixed_args()

    root = os.path.abspath(args.root)
    if not args.data:
        fail('no coverage data')
    rtl = read_file_list(os.path.relpath(os.path.abspath(args.rtl), root))
    if args.under:
        folder = os.path.relpath(os.path.abspath(args.under), root)
        rtl = {source for source in rtl if source.startswith(folder + os.sep)}
        if not rtl:
            fail('no source of %s in %s' % (args.rtl, args.under))
    excluded_lines, excluded_files, excluded_covers = read_exclusions(args.exclusions)
    required = read_required(args.require_covers)
    points, info = read_points(args.data, root, args.points_only)

    # lines: a source line is covered when every block holding it ran
    line_state = {}
    branches = {}
    covers = {}
    present = set()
    for key, count in points.items():
        kind, source = key[0], key[1]
        if kind in ('line', 'branch'):
            if source not in rtl or source in excluded_files:
                continue
            if kind == 'line':
                for line in span_lines(info[key].get('S'), key[2]):
                    if (source, line) in excluded_lines:
                        continue
                    line_state[(source, line)] = line_state.get((source, line), True) and count > 0
            elif (source, int(key[2])) not in excluded_lines:
                branches[key] = count > 0
        else:
            # with --under, cover properties of other sources are not ours
            if kind == 'user' and args.under and source not in rtl:
                continue
            name = '%s:%s' % (key[2], key[3])
            # Verilator names a module built with other parameters module__SUFFIX
            if kind == 'user' and args.merge_parameter_sets:
                name = '%s:%s' % (os.path.splitext(os.path.basename(source))[0], key[3])
            if name in excluded_covers or key[3] in excluded_covers:
                continue
            covers[name] = covers.get(name, False) or count > 0
            present.add(key[3] if kind == 'user' else re.sub(r'^__vlAnonCG_', '', key[2]))
    if not line_state or not branches:
        fail('no line or branch points of the RTL in the coverage data')

    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), hit in line_state.items():
        units[unit_of(source)][0] += hit
        units[unit_of(source)][1] += 1
    for key, hit in branches.items():
        units[unit_of(key[1])][2] += hit
        units[unit_of(key[1])][3] += 1
    # a module with procedural code but no point was never built into a run
    missing_sources = sorted(source for source in rtl - {source for source, _ in line_state} - excluded_files
                             if has_module(os.path.join(root, source)))

    out = []
    out.append('%-12s %8s %14s %8s %14s' % ('unit', 'lines', '', 'branches', ''))
    totals = [0, 0, 0, 0]
    for name in sorted(units):
        figures = units[name]
        totals = [a + b for a, b in zip(totals, figures)]
        out.append('%-12s %7.1f%% %6d/%-7d %7.1f%% %6d/%-7d' % (
            name, percent(figures[0], figures[1]), figures[0], figures[1],
            percent(figures[2], figures[3]), figures[2], figures[3]))
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    out.append('%-12s %7.1f%% %6d/%-7d %7.1f%% %6d/%-7d' % (
        'total', line_total, totals[0], totals[1], branch_total, totals[2], totals[3]))
    cover_hit = sum(covers.values())
    out.append('cover points %d/%d' % (cover_hit, len(covers)))
    missing_covers = [name for name in required if name not in present]
    if missing_covers:
        out.append('cover points missing from the data: ' + ' '.join(missing_covers))
    if required and not covers:
        out.append('no cover point in the data')
    if missing_sources:
        out.append('RTL files without coverage points: ' + ' '.join(missing_sources))

    out.append('')
    out.append('uncovered lines')
    by_file = collections.defaultdict(list)
    for (source, line), hit in sorted(line_state.items()):
        if not hit:
            by_file[source].append(line)
    for source, lines in sorted(by_file.items()):
        out.append('  %s: %s' % (source, compress(lines)))
    out.append('uncovered branches')
    by_file = collections.defaultdict(list)
    for key, hit in sorted(branches.items(), key=lambda item: (item[0][1], int(item[0][2]))):
        if not hit:
            by_file[key[1]].append('%s(%s)' % (key[2], key[4]))
    for source, items in sorted(by_file.items()):
        out.append('  %s: %s' % (source, ' '.join(items)))
    out.append('cover points never hit')
    for name, hit in sorted(covers.items()):
        if not hit:
            out.append('  ' + name)

    verdict = line_total >= TARGET and branch_total >= TARGET and cover_hit == len(covers) \
        and not missing_sources and not missing_covers and (covers or not required)
    out.append('')
    out.append('coverage %s: lines %.1f%%, branches %.1f%% (target %.0f%%), cover points %d/%d' % (
        'PASS' if verdict else 'FAIL', line_total, branch_total, TARGET, cover_hit, len(covers)))
    text = '\n'.join(out) + '\n'
    with open(args.report, 'w') as handle:
        handle.write(text)
    summary_end = text.index('\nuncovered lines')
    print(text[:summary_end])
    print(out[-1])
    return 0 if verdict else 1


def compress(lines):
    ranges = []
    for line in lines:
        if ranges and line == ranges[-1][1] + 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return ','.join(str(a) if a == b else '%d-%d' % (a, b) for a, b in ranges)


if __name__ == '__main__':
    sys.exit(main())
