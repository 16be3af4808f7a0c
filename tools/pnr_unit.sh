#!/bin/bash
# Synthesis, place and route, sign-off figures and equivalence of one unit.
set -euo pipefail

# The script is made of functions and ends on the line that calls them, so that bash has
# read it to the end before it runs.
main() {
  unit=$1
  stop=${2:-}
  repo=$(pwd)
  python=${PYTHON:-python3}
  # parameters of the unit's top, as NAME=VALUE words
  read -r -a words <<< "${PNR_PARAMS:-}"
  params=${words[*]}
  name=$(run_name)
  out=$repo/build/pnr/$name
  case $stop in
    "" | layout | equiv) ;;
    synth) out=$repo/build/pnr/synth/$name ;;
    summary)
      show_summary
      return
      ;;
    *)
      echo "usage: pnr_unit.sh UNIT [synth|layout|equiv|summary]"
      exit 2
      ;;
  esac
  # A run that stops early must not leave the summary of an earlier one behind.
  rm -f "$out/summary.txt"

  cores=${PNR_CORES:-4}
  flow_home=${FLOW_HOME:-/opt/orfs/flow}
  platform=$flow_home/platforms/asap7
  gatesyn=${GATESYN:-gatesyn}
  laypnr=$(command -v "${LAYPNR:-laypnr}") || { echo "pnr: laypnr is not on PATH"; exit 1; }
  eqcheck=${EQCHECK:-eqcheck}
  # modules synthesized on their own and proved part by part
  modules=${PNR_MODULES:-}

  # same cells and macros as the flow, with the don't-use list of the full-size synthesis
  test -f "$repo/tools/dont_use.txt" || { echo "pnr: tools/dont_use.txt is missing"; exit 1; }
  dont_use_flags=()
  while read -r pattern; do
    dont_use_flags+=(--dont-use "$pattern")
  done < <(grep -v -e '^\s*#' -e '^\s*$' "$repo/tools/dont_use.txt")
  [[ ${#dont_use_flags[@]} -gt 0 ]] || { echo "pnr: tools/dont_use.txt lists no cells"; exit 1; }
  macros="fakeram7_256x256 fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64"
  slow_libs="$platform/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
    $platform/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
    $platform/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
    $platform/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
    $platform/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  lib_flags=()
  for lib in $slow_libs; do lib_flags+=(--lib "$lib"); done
  for macro in $macros; do lib_flags+=(--lib "$platform/lib/NLDM/$macro.lib"); done
  for file in "${lib_flags[@]}"; do
    [[ $file == --lib ]] || test -f "$file" || { echo "pnr: $file is missing"; exit 1; }
  done

  results=$out/flow/results/asap7/$unit/base
  reports=$out/flow/reports/asap7/$unit/base
  logs=$out/flow/logs/asap7/$unit/base
  flow_flags=()
  if [[ -n $modules ]]; then
    flow_flags+=(PNR_KEEP_MODULES=1)
  fi

  # An equivalence run alone takes the synthesis and layout already in the run's folder.
  if [[ $stop == equiv ]]; then
    for file in "$out/src/commit.txt" "$out/synth/cells.txt" "$results/6_final.v" \
      "$reports/signoff.txt" "$logs/5_2_route.json"; do
      test -f "$file" || { echo "pnr: $file is missing, run the unit's layout first"; exit 1; }
    done
    source_state=$(cat "$out/src/commit.txt")
    cells=$(cat "$out/synth/cells.txt")
    if [[ $(cat "$out/src/params.txt" 2>/dev/null) != "$params" ]]; then
      echo "pnr: $out/src/params.txt does not hold the parameters '$params'"
      exit 1
    fi
    # Parts whose synthesized netlist is already proved keep their result.
    if [[ -n $modules ]]; then
      again=""
      for part in $modules $unit; do
        [[ $(part_result synth "$part") == pass ]] || again+=" $part"
      done
      [[ -z $again ]] || PNR_EQUIV_PARTS="${again# }" equivalence synth
    fi
    signoff_and_equivalence
    return
  fi

  rm -rf "$out"
  mkdir -p "$out/synth" "$out/src"

  # SOURCES
  # Synthesis and the equivalence reference read one copy of rtl/, taken here, so that
  # both see the same sources while the working tree moves on.
  cp -r rtl "$out/src/rtl"
  source_state=$(git rev-parse --short HEAD)
  if [[ -n $(git status --porcelain -- rtl) ]]; then
    source_state+="+changes"
  fi
  echo "$source_state" > "$out/src/commit.txt"
  echo "$params" > "$out/src/params.txt"
  echo "pnr: $unit synthesis of rtl/ at $source_state${params:+ with $params}"

  # SYNTHESIS
  # A kept module is synthesized alone, with stages of its own for its own proof, and the
  # unit around it with the module as a black box. The flow reads the netlists as one. Kept
  # modules may hold one another, so each is synthesized with the others as black boxes
  # (the box of its own name is passed over, because it is the top).
  netlists=()
  cells=0
  for module in $modules; do
    synthesize_part "$module" "$out/synth/$module" "$modules"
    netlists+=("$out/synth/$module/$module.v")
    cells=$((cells + $(unit_cells "$out/synth/$module/$module.stat.txt")))
  done
  synthesize_part "$unit" "$out/synth" "$modules"
  netlists=("$out/synth/$unit.v" "${netlists[@]}")
  cells=$((cells + $(unit_cells "$out/synth/$unit.stat.txt")))
  echo "$cells" > "$out/synth/cells.txt"
  if [[ $stop == synth ]]; then
    echo "$(summary_head) cells=$cells synthesis_only" | tee "$out/summary.txt"
    exit 0
  fi

  # EQUIVALENCE OF THE SYNTHESIZED NETLISTS
  # Where modules are kept, each part's netlist is proved against its RTL before layout, and
  # the routed netlist is later proved against these netlists. A run that stops at layout
  # leaves both steps to the equivalence run, so that slow proofs can run beside the layout.
  if [[ -n $modules && $stop != layout ]]; then
    equivalence synth
  fi

  # PLACE AND ROUTE
  echo "pnr: $unit place and route ($cells cells)"
  status=0
  make -f "$flow_home/Makefile" DESIGN_CONFIG="$repo/pnr/config.mk" DESIGN_NAME="$unit" \
    WORK_HOME="$out/flow" FLOW_HOME="$flow_home" OPENROAD_EXE="$laypnr" \
    SYNTH_NETLIST_FILES="${netlists[*]}" NUM_CORES="$cores" "${flow_flags[@]}" finish \
    > "$out/flow.log" 2>&1 || status=$?
  if [[ $status -ne 0 || ! -f $reports/signoff.txt ]]; then
    tail -n 20 "$out/flow.log"
    echo "$(summary_head) cells=$cells routed=no" > "$out/summary.txt"
    echo "pnr: $name did not finish the flow"
    exit 1
  fi
  if [[ $stop == layout ]]; then
    echo "$(summary_head) cells=$cells layout_only" | tee "$out/summary.txt"
    echo "pnr: $name laid out, the equivalence run (pnr_unit.sh $unit equiv${params:+ with PNR_PARAMS=\"$params\"}) proves it"
    exit 0
  fi

  signoff_and_equivalence
}

# The run's folder name: the unit, then NAME-VALUE for each parameter (hx_lvl.Position-1). A
# Verilog name holds no minus, so the name stays unique, and make and the flow's scripts take
# it as a plain path, which an equals sign would not be.
run_name() {
  local param run=$unit
  for param in $params; do
    if [[ ! $param =~ ^[A-Za-z_][A-Za-z0-9_]*=[A-Za-z0-9_.+-]+$ ]]; then
      echo "pnr: parameter '$param' is not NAME=VALUE with a plain value" >&2
      exit 2
    fi
    run+=".${param%%=*}-${param#*=}"
  done
  echo "$run"
}

# the unit, its sources and its parameters, as the summary line begins
summary_head() {
  echo "$unit rtl=$source_state${params:+ params=${params// /,}}"
}

# Prints the summary of the run and passes only where it is the clean summary of a whole run.
show_summary() {
  if [[ ! -f $out/summary.txt ]]; then
    echo "$name not run"
    exit 1
  fi
  cat "$out/summary.txt"
  check_summary "$out/summary.txt" "$name"
}

# synthesize_part TOP DIR BOXES: synthesizes module TOP into DIR, with the modules BOXES as
# black boxes.
synthesize_part() {
  local top=$1 dir=$2 boxes=$3 box box_flags=() param param_flags=() status=0
  mkdir -p "$dir"
  for box in $boxes; do box_flags+=(--blackbox "$box"); done
  if [[ $top == "$unit" ]]; then
    for param in $params; do param_flags+=(-G "$param"); done
  fi
  (cd "$out/src" && "$gatesyn" --run-record "$dir/$top.run.json" --top "$top" "${lib_flags[@]}" \
    --sdc "$repo/pnr/hx_unit.sdc" --same-polarity --threads "$cores" \
    "${dont_use_flags[@]}" ${PNR_SYNTH_FLAGS:-} "${box_flags[@]}" "${param_flags[@]}" \
    --stages "$dir/stages" --stat "$dir/$top.stat.txt" -o "$dir/$top.v" \
    -D HX_ASAP7_MACROS -D HX_ASAP7_CELLS -f rtl/hx_detector.f \
    > "$dir/$top.log" 2>&1) || status=$?
  "$python" tools/check_record.py "$dir/$top.run.json" "$status"
  if grep -q "SDC-002" "$dir/$top.log"; then
    grep "SDC-002" "$dir/$top.log"
    echo "pnr: synthesis of $top could not apply every constraint of pnr/hx_unit.sdc"
    exit 1
  fi
}

# The cell count of the whole unit: a kept hierarchy lists each module and then the total.
unit_cells() {
  awk '/^=== design hierarchy ===/ {total = 1} / cells$/ && (total || !first) {first = $1; if (total) {print $1; exit}}
    END {if (!total) print first}' "$1"
}

# part_result STEP PART: the result of one proof, no_answer where there is none.
part_result() {
  cat "$out/equiv/$1/$2/result" 2>/dev/null || echo no_answer
}

# equivalence STEP: runs pnr_equiv.sh, which leaves the result of each proof in
# equiv/STEP/PART/result.
equivalence() {
  echo "pnr: $unit equivalence, step $1"
  PNR_LIB_FLAGS="${lib_flags[*]}" PNR_MACROS="$macros" PNR_PARAMS="$params" GATESYN="$gatesyn" \
    EQCHECK="$eqcheck" \
    bash "$repo/tools/pnr_equiv.sh" "$1" "$out" "$unit" "$cores" $modules || true
}

signoff_and_equivalence() {
  # SIGN-OFF FIGURES
  drc=$("$python" -c 'import json,sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
    "$logs/5_2_route.json")
  declare -A figure
  while read -r key value; do
    figure[$key]=$value
  done < <(grep -v '^unrouted_net ' "$reports/signoff.txt")

  # EQUIVALENCE OF THE ROUTED NETLIST
  # A unit without kept modules is proved whole, the RTL against the routed netlist. With kept
  # modules the routed netlist is proved against the synthesized netlists, whose parts the
  # synthesis step proved against the RTL, and every proof of both steps has to pass.
  parts=""
  equal=pass
  if [[ -z $modules ]]; then
    equivalence direct
    steps="direct"
  else
    equivalence layout
    steps="synth layout"
  fi
  for step in $steps; do
    step_parts=$unit
    [[ $step != synth ]] || step_parts="$modules $unit"
    for part in $step_parts; do
      result=$(part_result "$step" "$part")
      [[ $step == direct ]] || parts+=" eq_${step}_$part=$result"
      if [[ $result == fail ]]; then
        equal=fail
      elif [[ $result != pass && $equal == pass ]]; then
        equal=$result
      fi
    done
  done

  # SUMMARY
  line="$(summary_head) cells=$cells routed_insts=${figure[instances]:-missing}"
  line+=" unrouted=${figure[unrouted_nets]:-missing} drc=$drc"
  line+=" hold_buffers=${figure[hold_buffers]:-missing}"
  line+=" io_latency_WC=${figure[io_latency_WC]:-missing} io_latency_BC=${figure[io_latency_BC]:-missing}"
  line+=" tree_spread_WC=${figure[tree_spread_WC]:-missing} tree_spread_BC=${figure[tree_spread_BC]:-missing}"
  line+=" setup_WC=${figure[setup_slack_WC]:-missing} hold_WC=${figure[hold_slack_WC]:-missing}"
  line+=" setup_BC=${figure[setup_slack_BC]:-missing} hold_BC=${figure[hold_slack_BC]:-missing}"
  if [[ -n $modules ]]; then
    line+="$parts"
  fi
  line+=" equivalence=$equal"
  echo "$line" | tee "$out/summary.txt"
  check_summary "$out/summary.txt" "$name"
}

# check_summary FILE NAME: passes a summary line of a whole run that meets every limit.
check_summary() {
  "$python" - "$1" "$2" <<'CHECK'
import sys
path, name = sys.argv[1], sys.argv[2]
fields = dict(item.split("=", 1) for item in open(path).read().split()[1:] if "=" in item)
needed = ("unrouted", "drc", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "equivalence")
absent = [key for key in needed if key not in fields]
if absent:
    print(f"pnr: {name} miss: not the summary of a whole run (no {', '.join(absent)})")
    sys.exit(1)
misses = []
if fields["unrouted"] != "0":
    misses.append("unrouted nets")
if fields["drc"] != "0":
    misses.append("router DRC violations")
for key in ("setup_WC", "hold_WC", "setup_BC", "hold_BC"):
    try:
        if float(fields[key]) < 0:
            misses.append(f"negative {key} slack")
    except ValueError:
        misses.append(f"{key} slack missing from the sign-off report")
reported = ("io_latency_WC", "io_latency_BC", "tree_spread_WC", "tree_spread_BC", "hold_buffers")
if any("missing" in fields.get(key, "missing") for key in reported):
    misses.append("port reference latency, tree spread or hold buffer count missing from the sign-off report")
if fields["equivalence"] != "pass":
    misses.append("routed netlist not proved equal to the RTL")
for key, value in fields.items():
    if key.startswith("eq_") and value != "pass":
        misses.append(f"{key} did not pass")
if misses:
    print(f"pnr: {name} miss: " + ", ".join(misses))
    sys.exit(1)
print(f"pnr: {name} clean")
CHECK
}

main "$@"; exit
