#!/usr/bin/env bash
# Model-check the link retry, credit and put-back protocols. Usage: run_models.sh BUILD_DIR
# MODEL_THREADS sets the checker threads (rumur's default, one per core, when unset).
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
threads=${MODEL_THREADS:-0}
mkdir -p "$out"
cd "$out"
command -v rumur >/dev/null || { echo "rumur missing (Debian package rumur)"; exit 1; }

check() {
  local name=$1 model=$2
  shift 2
  local start=$SECONDS
  rumur --threads "$threads" "$@" "$model" --output "$name.c"
  gcc -O2 -mcx16 -o "$name" "$name.c" -lpthread
  ./"$name" | tee "$name.log"
  grep -q "No error found" "$name.log" || { echo "model $name failed"; exit 1; }
  echo "model $name passed in $((SECONDS - start)) s"
}

variant() {
  local name=$1 edits=$2 marker=$3
  sed "$edits" "$here/ptl_link_msg.m" > "$name.m"
  grep -q "$marker" "$name.m" || { echo "$name variant not made"; exit 1; }
}

# One fault of any kind keeps each run within five minutes
variant link_msg_main 's/^  FAULTS: 2;/  FAULTS: 1;/' "FAULTS: 1;"
check link_msg link_msg_main.m

# Drain property at two packets
variant link_msg_drain 's/^  PKTS: 3;/  PKTS: 2;/; s/^  CHECK_DRAIN: 0;/  CHECK_DRAIN: 1;/; s/^  FAULTS: 2;/  FAULTS: 1;/' "CHECK_DRAIN: 1;"
check link_msg_drain link_msg_drain.m

# Reset of the hub's link domain at two packets, without the drain property
variant link_msg_reset 's/^  PKTS: 3;/  PKTS: 2;/; s/^  HUB_RESET: 0;/  HUB_RESET: 1;/; s/^  FAULTS: 2;/  FAULTS: 1;/' "HUB_RESET: 1;"
check link_msg_reset link_msg_reset.m

# Two faults of any kind at two packets, without the drain property
variant link_msg_two 's/^  PKTS: 3;/  PKTS: 2;/' "PKTS: 2;"
check link_msg_two link_msg_two.m

check putback "$here/ptl_putback.m"
check credit_pipe "$here/ptl_credit_pipe.m" --deadlock-detection off
check replay_pipe "$here/ptl_replay_pipe.m" --deadlock-detection off
echo "all models passed"
