#!/bin/bash
# Synthesis, place and route, sign-off figures and equivalence of one unit.
set -euo pipefail

# The whole script is one function, so that bash reads it to the end before it runs.
main() {
  unit=$1
  stop=${2:-}
  repo=$(pwd)
  out=$repo/build/pnr/$unit
  if [[ $stop == synth ]]; then
    out=$repo/build/pnr/synth/$unit
  elif [[ -n $stop ]]; then
    echo "usage: pnr_unit.sh UNIT [synth]"
    exit 2
  fi
  cores=${PNR_CORES:-4}
  flow_home=${FLOW_HOME:-/opt/orfs/flow}
  platform=$flow_home/platforms/asap7
  gatesyn=${GATESYN:-gatesyn}
  laypnr=$(command -v "${LAYPNR:-laypnr}") || { echo "pnr: laypnr is not on PATH"; exit 1; }
  eqcheck=${EQCHECK:-eqcheck}
  python=${PYTHON:-python3}

  # same cells and macros as the flow: the platform's don't-use list is kept in synthesis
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

  rm -rf "$out"
  mkdir -p "$out/synth" "$out/eq/in" "$out/src"

  # SOURCES
  # Synthesis and the equivalence reference read one copy of rtl/, taken here, so that
  # both see the same sources while the working tree moves on.
  cp -r rtl "$out/src/rtl"
  source_state=$(git rev-parse --short HEAD)
  if [[ -n $(git status --porcelain -- rtl) ]]; then
    source_state+="+changes"
  fi
  echo "pnr: $unit synthesis of rtl/ at $source_state"

  # SYNTHESIS
  status=0
  (cd "$out/src" && "$gatesyn" --run-record "$out/synth/$unit.run.json" --top "$unit" "${lib_flags[@]}" \
    --sdc "$repo/pnr/hx_unit.sdc" --same-polarity --threads "$cores" \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' ${PNR_SYNTH_FLAGS:-} \
    --stages "$out/eq/in/stages" --stat "$out/synth/$unit.stat.txt" -o "$out/synth/$unit.v" \
    -D HX_ASAP7_MACROS -D HX_ASAP7_CELLS -f rtl/hx_detector.f \
    > "$out/synth/$unit.log" 2>&1) || status=$?
  "$python" tools/check_record.py "$out/synth/$unit.run.json" "$status"
  if grep -q "SDC-002" "$out/synth/$unit.log"; then
    grep "SDC-002" "$out/synth/$unit.log"
    echo "pnr: synthesis could not apply every constraint of pnr/hx_unit.sdc"
    exit 1
  fi
  cells=$(awk '/ cells$/ {print $1; exit}' "$out/synth/$unit.stat.txt")
  if [[ $stop == synth ]]; then
    echo "$unit rtl=$source_state cells=$cells synthesis_only" | tee "$out/summary.txt"
    exit 0
  fi

  # PLACE AND ROUTE
  echo "pnr: $unit place and route ($cells cells)"
  status=0
  make -f "$flow_home/Makefile" DESIGN_CONFIG="$repo/pnr/config.mk" DESIGN_NAME="$unit" \
    WORK_HOME="$out/flow" FLOW_HOME="$flow_home" OPENROAD_EXE="$laypnr" \
    SYNTH_NETLIST_FILES="$out/synth/$unit.v" NUM_CORES="$cores" finish \
    > "$out/flow.log" 2>&1 || status=$?
  results=$out/flow/results/asap7/$unit/base
  reports=$out/flow/reports/asap7/$unit/base
  logs=$out/flow/logs/asap7/$unit/base
  if [[ $status -ne 0 || ! -f $reports/signoff.txt ]]; then
    tail -n 20 "$out/flow.log"
    echo "$unit cells=$cells routed=no" > "$out/summary.txt"
    echo "pnr: $unit did not finish the flow"
    exit 1
  fi

  # SIGN-OFF FIGURES
  drc=$("$python" -c 'import json,sys; print(json.load(open(sys.argv[1]))["detailedroute__route__drc_errors"])' \
    "$logs/5_2_route.json")
  declare -A figure
  while read -r key value; do
    figure[$key]=$value
  done < <(grep -v '^unrouted_net ' "$reports/signoff.txt")

  # EQUIVALENCE OF THE ROUTED NETLIST
  echo "pnr: $unit equivalence of the routed netlist"
  ref_flags=()
  for file in "${lib_flags[@]}"; do ref_flags+=("$file"); done
  for macro in $macros; do ref_flags+=(--blackbox "$macro"); done
  (cd "$out/src" && "$gatesyn" ref --top "$unit" "${ref_flags[@]}" -o "$out/eq/in/ref.v" \
    --findings "$out/eq/in/ref.findings" \
    -D HX_ASAP7_MACROS -D HX_ASAP7_CELLS -f rtl/hx_detector.f > "$out/eq/ref.log" 2>&1)
  cp "$results/6_final.v" "$out/eq/in/routed.v"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/routed.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$unit'"
    echo "verilog_design2_top: '$unit'"
    echo -n "liberty_files: ["
    first=1
    for file in "${lib_flags[@]}"; do
      [[ $file == --lib ]] && continue
      [[ $first -eq 1 ]] || echo -n ", "
      echo -n "'$file'"
      first=0
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk']"
    echo "hints: ['in/stages']"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
    echo "budget_wall_s: 1800"
    echo "threads: $cores"
  } > "$out/eq/job.yaml"
  status=0
  (cd "$out/eq" && "$eqcheck" --config job.yaml > run.log 2>&1) || status=$?
  case $status in
    0) equal=pass ;;
    1) equal=fail ;;
    *) equal="no_answer($status)" ;;
  esac
  tail -n 5 "$out/eq/run.log"

  # SUMMARY
  line="$unit rtl=$source_state cells=$cells routed_insts=${figure[instances]} unrouted=${figure[unrouted_nets]} drc=$drc"
  line+=" setup_WC=${figure[setup_slack_WC]} hold_WC=${figure[hold_slack_WC]}"
  line+=" setup_BC=${figure[setup_slack_BC]} hold_BC=${figure[hold_slack_BC]} equivalence=$equal"
  echo "$line" | tee "$out/summary.txt"

  "$python" - "$out/summary.txt" <<'CHECK'
import sys
fields = dict(item.split("=", 1) for item in open(sys.argv[1]).read().split()[1:])
misses = []
if fields["unrouted"] != "0":
    misses.append("unrouted nets")
if fields["drc"] != "0":
    misses.append("router DRC violations")
for key in ("setup_WC", "hold_WC", "setup_BC", "hold_BC"):
    if float(fields[key]) < 0:
        misses.append(f"negative {key} slack")
if fields["equivalence"] != "pass":
    misses.append("routed netlist not proved equal to the RTL")
if misses:
    print("pnr: miss: " + ", ".join(misses))
    sys.exit(1)
print("pnr: clean")
CHECK
}

main "$@"
exit
