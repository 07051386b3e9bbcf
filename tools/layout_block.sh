#!/usr/bin/env bash
# One block through gatesyn, the OpenROAD flow on laypnr, the report check and
# eqcheck of the routed netlist against the RTL. The step synth stops after
# gatesyn and proves its netlist instead, which takes minutes, not a layout.
#   [PNR_TOP=MODULE] [PNR_BLACKBOX='MODULE ..'] [PNR_PARTS='MODULE ..']
#     tools/layout_block.sh all|eqcheck|synth BLOCK OUT_DIR [NAME=VALUE ..]
# PNR_BLACKBOX leaves the named modules black boxes in synthesis and in the
# reference, for a block proved in parts. A box with parameters is then named
# by their values (box__hash), since eqcheck takes no parameters on an
# instance.
# PNR_PARTS lays the block out in the named parts. gatesyn builds each part
# on its own and the top with the parts as black boxes, and the layout keeps
# them as modules (link_design -hier, with set_opt_config -keep_module_ports
# in keep_modules.tcl). Each part of the routed netlist is then proved against
# its own RTL, and the top with the parts as black boxes.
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
parts=(${PNR_PARTS:-})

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

quote() { sed "s/.*/'&'/" | paste -sd, -; }

# One module of a netlist file, for a part proved alone
module_text() {
  awk -v name="$1" '$1 == "module" && $2 ~ "^" name "([ (;]|$)" {keep = 1}
    keep {print} keep && $1 == "endmodule" {exit}' "$2"
}

# Reference of the RTL with gatesyn
reference() {
  local dir=$1 ref_top=$2
  shift 2
  gatesyn ref --top "$ref_top" "${lib_flags[@]}" -D PTL_PDK_MACROS "$@" \
    -F "$root/rtl/ptl_hub.f" -o "$dir/in/ref.v" --findings "$dir/in/findings.txt" \
    > "$dir/ref.log" 2>&1 ||
    { tail -20 "$dir/ref.log"; echo "FAIL $block: reference of $ref_top"; return 1; }
}

declare -A values
declare -A design_of

# Pairs the parts that the netlist in DIR instantiates with the boxes of its
# reference. gatesyn names a part by its parameter values (part__hash) where
# a block builds it more than once, but keeps the plain name for its only
# build, while the reference always names a box that is given parameters by
# their values. A part with one build and one box is renamed to that box in
# the copy of the netlist. The values behind each box, from the comments of
# the box file, are kept for the proof of that part.
pair_boxes() {
  local dir=$1 part built named module box
  for part in "${parts[@]}"; do
    built=$(awk -v part="$part" '$1 == part || index($1, part "__") == 1 {print $1}' "$dir/in/routed.v" | sort -u)
    named=$(grep -oE "^module ${part}(__[0-9a-f]+)?\b" "$dir/in/ref.v.boxes" | awk '{print $2}' | sort -u)
    if [ -z "$built" ] && [ -z "$named" ]; then
      continue
    fi
    if [ "$(echo "$built" | wc -w)" -eq 1 ] && [ "$(echo "$named" | wc -w)" -eq 1 ]; then
      if [ "$built" != "$named" ]; then
        awk -v from="$built" -v to="$named" '$1 == from {sub(from, to)} {print}' "$dir/in/routed.v" \
          > "$dir/in/routed.v.new" && mv "$dir/in/routed.v.new" "$dir/in/routed.v"
      fi
      values[$built]=$(grep -E "^// $named: " "$dir/in/ref.v.boxes" | grep -oE "\.[A-Za-z_0-9]+\([^)]*\)" |
        sed -E 's/^\.([A-Za-z_0-9]+)\((.*)\)$/\1=\2/' | paste -sd' ' - || true)
      continue
    fi
    for module in $built; do
      echo "$named" | grep -qx "$module" ||
        { echo "FAIL $block: $module of the netlist is no box of the reference in $dir"; return 1; }
      values[$module]=$(grep -E "^// $module: " "$dir/in/ref.v.boxes" | grep -oE "\.[A-Za-z_0-9]+\([^)]*\)" |
        sed -E 's/^\.([A-Za-z_0-9]+)\((.*)\)$/\1=\2/' | paste -sd' ' - || true)
    done
  done
}

# One run of gatesyn on DESIGN into parts/MODULE, for a block in parts
part_synth() {
  local module=$1 design=$2 dir=$out/parts/$1
  shift 2
  mkdir -p "$dir"
  NUM_CORES=$threads gatesyn "$root/tools/synth.tcl" "$design" "$root/rtl/ptl_hub.f" \
    "$root/syn/ptl_hub.sdc" "$dir" "$@" > "$dir/synth.log" 2>&1 ||
    { tail -20 "$dir/synth.log"; echo "FAIL $block: synthesis of $module"; return 1; }
  grep -h "^cells\|^registers\|^worst slack" "$dir/results.txt" | sed "s|^|[$block/$module]   |"
}

# Synthesis in parts. The top is built with its parts as black boxes, and
# each part alone at the values that its place gives it, with the parts that
# it holds as boxes again. A part with one set of values keeps its plain name,
# and the instances in the module around it are renamed to match. The
# netlists are then joined into one, so every module of the layout comes from
# a run of its own, whose stages guide its proof.
synth_parts() {
  local box_options=() ref_boxes_all=() queue=("$top") children=() pids=()
  local module design dir part child built names count found options value pid
  for part in "${parts[@]}"; do
    box_options+=(-blackbox "$part")
    ref_boxes_all+=(--blackbox "$part")
  done
  rm -rf "$out/parts" "$out/synth"
  mkdir -p "$out/parts" "$out/synth"
  design_of[$top]=$top
  values[$top]=""
  part_synth "$top" "$top" "${params[@]}" "${box_options[@]}" -boxes_by_parameters yes || return 1

  while [ ${#queue[@]} -gt 0 ]; do
    module=${queue[0]}
    queue=("${queue[@]:1}")
    design=${design_of[$module]}
    dir=$out/parts/$module
    built=$(awk -v parts="${parts[*]}" 'BEGIN {n = split(parts, list, " ")}
      $1 != "module" {for (i = 1; i <= n; i++) if ($1 == list[i] || index($1, list[i] "__") == 1) print $1}' \
      "$dir/$design.v" | sort -u)
    test -n "$built" || continue

    # Values of its boxes, from a reference of the same design
    options=()
    if [ "$module" = "$top" ]; then
      options=("${params[@]}")
    else
      for value in ${values[$module]}; do
        options+=(-G "$value")
      done
    fi
    mkdir -p "$dir/boxes/in"
    reference "$dir/boxes" "$design" "${options[@]}" "${ref_boxes_all[@]}" --boxes-by-parameters || return 1
    children=()
    for part in "${parts[@]}"; do
      names=$(echo "$built" | awk -v part="$part" '$1 == part || index($1, part "__") == 1')
      test -n "$names" || continue
      count=$(echo "$names" | wc -l)
      for child in $names; do
        found=$(grep -E "^// $child: " "$dir/boxes/in/ref.v.boxes" | grep -oE "\.[A-Za-z_0-9]+\([^)]*\)" |
          sed -E 's/^\.([A-Za-z_0-9]+)\((.*)\)$/\1=\2/' | paste -sd' ' - || true)
        if [ "$count" -eq 1 ] && [ "$child" != "$part" ]; then
          awk -v from="$child" -v to="$part" '$1 == from {sub(from, to)} {print}' "$dir/$design.v" \
            > "$dir/$design.v.new" && mv "$dir/$design.v.new" "$dir/$design.v"
          child=$part
        fi
        values[$child]=$found
        design_of[$child]=$part
        children+=("$child")
      done
    done

    # The parts of one module are built side by side
    pids=()
    for child in "${children[@]}"; do
      options=()
      for value in ${values[$child]}; do
        options+=(-G "$value")
      done
      for part in "${parts[@]}"; do
        [ "$part" = "${design_of[$child]}" ] || options+=(-blackbox "$part")
      done
      part_synth "$child" "${design_of[$child]}" "${options[@]}" -boxes_by_parameters yes &
      pids+=($!)
    done
    for pid in "${pids[@]}"; do
      wait "$pid" || return 1
    done
    for child in "${children[@]}"; do
      if [ "$child" != "${design_of[$child]}" ]; then
        sed -i -E "s/^module ${design_of[$child]}\b/module $child/" "$out/parts/$child/${design_of[$child]}.v"
      fi
      queue+=("$child")
    done
  done

  # One netlist of every module, the top first
  {
    module_text "$top" "$out/parts/$top/$top.v"
    for module in "${!design_of[@]}"; do
      [ "$module" = "$top" ] || module_text "$module" "$out/parts/$module/${design_of[$module]}.v"
    done
  } > "$out/synth/$top.v"
  echo "[$block]   $(grep -c "^module" "$out/synth/$top.v") modules joined into one netlist"
}

if [ "$step" != eqcheck ]; then
  # Synthesis at the layout size
  echo "[$block] synthesis"
  if [ ${#parts[@]} -gt 0 ]; then
    synth_parts || exit 1
  else
    NUM_CORES=$threads gatesyn "$root/tools/synth.tcl" "$top" "$root/rtl/ptl_hub.f" \
      "$root/syn/ptl_hub.sdc" "$out/synth" "${params[@]}" "${boxes[@]}" > "$out/synth.log" 2>&1 ||
      { tail -20 "$out/synth.log"; exit 1; }
    grep -h "^cells\|^registers\|^worst slack" "$out/synth/results.txt" | sed "s/^/[$block]   /"
  fi
fi

if [ "$step" = all ]; then
  # Place and route, with the router and timer of laypnr in place of openroad
  echo "[$block] layout, log in $out/flow.log"
  rm -rf "$out/results" "$out/logs" "$out/reports" "$out/objects"
  start=$(date +%s)
  hooks=()
  if [ ${#parts[@]} -gt 0 ]; then
    hooks+=(POST_SYNTH_TCL="$root/tools/keep_modules.tcl")
  fi
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$out" -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" PTL_BLOCK="ptl_$block" PTL_REDUCED=$reduced \
    OPENROAD_EXE="$(command -v laypnr)" SYNTH_NETLIST_FILES="$out/synth/$top.v" \
    WORK_HOME="$out" NUM_CORES="$threads" "${hooks[@]}" > "$out/flow.log" 2>&1 ||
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
mkdir -p "$eq"
test -s "$netlist" || { echo "FAIL $block: no netlist at $netlist"; exit 1; }

# One proof in DIR, of the module NET_TOP of DIR/in/routed.v against REF_TOP
# of DIR/in/ref.v, with the boxes of DIR/in/ref.v.boxes
prove() {
  local label=$1 dir=$2 ref_top=$3 net_top=$4
  local clocks resets golden_x x_count rc

  # Clocks from the layout's own report, resets by name. Without a layout the
  # clocks are the scalar inputs that the SDC can clock (clk, core_clk,
  # port_clk, apb_clk, host_clk), and a block with a clock bus must go through
  # layout.
  if [ "$step" = synth ]; then
    grep -qE "^\s*input\s+\[[^]]*\]\s*(link|xgmii)_clk\b" "$dir/in/routed.v" &&
      { echo "FAIL $label: clock bus, prove it after layout"; return 1; }
    clocks=$(grep -oE "^\s*input\s+(clk|core_clk|port_clk|apb_clk|host_clk)\b" "$dir/in/routed.v" |
      awk '{print $NF}' | sort -u)
    test -n "$clocks" || { echo "FAIL $label: no clock input in the netlist"; return 1; }
  else
    clocks=$(sed -n '/^== clock ports/,/^== /{/^== /d;p}' "$reports/6_signoff.rpt")
    test -n "$clocks" || { echo "FAIL $label: no clock ports in the sign-off report"; return 1; }
    # A part takes only the clocks that it has as ports
    if [ "$net_top" != "$top" ]; then
      clocks=$(for clock in $clocks; do
        grep -qE "^\s*input\s+(\[[^]]*\]\s*)?$clock\s*;" "$dir/in/routed.v" && echo "$clock"
      done || true)
      test -n "$clocks" || { echo "FAIL $label: no clock of the block is a port of $net_top"; return 1; }
    fi
  fi
  resets=$(grep -oE "^\s*input\s+(\[[^]]*\]\s*)?[a-z_]*rst_n\b" "$dir/in/routed.v" | awk '{print $NF}' | sort -u)

  # An x of the reference (a read past the end of an array that is not 2^n
  # deep) must match the netlist, so the proof has to show that no such read
  # is ever reached. EQCHECK_X=dont_care lets the netlist take any value there
  # instead. That is a weaker check, run by hand only, and its result is never
  # counted as a pass of make pnr.
  golden_x=${EQCHECK_X:-free}
  x_count=$(grep -c "^x " "$dir/in/findings.txt" || true)
  if [ "$x_count" -gt 0 ]; then
    echo "[$label]   $x_count x sources in the reference, listed in $dir/in/findings.txt"
  fi
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/routed.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$ref_top'"
    echo "verilog_design2_top: '$net_top'"
    echo "liberty_files: [$(printf '%s\n' "${cell_libs[@]}" "${macro_libs[@]}" | quote)]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: [$(echo "$clocks" | quote)]"
    echo "reset: {$(echo "$resets" | sed 's/.*/&: 0/' | paste -sd, - | sed 's/,/, /g')}"
    echo "reset_cycles: 2"
    if [ -d "$dir/in/stages" ]; then
      echo "hints: ['in/stages']"
    fi
    echo "budget_wall_s: ${EQCHECK_WALL:-1800}"
    if [ "$(echo "$clocks" | wc -l)" -gt 1 ]; then
      echo "control_rule: off"
    fi
  } > "$dir/job.yaml"
  rc=0
  (cd "$dir" && eqcheck --config job.yaml > eqcheck.log 2>&1) || rc=$?
  grep "Verdict" "$dir/eqcheck.log" | sed "s|.*Verdict: |[$label]   |" | cut -c1-240 || true
  if [ $rc -ne 0 ]; then
    echo "FAIL $label: equivalence (exit $rc, log $dir/eqcheck.log)"
    return 1
  fi
  if [ "$golden_x" != free ]; then
    echo "FAIL $label: equivalence proved only with golden_x: $golden_x, a weaker check"
    return 1
  fi
  echo "PASS $label equivalence"
}

# Whole block
if [ ${#parts[@]} -eq 0 ]; then
  mkdir -p "$eq/in"
  cp "$netlist" "$eq/in/routed.v"
  cp -r "$out/synth/stages" "$eq/in/stages"
  reference "$eq" "$top" "${params[@]}" "${ref_boxes[@]}" || exit 1
  prove "$block" "$eq" "$top" "$top" || exit 1
  exit 0
fi

# Block in parts, each module proved with the stages of its own synthesis as
# hints
failed=0

# The top with every part as a black box
top_boxes=()
for part in "${parts[@]}"; do
  top_boxes+=(--blackbox "$part")
done
mkdir -p "$eq/$top/in"
module_text "$top" "$netlist" > "$eq/$top/in/routed.v"
test -s "$eq/$top/in/routed.v" || { echo "FAIL $block: no module $top in $netlist"; exit 1; }
reference "$eq/$top" "$top" "${params[@]}" "${top_boxes[@]}" --boxes-by-parameters || exit 1
if [ -d "$out/parts/$top/stages" ]; then
  cp -r "$out/parts/$top/stages" "$eq/$top/in/stages"
fi
pair_boxes "$eq/$top" || exit 1
prove "$block/$top" "$eq/$top" "$top" "$top" || failed=1

# Each part against its own RTL, at the parameter values that its place
# gives it, with the parts that it holds as black boxes. A part inside
# another part takes its values from the proof of that one, so it must be
# listed after it.
for part in "${parts[@]}"; do
  modules=$(grep -oE "^module ${part}(__[0-9a-f]+)?\b" "$netlist" | awk '{print $2}' | sort -u)
  test -n "$modules" || { echo "FAIL $block/$part: no module $part in $netlist"; failed=1; continue; }
  for module in $modules; do
    if [ -z "${values[$module]+set}" ]; then
      echo "FAIL $block/$module: no place of it was proved before, so its parameter values are unknown"
      failed=1
      continue
    fi
    part_params=()
    for value in ${values[$module]}; do
      part_params+=(-G "$value")
    done
    part_boxes=()
    for other in "${parts[@]}"; do
      [ "$other" = "$part" ] || part_boxes+=(--blackbox "$other")
    done
    if [ ${#part_params[@]} -gt 0 ]; then
      echo "[$block/$module]   reference at ${values[$module]}"
    fi
    mkdir -p "$eq/$module/in"
    module_text "$module" "$netlist" > "$eq/$module/in/routed.v"
    reference "$eq/$module" "$part" "${part_params[@]}" "${part_boxes[@]}" --boxes-by-parameters ||
      { failed=1; continue; }
    if [ -d "$out/parts/$module/stages" ]; then
      cp -r "$out/parts/$module/stages" "$eq/$module/in/stages"
    fi
    pair_boxes "$eq/$module" || { failed=1; continue; }
    prove "$block/$module" "$eq/$module" "$part" "$module" || failed=1
  done
done

if [ $failed -ne 0 ]; then
  echo "FAIL $block: equivalence in parts"
  exit 1
fi
echo "PASS $block equivalence in parts"
