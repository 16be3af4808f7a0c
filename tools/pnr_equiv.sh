#!/bin/bash
# Equivalence of a unit's synthesized and routed netlists with its RTL.
set -euo pipefail

# pnr_equiv.sh direct|synth|layout OUT UNIT CORES [MODULES..]
#   direct: the RTL of the whole unit against the routed netlist, guided by its stages, on
#           CORES threads
#   synth:  the RTL of each part against its synthesized netlist, guided by its stages. Each
#           kept module is a part, and the unit is the last. Every part has the other kept
#           modules as black boxes on both sides, so that every pin of a module is compared
#           where it meets the rest, also where kept modules hold one another. Up to CORES
#           of these run at once, on PNR_EQUIV_THREADS threads each (1 by default).
#   layout: the synthesized netlists of the unit and its modules, read as one design, against
#           the whole routed netlist, on CORES threads. Layout may give the modules new ports,
#           so it is not proved module by module.
# The steps synth and layout together prove the routed netlist equal to the RTL. Each proof
# writes its result into OUT/equiv/STEP/PART/result, and the step lists them as "part result"
# in OUT/equiv/STEP/parts.txt. PNR_EQUIV_PARTS names the parts to prove again and keeps the
# results of the others. PNR_PARAMS gives the unit's top parameters as NAME=VALUE words.
main() {
  step=$1
  out=$2
  unit=$3
  cores=$4
  shift 4
  modules="$*"
  gatesyn=${GATESYN:-gatesyn}
  eqcheck=${EQCHECK:-eqcheck}
  read -r -a lib_flags <<< "${PNR_LIB_FLAGS:?}"
  macros=${PNR_MACROS:-}
  budget=${PNR_EQUIV_BUDGET:-1800}
  routed=$out/flow/results/asap7/$unit/base/6_final.v
  if [[ $step != direct && $step != synth && $step != layout ]]; then
    echo "usage: pnr_equiv.sh direct|synth|layout OUT UNIT CORES [MODULES..]"
    exit 2
  fi
  threads=${PNR_EQUIV_THREADS:-1}
  kept=$modules
  if [[ $step != synth ]]; then
    modules=""
    threads=$cores
    test -f "$routed" || { echo "pnr: $routed is missing"; exit 1; }
  fi
  parts=()
  for module in $modules; do parts+=("$module"); done
  parts+=("$unit")
  chosen=${PNR_EQUIV_PARTS:-${parts[*]}}
  if [[ -z ${PNR_EQUIV_PARTS:-} ]]; then
    rm -rf "$out/equiv/$step"
  fi
  mkdir -p "$out/equiv/$step"

  # the largest parts first, so that the small ones fill the other slots
  readarray -t chosen < <(for part in $chosen; do
    echo "$(cat "$(part_netlist "$part")" 2>/dev/null | wc -c) $part"; done | sort -rn | awk '{print $2}')

  running=0
  for part in "${chosen[@]}"; do
    rm -rf "${out:?}/equiv/$step/$part"
    if [[ $running -ge $cores ]]; then
      wait -n || true
      running=$((running - 1))
    fi
    prove_part "$part" "$modules" &
    running=$((running + 1))
  done
  wait || true

  : > "$out/equiv/$step/parts.txt"
  for part in "${parts[@]}"; do
    result=$(cat "$out/equiv/$step/$part/result" 2>/dev/null || echo no_answer)
    echo "$part $result" >> "$out/equiv/$step/parts.txt"
  done
  cat "$out/equiv/$step/parts.txt"
}

# the synthesized netlist of a part
part_netlist() {
  if [[ $1 == "$unit" ]]; then
    echo "$out/synth/$unit.v"
  else
    echo "$out/synth/$1/$1.v"
  fi
}

# prove_part TOP BOXES: proves module TOP, with the modules BOXES as black boxes, and writes
# its result into the part's folder. A box of the name TOP is passed over.
prove_part() {
  local top=$1 boxes=$2
  local dir=$out/equiv/$step/$top
  local stages=$out/synth/stages
  [[ $top == "$unit" ]] || stages=$out/synth/$top/stages
  local status=0 result
  mkdir -p "$dir/in"
  echo no_answer > "$dir/result"

  # The boxes file declares the macros and kept modules for both sides.
  local ref_flags=("${lib_flags[@]}") param
  for macro in $macros $boxes; do ref_flags+=(--blackbox "$macro"); done
  # the unit's own parameters, as its synthesis had them
  if [[ $top == "$unit" ]]; then
    for param in ${PNR_PARAMS:-}; do ref_flags+=(-G "$param"); done
  fi
  (cd "$out/src" && "$gatesyn" ref --top "$top" "${ref_flags[@]}" -o "$dir/in/ref.v" \
    --findings "$dir/in/ref.findings" \
    -D HX_ASAP7_MACROS -D HX_ASAP7_CELLS -f rtl/hx_detector.f > "$dir/ref.log" 2>&1) || status=$?
  if [[ $status -ne 0 ]]; then
    tail -n 5 "$dir/ref.log"
    echo no_reference > "$dir/result"
    return
  fi

  local golden candidate coarse hints
  if [[ $step != layout ]]; then
    golden=in/ref.v
    coarse=true
    if [[ $step == synth ]]; then
      cp "$(part_netlist "$top")" "$dir/in/netlist.v"
      candidate=in/netlist.v
    else
      cp "$routed" "$dir/in/routed.v"
      candidate=in/routed.v
    fi
    test -d "$stages" || { echo "pnr: $stages is missing"; echo no_stages > "$dir/result"; return; }
    cp -r "$stages" "$dir/in/stages"
    hints="hints: ['in/stages']"
  else
    local module
    golden="['in/netlist.v'"
    cp "$(part_netlist "$top")" "$dir/in/netlist.v"
    for module in $kept; do
      cp "$(part_netlist "$module")" "$dir/in/$module.v"
      golden+=", 'in/$module.v'"
    done
    golden+=", 'in/ref.v.boxes']"
    coarse=false
    cp "$routed" "$dir/in/routed.v"
    candidate=in/routed.v
    hints=""
  fi

  {
    echo "input_paths:"
    if [[ $step == layout ]]; then
      echo "  - $golden"
    else
      echo "  - ['$golden', 'in/ref.v.boxes']"
    fi
    echo "  - ['$candidate', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo -n "liberty_files: ["
    local first=1 file
    for file in "${lib_flags[@]}"; do
      [[ $file == --lib ]] && continue
      [[ $first -eq 1 ]] || echo -n ", "
      echo -n "'$file'"
      first=0
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: $coarse"
    echo "clock: ['clk']"
    [[ -z $hints ]] || echo "$hints"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
    echo "budget_wall_s: $budget"
    echo "threads: $threads"
  } > "$dir/job.yaml"

  status=0
  (cd "$dir" && "$eqcheck" --config job.yaml > run.log 2>&1) || status=$?
  case $status in
    0) result=pass ;;
    1) result=fail ;;
    *) result="no_answer($status)" ;;
  esac
  echo "$result" > "$dir/result"
  echo "pnr: $step equivalence of $top: $result"
}

main "$@"; exit
