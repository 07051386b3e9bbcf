#!/usr/bin/env bash
# One block through gatesyn, the OpenROAD flow on laypnr, the report check and
# eqcheck of the routed netlist against the RTL. The step synth stops after
# gatesyn and proves its netlist instead, which takes minutes, not a layout.
#   [PNR_TOP=MODULE] [PNR_BLACKBOX='MODULE ..'] tools/layout_block.sh all|eqcheck|synth BLOCK OUT_DIR
#     [NAME=VALUE ..]
# PNR_BLACKBOX leaves the named modules black boxes in synthesis and in the
# reference, for a block proved in parts. A box with parameters is then named
# by their values (box__hash), since eqcheck takes no parameters on an
# instance.
set -euo pipefail

step=$1
block=$2
out=$(mkdir -p "$3" && cd "$3" && pwd)
shift 3
sizes=("$@")

root=$(cd "$(dirname "$0")/.." && pwd)
top=${PNR_TOP:-ptl_$block}
threads=${PNR_THREADS:-4}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD flow}"
reduced=0
if [ ${#sizes[@]} -gt 0 ]; then
  reduced=1
fi
nickname=ptl_$block$([ $reduced -eq 1 ] && echo _reduced || true)
reports=$out/reports/asap7/$nickname/base
results=$out/results/asap7/$nickname/base

params=()
for size in "${sizes[@]}"; do
  params+=(-G "$size")
done
boxes=()
ref_boxes=()
for box in ${PNR_BLACKBOX:-}; do
  boxes+=(-blackbox "$box")
  ref_boxes+=(--blackbox "$box")
done
if [ ${#boxes[@]} -gt 0 ]; then
  boxes+=(-boxes_by_parameters yes)
  ref_boxes+=(--boxes-by-parameters)
fi

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs=(
  "$lib_dir"/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  "$lib_dir"/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  "$lib_dir"/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  "$lib_dir"/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
)
macro_libs=("$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib)
lib_flags=()
for lib in "${cell_libs[@]}" "${macro_libs[@]}"; do
  lib_flags+=(--lib "$lib")
done

case $step in
  all | eqcheck | synth) ;;
  *) echo "FAIL $block: unknown step $step"; exit 1 ;;
esac

if [ "$step" != eqcheck ]; then
  # Synthesis at the layout size
  echo "[$block] synthesis"
  NUM_CORES=$threads gatesyn "$root/tools/synth.tcl" "$top" "$root/rtl/ptl_hub.f" \
    "$root/syn/ptl_hub.sdc" "$out/synth" "${params[@]}" "${boxes[@]}" > "$out/synth.log" 2>&1 ||
    { tail -20 "$out/synth.log"; exit 1; }
  grep -h "^cells\|^registers\|^worst slack" "$out/synth/results.txt" | sed "s/^/[$block]   /"
fi

if [ "$step" = all ]; then
  # Place and route, with the router and timer of laypnr in place of openroad
  echo "[$block] layout, log in $out/flow.log"
  rm -rf "$out/results" "$out/logs" "$out/reports" "$out/objects"
  start=$(date +%s)
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$out" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" PTL_BLOCK="ptl_$block" PTL_REDUCED=$reduced \
    OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$out/synth/$top.v" \
    WORK_HOME="$out" NUM_CORES="$threads" > "$out/flow.log" 2>&1 ||
    { tail -30 "$out/flow.log"; echo "FAIL $block: layout flow"; exit 1; }
  echo "[$block] layout took $(( ($(date +%s) - start) / 60 )) min"

  python3 "$root/syn/check_layout.py" "$block" "$reports" "$results"
fi

# Equivalence of the routed netlist, or of the gatesyn netlist for the step
# synth. The inputs lie one folder below the working folder, as eqcheck wants.
if [ "$step" = synth ]; then
  echo "[$block] equivalence of the synthesized netlist"
  eq=$out/eq_synth
  netlist=$out/synth/$top.v
else
  echo "[$block] equivalence"
  eq=$out/eq
  netlist=$results/6_final.v
fi
rm -rf "$eq"
mkdir -p "$eq/in"
test -s "$netlist" || { echo "FAIL $block: no netlist at $netlist"; exit 1; }
cp "$netlist" "$eq/in/routed.v"
cp -r "$out/synth/stages" "$eq/in/stages"
gatesyn ref --top "$top" "${lib_flags[@]}" \
  -D PTL_PDK_MACROS "${params[@]}" "${ref_boxes[@]}" -F "$root/rtl/ptl_hub.f" -o "$eq/in/ref.v" \
  --findings "$eq/in/findings.txt" > "$eq/ref.log" 2>&1 ||
  { tail -20 "$eq/ref.log"; echo "FAIL $block: reference"; exit 1; }

# Clocks from the layout's own report, resets by name. Without a layout the
# clocks are the scalar inputs that the SDC can clock (clk, core_clk, port_clk,
# apb_clk, host_clk), and a block with a clock bus must go through layout.
if [ "$step" = synth ]; then
  grep -qE "^\s*input\s+\[[^]]*\]\s*(link|xgmii)_clk\b" "$eq/in/routed.v" &&
    { echo "FAIL $block: clock bus, prove it after layout"; exit 1; }
  clocks=$(grep -oE "^\s*input\s+(clk|core_clk|port_clk|apb_clk|host_clk)\b" "$eq/in/routed.v" |
    awk '{print $NF}' | sort -u)
  test -n "$clocks" || { echo "FAIL $block: no clock input in the netlist"; exit 1; }
else
  clocks=$(sed -n '/^== clock ports/,/^== /{/^== /d;p}' "$reports/6_signoff.rpt")
  test -n "$clocks" || { echo "FAIL $block: no clock ports in the sign-off report"; exit 1; }
fi
resets=$(grep -oE "^\s*input\s+(\[[^]]*\]\s*)?[a-z_]*rst_n\b" "$eq/in/routed.v" | awk '{print $NF}' | sort -u)
quote() { sed "s/.*/'&'/" | paste -sd, -; }

# An x of the reference (a read past the end of an array that is not 2^n
# deep) must match the netlist, so the proof has to show that no such read is
# ever reached. EQCHECK_X=dont_care lets the netlist take any value there
# instead. That is a weaker check, run by hand only, and its result is never
# counted as a pass of make pnr.
golden_x=${EQCHECK_X:-free}
x_count=$(grep -c "^x " "$eq/in/findings.txt" || true)
if [ "$x_count" -gt 0 ]; then
  echo "[$block]   $x_count x sources in the reference, listed in $eq/in/findings.txt"
fi
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf '%s\n' "${cell_libs[@]}" "${macro_libs[@]}" | quote)]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: [$(echo "$clocks" | quote)]"
  echo "reset: {$(echo "$resets" | sed 's/.*/&: 0/' | paste -sd, - | sed 's/,/, /g')}"
  echo "reset_cycles: 2"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQCHECK_WALL:-1800}"
  if [ "$(echo "$clocks" | wc -l)" -gt 1 ]; then
    echo "control_rule: off"
  fi
} > "$eq/job.yaml"
rc=0
(cd "$eq" && eqcheck --config job.yaml > eqcheck.log 2>&1) || rc=$?
grep "Verdict" "$eq/eqcheck.log" | sed "s/.*Verdict: /[$block]   /" | cut -c1-240 || true
if [ $rc -ne 0 ]; then
  echo "FAIL $block: equivalence (exit $rc, log $eq/eqcheck.log)"
  exit 1
fi
if [ "$golden_x" != free ]; then
  echo "FAIL $block: equivalence proved only with golden_x: $golden_x, a weaker check"
  exit 1
fi
echo "PASS $block equivalence"
