#!/usr/bin/env bash
# Usage: eqy.sh ID TOP FILE...
# Proves with eqy that mutant ID leaves TOP equivalent, register by register.
set -euo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/../../.."
root=$(pwd)
id=$1 top=$2
shift 2
work="${root}/${MUTANT_WORK:-build/mutants}/eqy/${id}"
rm -rf "${work}"
mkdir -p "${work}/tree"
tar --exclude=./build --exclude=./.git -cf - rtl dv/mutants | tar -C "${work}/tree" -xf -
python3 dv/mutants/mutate.py apply dv/mutants/table.csv "${id}" "${work}/tree" >"${work}/mutate.log"

gold=() gate=()
for file in "$@"; do
  gold+=("${root}/${file}")
  gate+=("${work}/tree/${file}")
done

cat >"${work}/equiv.eqy" <<EQY
[gold]
read_slang --ignore-assertions --top ${top} ${gold[*]}
prep -top ${top}
flatten
opt_clean

[gate]
read_slang --ignore-assertions --top ${top} ${gate[*]}
prep -top ${top}
flatten
opt_clean

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EQY
if (cd "${work}" && TMPDIR=/tmp timeout "${EQUIV_TIMEOUT:-900}" eqy -f equiv.eqy >eqy.log 2>&1) &&
  grep -q "Successfully proved designs equivalent" "${work}/eqy.log"; then
  echo "${id} ${top} proved equivalent by eqy"
else
  echo "${id} ${top} not proved by eqy"
  tail -n 5 "${work}/eqy.log"
  exit 1
fi
