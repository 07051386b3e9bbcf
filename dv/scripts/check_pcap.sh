#!/usr/bin/env bash
# Decode an uplink capture with tshark and fail on any malformed frame
set -euo pipefail

capture=${1:?usage: check_pcap.sh CAPTURE [MIN_FRAMES]}
min_frames=${2:-1}

command -v tshark >/dev/null || { echo "check_pcap: tshark is not installed"; exit 1; }
[ -s "$capture" ] || { echo "check_pcap: $capture is missing or empty"; exit 1; }

frames=$(tshark -n -r "$capture" -T fields -e frame.number | wc -l)
bad=$(tshark -n -r "$capture" -Y '_ws.malformed || _ws.expert.severity == error' -T fields -e frame.number | wc -l)

echo "check_pcap: $capture has $frames frames, $bad malformed"
[ "$frames" -ge "$min_frames" ] || { echo "check_pcap: fewer than $min_frames frames"; exit 1; }
[ "$bad" -eq 0 ] || exit 1
