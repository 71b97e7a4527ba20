#!/bin/bash
# Mutant equivalence check

# Nets named after OUT stay unmatched, for registers that only the mutant sets
# differently and the logic they alone feed. The outputs of the instances
# named in CUT become inputs shared by both sides, cut from their drivers, so
# that a proof of the logic around unchanged units need not go through them.
set -euo pipefail
gold=$1 gate=$2 top=$3 out=$4
shift 4
mkdir -p "$out"
printf '%s\n' "$@" > "$out/blacklist"
read_design() {
  local files
  files=$( (ls "$1"/*_pkg.sv; ls "$1"/*.sv | grep -v _pkg.sv) | tr '\n' ' ')
  cat <<EOS
read_slang -D SYNTHESIS -I $1 --top $top $files
hierarchy -top $top
proc; flatten
EOS
  for instance in ${CUT:-}; do
    echo "expose -input w:$instance.*_o"
  done
  cat <<EOS
opt_clean; memory -nomap; memory_map; opt_clean; async2sync
design -stash $2
EOS
}
{
  read_design "$gold" gold
  read_design "$gate" gate
  cat <<EOS
design -copy-from gold -as gold $top
design -copy-from gate -as gate $top
equiv_make -blacklist $out/blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
EOS
} > "$out/equiv.ys"
TMPDIR=/tmp yosys -q -l "$out/equiv.log" "$out/equiv.ys" > /dev/null
grep -E "are proven|successfully" "$out/equiv.log"
