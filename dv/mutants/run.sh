#!/usr/bin/env bash
# Usage: run.sh [ID...]
set -euo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/../.."
root=$(pwd)
table=dv/mutants/table.csv
work="${root}/${MUTANT_WORK:-build/mutants}"
timeout_s="${MUTANT_TIMEOUT:-1800}"
jobs="${JOBS:-$(nproc)}"

[[ -f "${table}" ]] || { echo "mutants: ${table} is missing"; exit 1; }
mkdir -p "${work}"
results="${work}/results.txt"
: >"${results}"
outcomes=dv/mutants/outcomes.csv
# the copies compile through the checkout's compiler cache, where the Makefile has one
export CCACHE_DIR="${CCACHE_DIR:-${root}/build/ccache}"

# A row that the tests leave alive reruns its proof, if outcomes.csv gives one, in its own slot
# right away, so that the proofs share the pool with the remaining rows.
prove_one() {
  local id=$1 row proof
  row=$(grep "^${id}," "${outcomes}" || true)
  [[ "$(echo "${row}" | cut -d, -f2)" == proved ]] || return 0
  proof=$(echo "${row}" | cut -d, -f3)
  if MUTANT_WORK="${work#"${root}"/}" bash dv/mutants/equiv/prove.sh ${proof} \
    >"${work}/proof.${id}.log" 2>&1 </dev/null; then
    echo pass >"${work}/proof.${id}.status"
  else
    echo fail >"${work}/proof.${id}.status"
  fi
}

run_test() {
  local id=$1 test=$2
  local tree="${work}/${id}/tree" log="${work}/${id}/run.log"
  rm -rf "${work:?}/${id}"
  mkdir -p "${tree}"

  # a copy of the sources, never the product itself
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "${tree}" -xf -
  if ! python3 dv/mutants/mutate.py apply "${table}" "${id}" "${tree}" >"${log}" 2>&1; then
    rm -rf "${tree}"
    echo line-gone
    return
  fi

  # a fault that does not compile is not a kill
  if ! (cd "${tree}" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
    --top-module hx_detector -f rtl/hx_detector.f) >>"${log}" 2>&1; then
    rm -rf "${tree}"
    echo build-error
    return
  fi

  # The model library does not read the RTL, so the copy starts from the checkout's. tar kept
  # the sources' times, so make rebuilds it only where the checkout's is out of date.
  if [[ -f build/model/libhx_model.a ]]; then
    mkdir -p "${tree}/build/model"
    cp -p build/model/libhx_model.a "${tree}/build/model/"
  fi

  local status=0
  if [[ "${test}" == top:* ]]; then
    local name=${test#top:}
    if ! (cd "${tree}" && timeout "${timeout_s}" make tb-build JOBS=1) >>"${log}" 2>&1; then
      rm -rf "${tree}"
      echo build-error
      return
    fi
    (cd "${tree}" && timeout "${timeout_s}" build/tb/obj/Vhx_detector "+test=${name%/*}" \
      "+seed=${name#*/}" +verilator+rand+reset+2 "+verilator+seed+${name#*/}") \
      >>"${log}" 2>&1 || status=$?
  else
    # -S: make stops at the first failure, even when the run was started by make -k
    (cd "${tree}" && timeout "${timeout_s}" make -S "${test}" JOBS=1) >>"${log}" 2>&1 || status=$?
  fi

  # the copy and its build take a few hundred megabytes each; only the log is kept
  rm -rf "${tree}"

  # a wall-clock time-out is not a kill; the testbench's own watchdog is
  if [[ ${status} -eq 124 ]]; then
    echo timeout
  elif [[ ${status} -ne 0 ]]; then
    echo killed
  else
    echo survived
  fi
}

run_one() {
  local id=$1 test=$2 state
  rm -f "${work}/proof.${id}.status"
  state=$(run_test "${id}" "${test}")
  [[ "${state}" == killed ]] || prove_one "${id}"
  echo "${id} ${test} ${state}"
}
export -f run_one run_test prove_one
export work table timeout_s root outcomes

if [[ $# -gt 0 ]]; then
  rows=$(python3 dv/mutants/mutate.py rows "${table}" | grep -E "^($(IFS='|'; echo "$*")) ")
else
  rows=$(python3 dv/mutants/mutate.py rows "${table}")
fi

# Rows with a proof to rerun go first, then the rows of the benches that take longest to build
# and run, so that the pool does not end on one long row.
weight() {
  if grep -q "^$1,proved," "${outcomes}"; then echo 0; return; fi
  case $2 in
    test-lvl) echo 1 ;;
    test-front) echo 2 ;;
    test-cond) echo 3 ;;
    test-qr) echo 4 ;;
    *) echo 5 ;;
  esac
}
rows=$(echo "${rows}" | while read -r id test; do echo "$(weight "${id}" "${test}") ${id} ${test}"; done |
  sort -k1,1n -k2,2n | cut -d' ' -f2-)
echo "${rows}" | xargs -P "${jobs}" -L 1 bash -c 'run_one "$0" "$1"' | tee "${results}"

killed=$(grep -c ' killed$' "${results}" || true)
total=$(wc -l <"${results}")
echo "mutants: ${killed} of ${total} killed"
for state in survived build-error timeout line-gone; do
  grep " ${state}$" "${results}" | sed "s/^/  /" || true
done

# SURVIVORS
# A survivor passes only with a proof that runs now or a written waiver.
waivers=$(grep -c '^[0-9]*,waived,' "${outcomes}" || true)
[[ ${waivers} -le 2 ]] || { echo "mutants: ${waivers} waivers, at most 2 are allowed"; exit 1; }
failed=0
while read -r id test state; do
  [[ "${state}" == killed ]] && continue
  row=$(grep "^${id}," "${outcomes}" || true)
  outcome=$(echo "${row}" | cut -d, -f2)
  case "${outcome}" in
    proved)
      if [[ "$(cat "${work}/proof.${id}.status" 2>/dev/null)" == pass ]]; then
        echo "  ${id} proved equivalent"
      else
        echo "  ${id} proof failed, log ${work}/proof.${id}.log"
        tail -n 20 "${work}/proof.${id}.log" || true
        failed=1
      fi
      ;;
    waived) echo "  ${id} waived: $(echo "${row}" | cut -d, -f4-)" ;;
    *)
      # an open survivor stays a failure unless the known-issues list names it with its reason
      if grep -q "^mutant-${id} " dv/tests/known_issues.txt; then
        echo "  ${id} ${test} ${state}, known issue: $(grep "^mutant-${id} " dv/tests/known_issues.txt | cut -d' ' -f2- | sed 's/^ *//')"
      else
        echo "  ${id} ${test} ${state}, neither proved nor waived"
        failed=1
      fi
      ;;
  esac
done <"${results}"
[[ ${failed} -eq 0 ]]
