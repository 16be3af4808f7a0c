#!/usr/bin/env bash
# Usage: prove.sh ID TOP DEPTH FILE...
# Proves that mutant ID leaves every output of TOP unchanged from reset: the assertions of the
# row's file by k-induction to DEPTH, then one cycle from every state that meets them. A row whose
# file assumes rules on the inputs of TOP also proves those rules on the unit that drives TOP.
set -euo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/../../.."
root=$(pwd)
id=$1 top=$2 depth=$3
shift 3
[[ "${depth}" =~ ^[0-9]+$ ]] || { echo "prove: depth ${depth} is not a number"; exit 1; }
rules=${MUTANT_RULES:-}
work="${root}/${MUTANT_WORK:-build/mutants}/equiv/${id}${rules:+_rules}"
spec="dv/mutants/equiv/row${id}${rules:+_rules}.sv"
[[ -f "${spec}" ]] || spec=-
rm -rf "${work}"
mkdir -p "${work}/tree"
if [[ -z ${rules} ]]; then
  tar --exclude=./build --exclude=./.git -cf - rtl dv/mutants | tar -C "${work}/tree" -xf -
  python3 dv/mutants/mutate.py apply dv/mutants/table.csv "${id}" "${work}/tree" >"${work}/mutate.log"
fi

# INPUT RULES
# The rules sit in rowID_rules.sv as assertions, and its first line names the driving unit, the
# induction depth and the files ("// unit: TOP DEPTH FILE..."). They are proved on the product's
# sources in both copies, alongside the proof of the row.
rules_job=
if [[ -z ${rules} && -f "dv/mutants/equiv/row${id}_rules.sv" ]]; then
  read -r -a unit < <(sed -n '1s|^ *// unit: *||p' "dv/mutants/equiv/row${id}_rules.sv")
  [[ ${#unit[@]} -ge 3 ]] || { echo "prove: row${id}_rules.sv does not name its unit"; exit 1; }
  MUTANT_RULES=1 bash "${root}/dv/mutants/equiv/prove.sh" "${id}" "${unit[@]}" >"${work}/rules.log" 2>&1 &
  rules_job=$!
fi

# EACH COPY WITH ITS REGISTERS CUT OUT
front() {
  local side=$1 files=() file
  for file in "${@:2}"; do
    if [[ ${side} == gold || -n ${rules} ]]; then
      files+=("${root}/${file}")
    else
      files+=("${work}/tree/${file}")
    fi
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
  "${work}/gate_registers.json" "${spec}" "${work}/equiv"
parts=(inv)
[[ -n ${rules} ]] || parts+=(step)
[[ -f "${work}/equiv_merged.sv" ]] && parts+=(merged)
[[ -f "${work}/equiv_ind.sv" ]] && parts+=(ind)

{
  echo "read_json ${work}/gold.json"
  echo "read_json ${work}/gate.json"
  for part in "${parts[@]}"; do
    echo "read_verilog -formal ${work}/equiv_${part}.sv"
  done
  echo "design -save base"
  for part in "${parts[@]}"; do
    echo "design -load base"
    echo "hierarchy -top equiv_${part}"
    echo "proc"
    echo "flatten"
    echo "opt_expr"
    echo "opt_merge -share_all"
    echo "opt_clean"
    echo "opt_expr"
    echo "opt_merge -share_all"
    echo "opt_expr"
    echo "opt_clean"
    echo "write_json ${work}/merged_${part}.json"
  done
} >"${work}/combine.ys"
TMPDIR=/tmp yosys -q -l "${work}/combine.log" "${work}/combine.ys" >/dev/null

# only the logic that the remaining assertions read is kept for the solver
for part in "${parts[@]}"; do
  python3 dv/mutants/equiv/prune.py "${work}/merged_${part}.json" "equiv_${part}" "${work}/pruned_${part}.json"
  printf 'read_json %s\nopt_clean\nstat\nwrite_rtlil %s\n' "${work}/pruned_${part}.json" \
    "${work}/${part}.il" >"${work}/prune_${part}.ys"
  TMPDIR=/tmp yosys -q -l "${work}/prune_${part}.log" "${work}/prune_${part}.ys" >/dev/null
done

# The invariant task proves the row's assertions by k-induction from reset, and the cover task
# shows that its assumptions leave a run out of reset. The step tasks show, in one cycle from any
# state that meets those assertions, equal outputs and equal next values of the shared registers.
# A row with an induction case proves its assertions by the base case from reset and one
# induction task for each value of the case.
checks=()
for part in "${parts[@]:1}"; do [[ ${part} != ind ]] && checks+=("${part}"); done
cases=0
if [[ -f "${work}/equiv_ind.count" ]]; then
  read -r cases case_width <"${work}/equiv_ind.count"
fi
{
  printf '[tasks]\ninv\ncover\n'
  printf '%s\n' "${checks[@]}"
  for ((value = 0; value < cases; value++)); do printf 'ind%d\n' "${value}"; done
  if [[ ${cases} -gt 0 ]]; then
    printf '\n[options]\ninv: mode bmc\ninv: depth 1\n'
  else
    printf '\n[options]\ninv: mode prove\ninv: depth %s\n' "${depth}"
  fi
  printf 'cover: mode cover\ncover: depth 2\n'
  for part in "${checks[@]}"; do printf '%s: mode bmc\n%s: depth 1\n' "${part}" "${part}"; done
  for ((value = 0; value < cases; value++)); do printf 'ind%d: mode bmc\nind%d: depth 2\n' "${value}" "${value}"; done
  printf '\n[engines]\ninv: %s\ncover: smtbmc bitwuzla\n' "${EQUIV_ENGINE:-smtbmc bitwuzla}"
  for part in "${checks[@]}"; do printf '%s: smtbmc bitwuzla\n' "${part}"; done
  for ((value = 0; value < cases; value++)); do printf 'ind%d: smtbmc bitwuzla\n' "${value}"; done
  printf '\n[script]\ninv: read_rtlil inv.il\ninv: hierarchy -top equiv_inv\n'
  printf 'cover: read_rtlil inv.il\ncover: hierarchy -top equiv_inv\n'
  for part in "${checks[@]}"; do
    printf '%s: read_rtlil %s.il\n%s: hierarchy -top equiv_%s\n' "${part}" "${part}" "${part}" "${part}"
  done
  for ((value = 0; value < cases; value++)); do
    printf 'ind%d: read_rtlil ind.il\nind%d: hierarchy -top equiv_ind\n' "${value}" "${value}"
    printf 'ind%d: delete -port equiv_ind/case_value\n' "${value}"
    printf "ind%d: connect -set case_value %d'd%d\n" "${value}" "${case_width}" "${value}"
  done
  printf '\n[files]\n'
  for part in "${parts[@]}"; do printf '%s\n' "${work}/${part}.il"; done
} >"${work}/equiv.sby"
(cd "${work}" && timeout "${EQUIV_TIMEOUT:-900}" sby -f equiv.sby >sby.log 2>&1) || true
passed=1
tasks=(inv cover "${checks[@]}")
for ((value = 0; value < cases; value++)); do tasks+=("ind${value}"); done
for task in "${tasks[@]}"; do
  grep -q "equiv_${task}\] DONE (PASS" "${work}/sby.log" || passed=0
done
if [[ -n ${rules_job} ]]; then
  if wait "${rules_job}"; then
    tail -n 1 "${work}/rules.log"
  else
    passed=0
    tail -n 6 "${work}/rules.log"
  fi
fi
if [[ ${passed} -eq 1 ]]; then
  echo "${id} ${top} proved, tasks ${tasks[*]}"
else
  echo "${id} ${top} not proved"
  tail -n 5 "${work}/sby.log"
  exit 1
fi
