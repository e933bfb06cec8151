#!/usr/bin/env bash
# Draw RTL lines for mutants and append them to the mutant table
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
count=${1:-30}
pattern=${2:-rtl/crl_*.sv}
table=${MUTANT_TABLE:-$here/mutants.tsv}
seed=${MUTANT_SEED:-corrie-llc}
python=${PYTHON:-python3}

# Every unit of the block, without its package and the RAM wrappers and tiles
cd "$root"
files=$(ls $pattern | grep -v -e '_pkg\.sv$' -e '^rtl/crl_ram_')

# The same seed gives the same byte stream, and so the same order, on every run
seeded_bytes() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
"$python" "$here/faults.py" candidates $files > "$candidates"
echo "$(wc -l < "$candidates") candidate lines in $(echo $files | wc -w) files"

shuf --random-source=<(seeded_bytes "$seed") "$candidates" \
  | "$python" "$here/faults.py" pick --count "$count" --table "$table"
