#!/usr/bin/env python3
"""Apply mutant rows to a copy of the tree"""
import re
import sys

TABLE = 'dv/mutants/mutants.tsv'

USAGE = """usage: mutants_apply.py one COPY ID | guard COPY ID...
  one    change the row's drawn line in COPY as drawn
  guard  put every row into COPY behind a run-time select: the copy behaves
         as the product unless the environment variable BBL_MUTANT names a
         row, and then as that row's mutant alone"""

# Read BBL_MUTANT once, on first use, through Verilator's $c, because the
# select must be a run-time value that the compiler cannot fold
SEL_READ = ('[]{ static const int s = []{ const char *v = std::getenv(\\"BBL_MUTANT\\"); '
            'return v ? std::atoi(v + (v[0] == \\"M\\"[0])) : 0; }(); return s; }()')

# Define the select on the first line of every changed file, so line numbers stay
SEL_DEFINE = '`define BBL_MUTANT(n) ($c32("%s") == (n))' % SEL_READ


def read_rows(ids):
    rows = {}
    with open(TABLE) as table:
        for text in table:
            if text.startswith('#') or not text.strip():
                continue
            fields = text.rstrip('\n').split('\t')
            if fields[0] in ids:
                rows[fields[0]] = {'id': fields[0], 'file': fields[2], 'line': int(fields[3]),
                                   'old': fields[5], 'new': fields[6]}
    missing = [i for i in ids if i not in rows]
    if missing:
        sys.exit('mutants_apply: no such rows: ' + ' '.join(missing))
    return [rows[i] for i in ids]


def find_line(lines, row):
    """Index of the line whose stripped text is the row's, nearest its number"""
    best = None
    for index, text in enumerate(lines):
        if text.strip() == row['old']:
            distance = abs(index + 1 - row['line'])
            if best is None or distance < best[0]:
                best = (distance, index)
    return None if best is None else best[1]


def split_indent(text):
    stripped = text.lstrip()
    return text[:len(text) - len(stripped)], stripped


def balanced_end(text, start):
    """Index just past the bracket group that opens at text[start]"""
    pairs = {'(': ')', '[': ']', '{': '}'}
    stack = []
    index = start
    while index < len(text):
        char = text[index]
        if char == '"':
            index = text.index('"', index + 1)
        elif char in pairs:
            stack.append(pairs[char])
        elif char in ')]}':
            if not stack or stack.pop() != char:
                return None
            if not stack:
                return index + 1
        index += 1
    return None


ASSIGN_RE = re.compile(r'assign\s')
IF_RE = re.compile(r'(end\s+)?(else\s+)?if\s*\(')
PORT_RE = re.compile(r'\.\w+\s*\(')
LVALUE_RE = re.compile(r'[A-Za-z_]\w*')


def lvalue_assignment(text):
    """Length of 'lvalue =' or 'lvalue <=' at the start of text, or None"""
    match = LVALUE_RE.match(text)
    if not match:
        return None
    index = match.end()
    while index < len(text) and text[index] in '[.':
        if text[index] == '[':
            index = balanced_end(text, index)
            if index is None:
                return None
        else:
            match = LVALUE_RE.match(text, index + 1)
            if not match:
                return None
            index = match.end()
    rest = text[index:]
    op = re.match(r'\s*(<=|=)(?!=)\s*', rest)
    return index + op.end() if op else None


def statement_kind(stripped):
    if ASSIGN_RE.match(stripped):
        return 'assign'
    if IF_RE.match(stripped):
        return 'if'
    if PORT_RE.match(stripped):
        return 'port'
    if lvalue_assignment(stripped) is not None:
        return 'procedural'
    return None


def statement_span(lines, index):
    """First and last line index of the statement that holds line index"""
    first = index
    while statement_kind(lines[first].strip()) is None:
        first -= 1
        if first < 0:
            return None
        above = lines[first].rstrip()
        if above.endswith((';', 'begin', 'end')) and statement_kind(above.strip()) is None:
            return None
    kind = statement_kind(lines[first].strip())
    last = first
    if kind in ('assign', 'procedural'):
        while not lines[last].rstrip().endswith(';'):
            last += 1
    else:
        # An if or a port ends with its first bracket group
        joined = ''
        while True:
            joined += lines[last].strip() + ' '
            group = joined.index('(')
            if balanced_end(joined, group) is not None:
                break
            last += 1
    if last < index:
        return None
    return first, last, kind


def split_group(text):
    """Text before, inside and after the first bracket group of text"""
    open_at = text.index('(')
    close_at = balanced_end(text, open_at)
    return text[:open_at], text[open_at + 1:close_at - 1], text[close_at:]


def guarded(kind, old, variants):
    """The statement text old, switching to each (condition, new) of variants"""
    if kind == 'procedural':
        text = old
        for condition, new in reversed(variants):
            text = 'if %s %s else %s' % (condition, new, text)
        return 'begin %s end' % text
    if kind == 'assign':
        head, rhs = old.split('=', 1)
        text = '(%s)' % rhs.strip().rstrip(';').strip()
        for condition, new in reversed(variants):
            new_head, new_rhs = new.split('=', 1)
            if new_head != head:
                return None
            text = '%s ? (%s) : %s' % (condition, new_rhs.strip().rstrip(';').strip(), text)
        return '%s= %s;' % (head, text)
    # An if or a port: the first bracket group is the condition or the connection
    before, inner, after = split_group(old)
    text = '(%s)' % inner
    for condition, new in reversed(variants):
        new_before, new_inner, new_after = split_group(new)
        if (new_before, new_after) != (before, after):
            return None
        text = '%s ? (%s) : %s' % (condition, new_inner, text)
    return '%s(%s)%s' % (before, text, after)


def parameter_condition(text):
    """An if whose condition names only parameters and macros (a generate if)"""
    stripped = text.strip()
    group = stripped.index('(')
    condition = stripped[group:balanced_end(stripped, group)]
    names = re.findall(r"(?<![\w'`])[A-Za-z_]\w*", condition)
    return all(name.isupper() for name in names)


def apply_one(copy, row):
    path = '%s/%s' % (copy, row['file'])
    lines = open(path).read().split('\n')
    index = find_line(lines, row)
    if index is None:
        print('gone: %s' % row['id'])
        return 1
    lines[index] = lines[index].replace(row['old'], row['new'], 1)
    open(path, 'w').write('\n'.join(lines))
    print('line: %s %d' % (row['id'], index + 1))
    return 0


def apply_guarded(copy, rows):
    by_file = {}
    for row in rows:
        by_file.setdefault(row['file'], []).append(row)
    for name, file_rows in by_file.items():
        path = '%s/%s' % (copy, name)
        lines = open(path).read().split('\n')
        statements = {}
        for row in file_rows:
            index = find_line(lines, row)
            if index is None:
                print('gone: %s' % row['id'])
                continue
            span = statement_span(lines, index)
            if span is None:
                print('apart: %s its statement was not found' % row['id'])
                continue
            if span[2] == 'if' and parameter_condition(lines[span[0]]):
                print('apart: %s a generate condition is fixed when the copy is built' % row['id'])
                continue
            statements.setdefault(span, []).append((index, row))
        # Rows in one statement become one chain of selects
        edits = []
        for (first, last, kind), members in sorted(statements.items()):
            if edits and first <= edits[-1][1]:
                for _, row in members:
                    print('apart: %s its statement overlaps another row\'s' % row['id'])
                continue
            old = ' '.join(line.strip() for line in lines[first:last + 1])
            variants = []
            for index, row in members:
                mutated = list(lines[first:last + 1])
                mutated[index - first] = mutated[index - first].replace(row['old'], row['new'], 1)
                variants.append(('`BBL_MUTANT(%d)' % int(row['id'][1:]),
                                 ' '.join(line.strip() for line in mutated)))
            text = guarded(kind, old, variants)
            if text is None:
                for _, row in members:
                    print('apart: %s its change is outside the part the select can carry' % row['id'])
                continue
            indent = lines[first][:len(lines[first]) - len(lines[first].lstrip())]
            edits.append((first, last, indent + text, [row['id'] for _, row in members]))
        if not edits:
            continue
        # Keep the line count, so that messages name the product's lines
        for first, last, text, ids in sorted(edits, reverse=True):
            lines[first:last + 1] = [text] + [''] * (last - first)
            print('guard: %s %s:%d' % (' '.join(ids), name, first + 1))
        lines[0] = SEL_DEFINE + ' ' + lines[0]
        open(path, 'w').write('\n'.join(lines))
    return 0


def main():
    if len(sys.argv) < 4 or sys.argv[1] not in ('one', 'guard'):
        sys.exit(USAGE)
    copy = sys.argv[2]
    rows = read_rows(sys.argv[3:])
    if sys.argv[1] == 'one':
        return apply_one(copy, rows[0])
    return apply_guarded(copy, rows)


if __name__ == '__main__':
    sys.exit(main())
