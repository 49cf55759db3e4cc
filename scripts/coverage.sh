#!/usr/bin/env bash
# Merge coverage data and report it per RTL file, unit and covergroup
set -euo pipefail
dir=${1:-build/coverage}
shift || true
[ $# -gt 0 ] || { echo "coverage: no runs named"; exit 1; }

# Judge every run and keep the data of those that passed or are known failures.
# A known failure that stops the testbench leaves no data and is only listed.
data=()
included=()
left_out=()
failed=()
for run in "$@"; do
  verdict=$(cat "$dir/logs/${run//\//_}.verdict" 2> /dev/null || echo missing)
  file="$dir/data/${run//\//_}.dat"
  if [ "$verdict" != pass ] && [ "$verdict" != known ]; then
    failed+=("$run ($verdict)")
  elif [ ! -s "$file" ] && [ "$verdict" = known ]; then
    left_out+=("$run (known failure, stopped before writing coverage data)")
  elif [ ! -s "$file" ]; then
    failed+=("$run (no coverage data)")
  else
    data+=("$file")
    if [ "$verdict" = known ]; then
      included+=("$run (known failure)")
    else
      included+=("$run")
    fi
  fi
done
echo "coverage: ${#data[@]} of $# runs included"
for run in "${left_out[@]}"; do
  echo "coverage: not included: $run"
done
[ ${#data[@]} -gt 0 ] || { echo "coverage: no coverage data in $dir/data"; exit 1; }

# Merge the included runs
echo "coverage: merging ${#data[@]} runs"
verilator_coverage --write "$dir/merged.dat" "${data[@]}"
verilator_coverage --write-info "$dir/merged.info" "$dir/merged.dat"
printf 'included: %s\n' "${included[@]}" > "$dir/runs.txt"
printf 'not included: %s\n' "${left_out[@]}" "${failed[@]}" | grep -v ': $' >> "$dir/runs.txt" || true

# Report line, toggle and user coverage per file and unit
python3 - "$dir/merged.dat" dv/mutants/units.tsv "$dir" dv/coverage_exclusions.tsv <<'PY'
import collections
import fnmatch
import glob
import os
import re
import sys

merged, units_table, out_dir, exclusions_table = sys.argv[1:5]

# Map each RTL file to its unit
unit_of = {}
for row in open(units_table):
    if row.startswith('#') or not row.strip():
        continue
    fields = row.rstrip('\n').split('\t')
    unit_of[fields[1]] = fields[0]

unit_of_module = {os.path.basename(path)[:-2]: unit for path, unit in unit_of.items()}

# Give each checker file the unit of the first module it is bound into
bind = re.compile(r'^\s*bind\s+(\w+)\s+\w+', re.M)
for checker in sorted(glob.glob('dv/sva/*.sv')):
    targets = bind.findall(open(checker).read())
    if targets:
        unit_of[checker] = unit_of_module.get(targets[0], 'other')

# Read the exclusions, and fail when a range no longer holds its lines
exclusions = []
for row in open(exclusions_table):
    if row.startswith('#') or not row.strip():
        continue
    source, first, last, first_text, last_text, reason = row.rstrip('\n').split('\t')
    text = open(source).read().split('\n')
    first, last = int(first), int(last)
    if (last > len(text) or text[first - 1].strip() != first_text
            or text[last - 1].strip() != last_text):
        sys.exit(f"coverage: exclusion of {source} lines {first} to {last} no longer matches the file")
    exclusions.append((source, first, last))

def excluded(source, kind, line):
    return kind != 'v_toggle' and any(
        source == name and first <= line <= last for name, first, last in exclusions)

# A point is one RTL line, branch, toggle bit or cover statement. Instances of
# one module share their points, and a point counts as hit when any instance
# in any run hit it.
points = {}
bins = {}
entry = re.compile(r"^C '(.*)' (\d+)$")
for number, text in enumerate(open(merged, encoding='utf-8', errors='replace'), 1):
    text = text.rstrip('\n')
    if text.startswith('#') and number == 1:
        continue
    match = entry.match(text)
    if not match:
        sys.exit(f"coverage: cannot parse line {number} of {merged}: {text[:80]!r}")
    keys = dict(part.split('\x02', 1) for part in match.group(1).split('\x01') if '\x02' in part)
    source = keys.get('f', '')
    kind = keys.get('page', '').split('/')[0]

    # Collect covergroup bins by group and name; ignore bins do not count
    if kind == 'v_covergroup':
        if keys.get('bin_type', '') in ('ignore', 'illegal'):
            continue
        group = keys['page'].split('/', 1)[1]
        bins[(group, keys['h'])] = bins.get((group, keys['h']), 0) + int(match.group(2))
        continue
    if kind != 'v_user' and not source.startswith('rtl/'):
        continue
    name = (source, kind, int(keys.get('l', 0)), keys.get('n', ''), keys.get('o', ''))
    points[name] = points.get(name, 0) + int(match.group(2))

# Count per file
files = collections.defaultdict(collections.Counter)
missed = []
left_out = 0
for (source, kind, line, column, comment), count in sorted(points.items()):
    if excluded(source, kind, line):
        left_out += 1
        continue
    group = {'v_user': 'user', 'v_toggle': 'toggle'}.get(kind, 'line')
    files[source][group + '_total'] += 1
    files[source][group + '_hit'] += count > 0
    if count == 0 and group != 'toggle':
        missed.append(f"{source}:{line} {kind[2:]} {comment}")

def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "   n/a"

def row(name, unit, counts):
    return (f"{name:44} {unit:11} {percent(counts['line_hit'], counts['line_total']):>7} "
            f"{counts['line_hit']:>5}/{counts['line_total']:<5} "
            f"{percent(counts['toggle_hit'], counts['toggle_total']):>7} "
            f"{counts['toggle_hit']:>6}/{counts['toggle_total']:<6} "
            f"{counts['user_hit']:>4}/{counts['user_total']:<4}")

lines = [f"{'file or checker':44} {'unit':11} {'line':>7} {'points':>11} {'toggle':>7} "
         f"{'points':>13} {'user':>9}"]
units = collections.defaultdict(collections.Counter)
for source in sorted(files):
    counts = files[source]
    unit = unit_of.get(source, 'other')
    units[unit].update(counts)
    units['all'].update(counts)
    lines.append(row(source, unit, counts))
lines.append('')
for unit in sorted(units, key=lambda name: (name == 'all', name)):
    lines.append(row('', unit, units[unit]).lstrip())
lines.append('')
lines.append(f"line and branch points excluded by {exclusions_table}: {left_out}")
lines.append(f"line and branch points missed: {len([m for m in missed if ' user ' not in m])}")
lines.append(f"user cover points hit: {units['all']['user_hit']} of {units['all']['user_total']}")
rtl_found = any(counts['line_total'] for counts in files.values())
if not rtl_found:
    lines.append('no RTL coverage points were found')

# Report every covergroup of dv/cov, and fail on one that left no bins
declared = sorted(set(re.findall(r'^\s*covergroup\s+(\w+)', ''.join(
    open(path).read() for path in glob.glob('dv/cov/*.sv')), re.M)))
groups = collections.defaultdict(collections.Counter)
unhit = []
for (group, name), count in sorted(bins.items()):
    groups[group]['total'] += 1
    groups[group]['hit'] += count > 0
    if count == 0:
        unhit.append(name)
empty = [group for group in declared if not groups[group]['total']]

# Every bin not hit must be named in the document, alone or by a pattern
named = re.findall(r'``(cg_[\w.*\[\]]+)``', open('doc/coverage.rst').read())
unexplained = [name for name in unhit
               if not any(fnmatch.fnmatchcase(name, pattern) for pattern in named)]
lines.append('')
lines.append(f"{'covergroup':24} {'bins hit':>9} {'total':>6}")
for group in sorted(set(declared) | set(groups)):
    counts = groups[group]
    lines.append(f"{group:24} {counts['hit']:>9} {counts['total']:>6}")
all_hit = sum(counts['hit'] for counts in groups.values())
all_total = sum(counts['total'] for counts in groups.values())
lines.append(f"{'all':24} {all_hit:>9} {all_total:>6}")
lines.append(f"bins not hit: {len(unhit)}")
lines.extend(f"  not hit: {name}" for name in unhit)
lines.append(f"bins not hit and without a reason in doc/coverage.rst: {len(unexplained)}")
lines.extend(f"  no reason: {name}" for name in unexplained)
for group in empty:
    lines.append(f"covergroup {group} has no bins in the coverage data")
if not declared:
    lines.append('no covergroup found under dv/cov')

open(os.path.join(out_dir, 'report.txt'), 'w').write('\n'.join(lines) + '\n')
open(os.path.join(out_dir, 'missed.txt'), 'w').write('\n'.join(missed) + '\n')
open(os.path.join(out_dir, 'bins_missed.txt'), 'w').write('\n'.join(unhit) + '\n')
print('\n'.join(lines))
if not rtl_found or empty or not declared or unexplained:
    sys.exit(1)
PY
echo "coverage: report in $dir/report.txt, missed lines, branches and cover points in $dir/missed.txt"
echo "coverage: covergroup bins not hit in $dir/bins_missed.txt"

# Fail when a run failed or left no data
if [ ${#failed[@]} -gt 0 ]; then
  printf 'coverage: run not included: %s\n' "${failed[@]}"
  echo "coverage: ${#failed[@]} of $# runs failed or left no data"
  exit 1
fi
