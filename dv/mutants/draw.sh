#!/bin/bash
# Mutant draw

set -euo pipefail
cd "$(dirname "$0")/../.."

commit=$(git rev-parse "${1:-HEAD}")
seed=${MUTANT_SEED:-kithara-mutants-1}
control=${MUTANT_CONTROL:-15}
datapath=${MUTANT_DATAPATH:-15}
unit=${MUTANT_UNIT:-}
files=${MUTANT_FILES:-}
since=${MUTANT_SINCE:-}
table=dv/mutants/mutants.tsv
work=$(realpath -m "${MUTANT_OUT:-build/mutants}")/draw

# Stretch the seed into a byte stream, so shuf gives the same order everywhere
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -md sha256 </dev/zero 2>/dev/null
}

command -v shuf >/dev/null || { echo "[draw] shuf not found"; exit 1; }
command -v openssl >/dev/null || { echo "[draw] openssl not found"; exit 1; }
mkdir -p "$work"

# List every logic line with its fault
echo "[draw] listing candidate lines at $commit"
python3 dv/mutants/mutants.py candidates --commit "$commit" ${since:+--since "$since"} > "$work/candidates.tsv"
total=$(wc -l < "$work/candidates.tsv")
echo "[draw] $total candidates"

# Shuffle and pick
shuf --random-source=<(random_source) "$work/candidates.tsv" > "$work/shuffled.tsv"
python3 dv/mutants/mutants.py pick --table "$table" --control "$control" --datapath "$datapath" \
  --unit "$unit" --files "$files" \
  --note "# Draw at commit $commit, seed $seed, $total candidate lines${unit:+, group $unit only}${files:+, files matching $files only}${since:+, lines changed since $since only}" \
  < "$work/shuffled.tsv"
echo "[draw] table written to $table"
