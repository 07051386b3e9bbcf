#!/usr/bin/env bash
# Model-check the link retry and credit protocol. Usage: run_models.sh BUILD_DIR
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
mkdir -p "$out"
cd "$out"
command -v rumur >/dev/null || { echo "rumur missing (Debian package rumur)"; exit 1; }

check() {
  local name=$1 model=$2
  shift 2
  rumur "$@" "$model" --output "$name.c"
  gcc -O2 -mcx16 -o "$name" "$name.c" -lpthread
  ./"$name" | tee "$name.log"
  grep -q "No error found" "$name.log" || { echo "model $name failed"; exit 1; }
}

# One fault of any kind keeps each run within five minutes
sed 's/^  FAULTS: 2;/  FAULTS: 1;/' "$here/ptl_link_msg.m" > link_msg_main.m
grep -q "FAULTS: 1;" link_msg_main.m || { echo "one-fault variant not made"; exit 1; }
check link_msg link_msg_main.m

# Drain property at two packets
sed 's/^  PKTS: 3;/  PKTS: 2;/; s/^  CHECK_DRAIN: 0;/  CHECK_DRAIN: 1;/; s/^  FAULTS: 2;/  FAULTS: 1;/' "$here/ptl_link_msg.m" > link_msg_drain.m
grep -q "CHECK_DRAIN: 1;" link_msg_drain.m || { echo "drain variant not made"; exit 1; }
check link_msg_drain link_msg_drain.m

# Reset of the hub's link domain at two packets, without the drain property
sed 's/^  PKTS: 3;/  PKTS: 2;/; s/^  HUB_RESET: 0;/  HUB_RESET: 1;/; s/^  FAULTS: 2;/  FAULTS: 1;/' "$here/ptl_link_msg.m" > link_msg_reset.m
grep -q "HUB_RESET: 1;" link_msg_reset.m || { echo "reset variant not made"; exit 1; }
check link_msg_reset link_msg_reset.m

check credit_pipe "$here/ptl_credit_pipe.m" --deadlock-detection off
check replay_pipe "$here/ptl_replay_pipe.m" --deadlock-detection off
echo "all models passed"
