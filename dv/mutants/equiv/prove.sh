#!/usr/bin/env bash
# Usage: prove.sh ID TOP DEPTH FILE...
# Proves that mutant ID leaves every output of TOP unchanged, by a miter of
# the original and the mutated copy, started in reset, to DEPTH cycles.
set -euo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/../../.."
root=$(pwd)
id=$1 top=$2 depth=$3
if [[ "${depth}" == unbounded ]]; then mode=prove engine="abc pdr"; else mode=bmc engine="smtbmc bitwuzla"; fi
shift 3
work="${root}/${MUTANT_WORK:-build/mutants}/equiv/${id}"
rm -rf "${work}"
mkdir -p "${work}/tree"
tar --exclude=./build --exclude=./.git -cf - rtl dv/mutants | tar -C "${work}/tree" -xf -
python3 dv/mutants/mutate.py apply dv/mutants/table.csv "${id}" "${work}/tree" >"${work}/mutate.log"

gold=() gate=()
for file in "$@"; do
  gold+=("${root}/${file}")
  gate+=("${work}/tree/${file}")
done

# both copies start with every register without a reset at zero, so the
# shared logic merges and only the fault's cone is left for the solver
cat >"${work}/miter.ys" <<YS
read_slang --ignore-assertions --top ${top} ${gold[*]}
proc
flatten
rename ${top} gold
design -stash gold
read_slang --ignore-assertions --top ${top} ${gate[*]}
proc
flatten
rename ${top} gate
design -copy-from gold -as gold gold
opt_clean
miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter
hierarchy -top miter
setundef -undriven -zero
setundef -init -zero
opt -full
opt_merge -share_all
opt -full
stat
write_rtlil ${work}/miter.il
write_json ${work}/miter.json
YS
TMPDIR=/tmp yosys -q -l "${work}/miter.log" "${work}/miter.ys" >/dev/null
python3 dv/mutants/equiv/wrap.py "${work}/miter.json" miter "${work}/equiv_top.sv"

cat >"${work}/equiv.sby" <<SBY
[options]
mode ${mode}
depth ${depth/unbounded/1}

[engines]
${engine}

[script]
read_rtlil miter.il
read_verilog -formal equiv_top.sv
prep -top equiv_top

[files]
${work}/miter.il
${work}/equiv_top.sv
SBY
(cd "${work}" && timeout "${EQUIV_TIMEOUT:-900}" sby -f equiv.sby >sby.log 2>&1) || true
if grep -q "DONE (PASS" "${work}/equiv/status" 2>/dev/null || grep -q "DONE (PASS" "${work}/sby.log"; then
  echo "${id} ${top} proved (${mode}, depth ${depth})"
else
  echo "${id} ${top} not proved"
  tail -n 5 "${work}/sby.log"
  exit 1
fi
