#!/usr/bin/env bash
# Usage: prove.sh ID TOP DEPTH FILE...
# Proves by k-induction to DEPTH that mutant ID leaves every output of TOP unchanged from reset.
set -euo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/../../.."
root=$(pwd)
id=$1 top=$2 depth=$3
shift 3
[[ "${depth}" =~ ^[0-9]+$ ]] || { echo "prove: depth ${depth} is not a number"; exit 1; }
work="${root}/${MUTANT_WORK:-build/mutants}/equiv/${id}"
spec="dv/mutants/equiv/row${id}.sv"
[[ -f "${spec}" ]] || spec=-
rm -rf "${work}"
mkdir -p "${work}/tree"
tar --exclude=./build --exclude=./.git -cf - rtl dv/mutants | tar -C "${work}/tree" -xf -
python3 dv/mutants/mutate.py apply dv/mutants/table.csv "${id}" "${work}/tree" >"${work}/mutate.log"

# EACH COPY WITH ITS REGISTERS CUT OUT
front() {
  local side=$1 files=() file
  for file in "${@:2}"; do
    if [[ ${side} == gold ]]; then files+=("${root}/${file}"); else files+=("${work}/tree/${file}"); fi
  done
  cat >"${work}/${side}.ys" <<YS
read_slang --ignore-assertions --top ${top} ${files[*]}
proc
flatten
memory -nomap
memory_map
opt_clean
dffunmap
opt_clean
rename ${top} ${side}
write_json ${work}/${side}_flat.json
YS
  TMPDIR=/tmp yosys -q -l "${work}/${side}.log" "${work}/${side}.ys" >/dev/null &&
    python3 dv/mutants/equiv/evert.py "${work}/${side}_flat.json" "${side}" rst_ni \
      "${work}/${side}.json" "${work}/${side}_registers.json"
}
front gold "$@" &
gold_job=$!
front gate "$@"
wait "${gold_job}"

# BOTH COPIES ON SHARED REGISTERS
# Logic that the fault does not reach is the same in both copies and is merged here.
python3 dv/mutants/equiv/wrap.py "${work}/gold.json" "${work}/gold_registers.json" "${work}/gate.json" \
  "${work}/gate_registers.json" "${spec}" "${work}/equiv_top.sv"
cat >"${work}/combine.ys" <<YS
read_json ${work}/gold.json
read_json ${work}/gate.json
read_verilog -formal ${work}/equiv_top.sv
hierarchy -top equiv_top
proc
flatten
opt_expr
opt_merge -share_all
opt_clean
opt_expr
opt_merge -share_all
opt_expr
opt_clean
write_json ${work}/merged.json
YS
TMPDIR=/tmp yosys -q -l "${work}/combine.log" "${work}/combine.ys" >/dev/null

# only the logic that the remaining assertions read is kept for the solver
python3 dv/mutants/equiv/prune.py "${work}/merged.json" equiv_top "${work}/pruned.json"
cat >"${work}/prune.ys" <<YS
read_json ${work}/pruned.json
opt_clean
stat
write_rtlil ${work}/combined.il
YS
TMPDIR=/tmp yosys -q -l "${work}/prune.log" "${work}/prune.ys" >/dev/null

# the cover task shows that the assumptions leave a run out of reset, so the proof is not vacuous
cat >"${work}/equiv.sby" <<SBY
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth ${depth}
cover: mode cover
cover: depth 2

[engines]
prove: ${EQUIV_ENGINE:-smtbmc bitwuzla}
cover: smtbmc bitwuzla

[script]
read_rtlil combined.il
hierarchy -top equiv_top

[files]
${work}/combined.il
SBY
(cd "${work}" && timeout "${EQUIV_TIMEOUT:-300}" sby -f equiv.sby >sby.log 2>&1) || true
if grep -q "equiv_prove.*DONE (PASS" "${work}/sby.log" && grep -q "equiv_cover.*DONE (PASS" "${work}/sby.log"; then
  echo "${id} ${top} proved (k-induction, depth ${depth})"
else
  echo "${id} ${top} not proved"
  tail -n 5 "${work}/sby.log"
  exit 1
fi
