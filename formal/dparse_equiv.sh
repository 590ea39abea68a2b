#!/usr/bin/env bash
# equivalence of a surviving parser mutant (M80 or M81) with tmc_dparse, by eqy
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
mutant=${1:?usage: dparse_equiv.sh MUTANT [WORK]}
work=${2:-$root/build/formal/$(echo "$mutant" | tr 'A-Z' 'a-z')}
rm -rf "$work"
mkdir -p "$work"

# nets left unmatched, so that each is proved inside the partitions that read it
case "$mutant" in
  M80)
    # The reset value of rem_above_r is read only through rem_clip, whose
    # readers differ while the parser is idle after reset. Every step choice
    # and check is gated by the state, which stays idle (or goes to the error
    # state) until a start loads the flag, so the state and the flag are
    # proved together with the nets that differ in those cycles.
    unmatched="state_r state_nxt rem_above_r rem_above_nxt rem_clip lits_rem take_b_at take_b
      take_c_at take_d_at take_c take_d ext_ok_at head_fits_at head_whole token_starved token_last"
    ;;
  M81)
    # A literal extension byte of 17 makes head_short true in the mutant, but
    # its 32 literals exceed the chunk and head_fits_at holds no entry for
    # that pick, so neither reader changes. The readers see the byte itself.
    unmatched="head_short head_lits head_pick head_fits_at"
    ;;
  *)
    echo "$mutant: no equivalence setup for this row"
    exit 1
    ;;
esac

# mutant copy from the table row, never in rtl/
python3 - "$root" "$work" "$mutant" <<'PY'
import csv, sys
root, work, mutant = sys.argv[1:4]
with open(f'{root}/dv/mutants.tsv') as handle:
    rows = [r for r in csv.DictReader((l for l in handle if not l.startswith('#')), delimiter='\t')
            if r['id'] == mutant]
if len(rows) != 1:
    sys.exit(f'{mutant}: no single row in dv/mutants.tsv')
row = rows[0]
if row['file'] != 'rtl/tmc_dparse.sv':
    sys.exit(f'{mutant}: not a line of rtl/tmc_dparse.sv')
lines = open(f"{root}/{row['file']}").read().split('\n')
index = int(row['line']) - 1
if lines[index].strip() != row['old']:
    sys.exit(f"{mutant}: line {row['line']} of {row['file']} is not the old text")
lines[index] = lines[index].replace(row['old'], row['new'])
open(f'{work}/tmc_dparse_mutant.sv', 'w').write('\n'.join(lines))
PY

# every register starts from its reset value, as after a reset in the first cycle
read_design() {
  cat <<YS
read_slang -D SYNTHESIS $root/rtl/tmc_pkg.sv $root/rtl/tmc_dlane_pkg.sv $1 --top tmc_dparse
prep -top tmc_dparse
memory_map
opt_clean
flatten
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w
YS
}

nomatch() {
  for net in $unmatched; do
    echo "gold-nomatch $net"
    echo "gate-nomatch $net"
  done
}

# sat settles the small partitions, and pdr those that need an invariant
cat >"$work/equiv.eqy" <<EOF2
[gold]
$(read_design "$root/rtl/tmc_dparse.sv")

[gate]
$(read_design "$work/tmc_dparse_mutant.sv")

[match tmc_dparse]
$(nomatch)

[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
engine abc pdr
timeout 600
EOF2

cd "$work"
status=0
TMPDIR=/tmp eqy -j "${EQY_JOBS:-2}" -f equiv.eqy >eqy.log 2>&1 || status=$?
grep -E 'Failed to prove|Warning: Failed|DONE' eqy.log || true
if [ "$status" -ne 0 ] || ! grep -q 'DONE (PASS' eqy.log; then
  echo "$mutant: equivalence not proved (see $work/eqy.log)"
  exit 1
fi
echo "$mutant: equivalent"
