#!/usr/bin/env bash
# Usage: draw.sh [--add N [FILE...]]
set -euo pipefail

cd "$(dirname "${BASH_SOURCE[0]}")/../.."
table=dv/mutants/table.csv
work=build/mutants/draw
count=30
mode=new
only=()
if [[ "${1:-}" == "--add" ]]; then
  mode=old
  count="${2:?draw.sh --add needs a count}"
  # an added draw may be limited to the files of a new unit
  only=("${@:3}")
elif [[ -e "${table}" ]]; then
  echo "draw: ${table} exists; rows are only added (draw.sh --add N)" >&2
  exit 1
fi
mkdir -p "${work}"

# FIXED RANDOM SOURCES
# A keystream from a constant pass phrase gives the same draw on every machine.
source_bytes() {
  # openssl ends on SIGPIPE once head has its bytes, so the size is checked instead
  openssl enc -aes-256-ctr -pass "pass:hexham-mimo-mutants-$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null |
    head -c 1048576 >"${work}/random.$1" || true
  [[ $(wc -c <"${work}/random.$1") -eq 1048576 ]] || { echo "draw: no random source"; exit 1; }
}
max_id() {
  if [[ -f "${table}" ]]; then awk -F, '/^[0-9]/ { if ($1 > top) top = $1 } END { print top + 0 }' "${table}"; else echo 0; fi
}
rows_now() {
  if [[ -f "${table}" ]]; then awk '/^[0-9]/ { rows++ } END { print rows + 0 }' "${table}"; else echo 0; fi
}
# each added draw takes fresh random sources, counted by the rows ever drawn
draw_round=$((($(max_id) + 29) / 30))
for stream in control data operator; do source_bytes "${stream}-${draw_round}"; done

# CANDIDATE LINES
units=()
files=(rtl/hx_*.sv)
((${#only[@]})) && files=("${only[@]}")
for file in "${files[@]}"; do
  case "${file}" in
    *_pkg.sv | rtl/hx_detector.sv) ;;
    *) units+=("${file}") ;;
  esac
done
python3 dv/mutants/mutate.py candidates "${units[@]}" >"${work}/all.txt"
if [[ "${mode}" == old ]]; then
  python3 dv/mutants/mutate.py lines "${table}" | sed 's/$/:/' >"${work}/taken.txt"
  grep -v -F -f "${work}/taken.txt" "${work}/all.txt" >"${work}/free.txt" || true
else
  cp "${work}/all.txt" "${work}/free.txt"
fi
grep ':control$' "${work}/free.txt" >"${work}/control.txt" || true
grep ':data$' "${work}/free.txt" >"${work}/data.txt" || true

# HALF CONTROL, HALF DATAPATH
half=$((count / 2))
shuf -n "${half}" --random-source="${work}/random.control-${draw_round}" "${work}/control.txt" \
  >"${work}/drawn.txt"
taken=$(wc -l <"${work}/drawn.txt")
shuf -n $((count - taken)) --random-source="${work}/random.data-${draw_round}" "${work}/data.txt" \
  >>"${work}/drawn.txt"
shuf -i 0-999 -r -n "${count}" --random-source="${work}/random.operator-${draw_round}" \
  >"${work}/operators.txt"

# THE TEST THAT SHOULD CATCH EACH LINE
test_for() {
  local file=$1 fragment
  for fragment in dv/unit/*/unit.mk; do
    [[ -f "${fragment}" ]] || continue
    if grep -qF "$(basename "${file}")" "${fragment}"; then
      echo "test-$(basename "$(dirname "${fragment}")")"
      return
    fi
  done
  case "$(basename "${file}" .sv)" in
    hx_out* | hx_regs* | hx_cfg* | hx_front*) echo "top:errors/1" ;;
    hx_llr*) echo "top:noise_free/1" ;;
    hx_qual*) echo "top:qual_shapes/1" ;;
    hx_ctx* | hx_rot*) echo "top:reconfig/1" ;;
    *) echo "top:random/1" ;;
  esac
}

while read -r spec <&3 && read -r operator <&4; do
  python3 dv/mutants/mutate.py add "${table}" "${spec}" "${operator}" "$(test_for "${spec%%:*}")" \
    "${mode}"
  mode=old
done 3<"${work}/drawn.txt" 4<"${work}/operators.txt"

echo "draw: $(rows_now) rows in ${table}"
