#!/usr/bin/env bash
# Layout of one unit

set -u -o pipefail

if [ $# -lt 3 ]; then
  echo "usage: tools/pnr_unit.sh UNIT BUILD_DIR THREADS [synth|equiv-synth|layout|clock-tree|equiv-routed|check ...]"
  exit 2
fi
unit=$1
build=$(realpath -m "$2")
threads=$3
shift 3
steps=${*:-synth equiv-synth layout clock-tree equiv-routed check}

root=$(pwd)
top=kgw_$unit
unit_dir=$build/$unit
flow_dir=$unit_dir/flow
results=$flow_dir/results/asap7/$unit/base
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
status_file=$unit_dir/status.txt

# Record one step's outcome
record() {
  echo "$1 $2" >> "$status_file"
  echo "pnr: $unit: $1 $2"
}

# List the macros that a netlist instantiates
netlist_macros() {
  grep -oE '^\s*(fakeram7|fakeregfile)_[0-9x]+ ' "$1" | tr -d ' ' | sort -u | tr '\n' ' '
}

# Write an equivalence job for a netlist one folder below the unit folder, and run it
equiv() {
  local label=$1 netlist=$2
  local job=$unit_dir/$label.yaml
  local golden_x=free
  local libs
  libs="'$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz', '$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz'"
  libs+=", '$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz', '$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib'"
  libs+=", '$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz'"
  for macro in $(netlist_macros "$unit_dir/$netlist"); do
    libs+=", '$lib_dir/$macro.lib'"
  done

  # Let an x of the reference take any value where the reference findings name one
  if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$unit_dir/synth/reference.v.findings"; then
    golden_x=dont_care
    echo "pnr: $unit: reference findings name x, undriven or case values, so golden_x is dont_care"
  fi

  cat > "$job" <<JOB
input_paths:
  - ['synth/reference.v', 'synth/reference.v.boxes']
  - ['$netlist', 'synth/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['synth/stages']
report_json: '$label.json'
log_file: '$label.log'
budget_wall_s: 3600
threads: $threads
JOB
  echo "pnr: $unit: equivalence of $netlist"
  (cd "$unit_dir" && $EQUIV_CMD --config "$label.yaml" > "$label.out" 2>&1)
  local code=$?
  grep -E 'Verdict' "$unit_dir/$label.out" | tail -1
  if [ $code -eq 0 ]; then
    record "$label" "passed golden_x=$golden_x"
  else
    record "$label" "failed exit=$code"
  fi
  return $code
}

# Run the flow's make on the unit's flow folder with the unit's settings
flow_make() {
  local macros
  macros=$(netlist_macros "$unit_dir/synth/netlist.v")
  (cd "$flow_dir" && make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    OPENROAD_EXE="$(command -v $ROUTER_CMD)" WORK_HOME="$flow_dir" \
    PNR_UNIT="$unit" PNR_TOP="$top" PNR_NETLIST="$unit_dir/synth/netlist.v" PNR_MACROS="$macros" \
    NUM_CORES="$threads" "$@")
}

mkdir -p "$unit_dir"
rm -f "$status_file"
status=0
for step in $steps; do
  case $step in
    synth)
      make --no-print-directory synth SYNTH_TOP="$top" SYNTH_FILES="syn/$unit.f" \
        SYNTH_SDC=syn/pnr/constraints.sdc SYNTH_SLACK_AFTER_LAYOUT=1 SYNTH_DIR="$unit_dir/synth" SYNTH_THREADS="$threads" \
        SYNTH_STAGES="$unit_dir/synth/stages" SYNTH_REFERENCE="$unit_dir/synth/reference.v" \
        && record synth passed || { record synth failed; status=1; }
      ;;
    equiv-synth)
      equiv equiv_synth synth/netlist.v || status=1
      ;;
    layout)
      macros=$(netlist_macros "$unit_dir/synth/netlist.v")
      echo "pnr: $unit: layout with macros: ${macros:-none}"
      rm -rf "$flow_dir"
      mkdir -p "$flow_dir"
      flow_make \
        DETAILED_ROUTE_ARGS="-droute_end_iter 64 -verbose 1 -drc_report_iter_step 5 -droute_time_limit ${ROUTE_TIME:-1500}" \
        > "$flow_dir/flow.log" 2>&1
      code=$?
      tail -3 "$flow_dir/flow.log"
      if [ $code -eq 0 ]; then record layout passed; else record layout "failed exit=$code"; status=1; fi
      ;;
    clock-tree)
      # Report the clock tree's insertion delays at each corner from the clock tree step's result
      tree_report=$flow_dir/reports/asap7/$unit/base/4_clock_tree.rpt
      rm -f "$tree_report"
      flow_make RUN_SCRIPT="$root/syn/pnr/clock_tree.tcl" RUN_LOG_NAME_STEM=4_clock_tree run \
        > "$flow_dir/clock_tree.log" 2>&1
      code=$?
      if [ $code -eq 0 ] && grep -q '^corner BC latency' "$tree_report" 2>/dev/null; then
        grep -E '^corner| [0-9.]+ latency$' "$tree_report"
        record clock_tree passed
      else
        record clock_tree "failed exit=$code"
        status=1
      fi
      ;;
    equiv-routed)
      mkdir -p "$unit_dir/routed"
      if [ -f "$results/6_final.v" ]; then
        cp "$results/6_final.v" "$unit_dir/routed/netlist.v"
        equiv equiv_routed routed/netlist.v || status=1
      else
        record equiv_routed "failed no routed netlist"
        status=1
      fi
      ;;
    check)
      python3 syn/pnr/check_reports.py "$flow_dir" "$unit" "$top" > "$unit_dir/check.txt" 2>&1
      code=$?
      cat "$unit_dir/check.txt"
      if [ $code -eq 0 ]; then record check passed; else record check failed; status=1; fi
      ;;
    *)
      echo "pnr: unknown step $step"
      exit 2
      ;;
  esac
done
exit $status
