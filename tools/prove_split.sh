#!/usr/bin/env bash
# Equivalence of one block in parts, each through the synth step of
# layout_block.sh: every sub-unit synthesized and proved alone, then the
# block with those sub-units as black boxes in gatesyn and in the reference.
# A sub-unit that holds another listed sub-unit is proved with that one as a
# black box too, so nested parts are each proved once. The block passes only
# if every part passes.
#   tools/prove_split.sh TOP OUT_DIR SUB_UNIT [SUB_UNIT ..]
set -uo pipefail

top=$1
out=$(mkdir -p "$2" && cd "$2" && pwd)
shift 2
units=("$@")
test ${#units[@]} -gt 0 || { echo "FAIL $top: no sub-unit named"; exit 1; }
script=$(cd "$(dirname "$0")" && pwd)/layout_block.sh

failed=0
for unit in "${units[@]}"; do
  others=()
  for other in "${units[@]}"; do
    [ "$other" = "$unit" ] || others+=("$other")
  done
  PNR_TOP=$unit PNR_BLACKBOX="${others[*]}" "$script" synth "${unit#ptl_}" "$out/${unit#ptl_}" ||
    failed=1
done
PNR_TOP=$top PNR_BLACKBOX="${units[*]}" "$script" synth "${top#ptl_}" "$out/${top#ptl_}" ||
  failed=1

if [ $failed -ne 0 ]; then
  echo "FAIL $top: split equivalence"
  exit 1
fi
echo "PASS $top split equivalence"
