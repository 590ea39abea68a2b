#!/usr/bin/env bash
# equivalence of mutant M01 with the classifier as the lane reads it, by eqy
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
work=${1:-$root/build/formal/m01}
rm -rf "$work"
mkdir -p "$work"

# mutant copy from the table row, never in rtl/
python3 - "$root" "$work" <<'PY'
import csv, sys
root, work = sys.argv[1:3]
with open(f'{root}/dv/mutants.tsv') as handle:
    rows = [r for r in csv.DictReader((l for l in handle if not l.startswith('#')), delimiter='\t')
            if r['id'] == 'M01']
if len(rows) != 1:
    sys.exit('M01: no single row in dv/mutants.tsv')
row = rows[0]
lines = open(f"{root}/{row['file']}").read().split('\n')
index = int(row['line']) - 1
if lines[index].strip() != row['old']:
    sys.exit(f"M01: line {row['line']} of {row['file']} is not the old text")
lines[index] = lines[index].replace(row['old'], row['new'])
open(f'{work}/tmc_classify_m01.sv', 'w').write('\n'.join(lines))
PY

# every register starts from its reset value, as after a reset in the first cycle
read_design() {
  cat <<YS
read_slang -D SYNTHESIS $root/rtl/tmc_pkg.sv $root/rtl/tmc_clane_crc.sv $1 $root/formal/tmc_classify_eq.sv --top tmc_classify_eq
prep -top tmc_classify_eq
flatten
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
YS
}

# the done flag and slot are compared through the two slot compares, so
# they are left unmatched and proved together as one sequential partition
cat >"$work/m01.eqy" <<EOF2
[gold]
$(read_design "$root/rtl/tmc_classify.sv")

[gate]
$(read_design "$work/tmc_classify_m01.sv")

[match tmc_classify_eq]
gold-nomatch u_classify.done_*
gate-nomatch u_classify.done_*
gold-nomatch u_classify.o_done_valid
gate-nomatch u_classify.o_done_valid
gold-nomatch u_classify.o_done_slot
gate-nomatch u_classify.o_done_slot
gold-nomatch done_valid
gate-nomatch done_valid
gold-nomatch done_slot
gate-nomatch done_slot

[strategy sby]
use sby
depth 4
engine smtbmc yices
EOF2

cd "$work"
status=0
TMPDIR=/tmp eqy -j "${EQY_JOBS:-2}" -f m01.eqy >eqy.log 2>&1 || status=$?
grep -E 'Failed to prove|Warning: Failed|DONE' eqy.log || true
if [ "$status" -ne 0 ] || ! grep -q 'DONE (PASS' eqy.log; then
  echo "M01: equivalence not proved (see $work/eqy.log)"
  exit 1
fi
echo "M01: equivalent"
