#!/usr/bin/env python3
import glob, os, re, shutil, subprocess, sys

HEADER = 'sw/yf_regs.h'
DOCS = ['doc/interface.rst'] + sorted(glob.glob('doc/interface/*.rst'))

# DOCUMENT TABLES AND HEADER SECTIONS
TABLES = {
    ('interface', 'reg'): (('HOST REGISTERS', 'RECORD RINGS'), 'YF_'),
    ('regs_timebase', 'reg'): (('TIMEBASE REGISTERS', 'TIMEBASE LATCH REGISTERS'), 'YF_TB_'),
    ('regs_cond', 'reg'): (('CONDITIONING REGISTERS', 'CONDITIONING NOTCH FILTERS'), 'YF_COND_'),
    ('regs_corr', 'reg'): (('CORRELATOR ARRAY REGISTERS', 'CORRELATOR ARRAY HAND-OVER REGISTERS'), 'YF_CORR_'),
    ('regs_integ', 'reg'): (('EXTENDED INTEGRATION REGISTERS',), 'YF_INTEG_'),
    ('regs_sched', 'reg'): (('SCHEDULER REGISTERS',), 'YF_SCHED_'),
    ('regs_loop', 'reg'): (('LOOP UNIT REGISTERS',), 'YF_LOOP_'),
    ('regs_composer', 'reg'): (('COMPOSER REGISTERS',), 'YF_COMP_'),
    ('regs_context', 'reg'): (('CONTEXT STORE REGISTERS',), 'YF_CTX_'),
    ('params_filter', 'reg'): (('KALMAN ENGINE REGISTERS',), 'YF_KF_'),
    ('regs_acq', 'reg'): (('ACQUISITION REGISTERS',), 'YF_ACQ_'),
    ('params_lane', 'param'): (('LANE PARAMETERS',), 'YF_LANE_'),
    ('params_integ', 'param'): (('EXTENDED INTEGRATION PARAMETERS',), 'YF_INTEG_'),
    ('params_loop', 'param'): (('LOOP PARAMETERS',), 'YF_LOOP_'),
    ('params_composer', 'param'): (('COMPOSER PARAMETERS',), 'YF_COMP_'),
    ('params_filter', 'param'): (('FILTER PARAMETERS',), 'YF_FILTER_'),
}
OTHER_TABLES = ('Unit windows', 'Commands', 'Events')
OFFSET = re.compile(r'``(0x[0-9A-Fa-f]+)(?: \+ (0x[0-9A-Fa-f]+|\d+)·([a-z]))?``')
NAME = re.compile(r'``([A-Z][A-Z0-9_]*)``')
problems = []


def read_tables(path):
    tables, table = [], None
    for number, line in enumerate(open(path, encoding='utf-8'), 1):
        directive = re.match(r'(\s*)\.\. list-table::\s*(.*)', line)
        row = re.match(r'\s*\* - (.*)', line)
        item = re.match(r'\s*- (.*)', line)
        if directive:
            table = {'caption': directive.group(2), 'rows': [], 'indent': len(directive.group(1))}
            tables.append(table)
        elif table is None or not line.strip() or line.strip().startswith(':'):
            continue
        elif len(line) - len(line.lstrip()) <= table['indent']:
            table = None
        elif row:
            table['rows'].append([row.group(1).strip(), number])
        elif item:
            table['rows'][-1].insert(-1, item.group(1).strip())
        else:
            table['rows'][-1][-2] += ' ' + line.strip()
    return tables


# DOCUMENTED ROWS
documented = {key: [] for key in TABLES}
for path in DOCS:
    stem = os.path.splitext(os.path.basename(path))[0]
    for table in read_tables(path):
        header, *rows = table['rows'] or [['', 0]]
        kind = 'reg' if header[0] == 'Offset' else None
        kind = 'param' if re.search(r'parameters \(unit \d\)$', table['caption']) else kind
        if kind is None:
            if any(row[0].startswith('``0x') for row in rows) and table['caption'] not in OTHER_TABLES:
                problems.append(f'{path}:{rows[0][-1]}: table of offsets that maps to no header section')
            continue
        if (stem, kind) not in TABLES:
            problems.append(f'{path}:{header[-1]}: {kind} table with no header section')
            continue
        step = 4 if kind == 'reg' else 1
        for row in rows:
            offsets, names = OFFSET.findall(row[0]), NAME.findall(row[1]) if len(row) > 2 else []
            shape = (OFFSET.sub('X', row[0]), NAME.sub('X', row[1]) if len(row) > 2 else '')
            ranged = shape == ('X to X', 'X to X')
            if not ranged and not shape[0] == shape[1] == ', '.join(['X'] * len(offsets)):
                problems.append(f'{path}:{row[-1]}: unparsed row: {" | ".join(map(str, row[:-1]))}')
                continue
            if ranged:
                start, end = (int(offset[0], 16) for offset in offsets)
                documented[(stem, kind)].append((names[0], start, step, names[1], end, path, row[-1]))
                continue
            for name, (base, stride, _) in zip(names, offsets):
                documented[(stem, kind)].append((name, int(base, 16), int(stride, 0) if stride else 0, None, None, path, row[-1]))

# HEADER DEFINES
header = sys.argv[1] if len(sys.argv) > 1 else HEADER
sections, section, bodies, values = {}, None, {}, {'__builtins__': {}}
for number, line in enumerate(open(header, encoding='utf-8').read().replace('\\\n', ' ').split('\n'), 1):
    title = re.match(r'/\* ([A-Z][A-Z0-9 -]*[A-Z0-9])( \(.*|,.*)? \*/$', line)
    define = re.match(r'#define (\w+)(?:\(([\w, ]+)\))? (.*)', line)
    if title:
        section, first = title.group(1), True
        sections[section] = []
    elif not line.strip() and section and sections[section]:
        first = False
    elif define:
        name, argument = define.group(1), define.group(2)
        body = re.sub(r'\b(0x[0-9a-fA-F]+|\d+)u\b', r'\1', re.sub(r'/\*.*?\*/', '', define.group(3)))
        try:
            exec(f'def {name}({argument}): return {body}' if argument else f'{name} = {body}', values)
        except Exception:
            pass
        bodies[name] = body
        if section and first:
            sections[section].append((name, argument, number))


def value(name, argument):
    item = values.get(name)
    if callable(item) != (argument is not None):
        return None
    try:
        return item(argument) if callable(item) else item
    except Exception:
        return None


# COMPARISON
mapped = {title for titles, _ in TABLES.values() for title in titles}
problems += [f'{header}: section {title} is no register or parameter section of the check'
             for title in sections if re.search('REGISTERS|PARAMETERS', title) and title not in mapped]
problems += [f'{header}: no section {title}' for title in mapped if title not in sections]
count = 0
for key, (titles, prefix) in TABLES.items():
    if not documented[key]:
        problems.append(f'doc/interface: no table for {"/".join(titles)}')
    defines = {name: number for title in titles for name, _, number in sections.get(title, [])}
    matched = set()
    for name, offset, stride, last, end, path, number in documented[key]:
        indexed = re.fullmatch(r'([A-Z]+)(\d+)_(\w+)', name)
        candidates = [(p + name, None) for p in (prefix, 'YF_')]
        candidates += [(p + indexed[1] + '_' + indexed[3], int(indexed[2])) for p in (prefix, 'YF_')] if indexed else []
        found = [(define, index) for define, index in candidates if define in defines]
        if not found:
            problems.append(f'{path}:{number}: {name} at {offset:#05x} has no define in {" or ".join(titles)}')
            continue
        define, index = found[0]
        matched.add(define)
        if last:
            stem = os.path.commonprefix([name, last])
            span = [d for d in defines if d.startswith(define[:-len(name)] + stem) and value(d, None) in range(offset, end + 1)]
            good = sorted(map(lambda d: value(d, None), span)) == list(range(offset, end + 1, stride)) \
                and value(define[:-len(name)] + last, None) == end
            matched.update(span)
        elif stride:
            good = value(define, 0) == offset and value(define, 1) == offset + stride
        else:
            good = value(define, index) == offset
        count += good
        if not good:
            problems.append(f'{header}:{defines[define]}: {define} differs from {name} at {offset:#05x} ({path}:{number})')
    used = {word for define in matched for word in re.findall(r'\w+', bodies[define])}
    problems += [f'{header}:{defines[d]}: {d} is in a register section but no document gives its offset'
                 for d in defines if d not in matched | used]

# C COMPILER
compiler = os.environ.get('CC', 'cc')
if not shutil.which(compiler):
    problems.append(f'{header}: no C compiler ({compiler}) to compile the header')
else:
    result = subprocess.run([compiler, '-fsyntax-only', '-Wall', '-Werror', '-x', 'c', header],
                            capture_output=True, text=True)
    problems += [f'{header}: {line}' for line in (result.stdout + result.stderr).splitlines() if result.returncode]
    problems += [f'{header}: {compiler} fails'] if result.returncode else []

for problem in problems:
    print(problem)
if problems:
    sys.exit(1)
print(f'{header}: {count} documented offsets match their defines')
