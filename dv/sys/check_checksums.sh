#!/bin/sh
# Transmitted checksums decoded by tshark
passed=0
failed=0
if ! command -v tshark > /dev/null; then
  echo "  FAIL tshark not found, so no checksum can be checked"
  echo "0 passed, 1 failed"
  exit 1
fi
for pcap in "$@"; do
  if [ ! -f "$pcap" ]; then
    echo "  FAIL $pcap: missing"
    failed=$((failed + 1))
    continue
  fi
  frames=$(tshark -r "$pcap" 2>/dev/null | wc -l)
  bad=$(tshark -r "$pcap" -o ip.check_checksum:TRUE -o tcp.check_checksum:TRUE \
    -o udp.check_checksum:TRUE \
    -Y 'ip.checksum.status == "Bad" || tcp.checksum.status == "Bad" || udp.checksum.status == "Bad"' \
    2>/dev/null | wc -l)
  if [ "$bad" -eq 0 ]; then
    echo "  $pcap: $frames frames, checksums good"
    passed=$((passed + 1))
  else
    echo "  FAIL $pcap: $bad of $frames frames with a bad checksum"
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
