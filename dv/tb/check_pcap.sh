#!/usr/bin/env bash
# Checks the IPv4 and UDP checksums of every IPv4 frame in a TX capture with tshark.
# usage: check_pcap.sh CAPTURE [MIN_IPV4_FRAMES]
set -u
capture=${1:?capture file}
min_frames=${2:-1}

if ! command -v tshark >/dev/null 2>&1; then
  echo "check_pcap: tshark not found" >&2
  exit 1
fi
if [ ! -s "$capture" ]; then
  echo "check_pcap: $capture is missing or empty" >&2
  exit 1
fi

# status 1 is good, and a UDP checksum of zero means none (unverified or not present)
errors=$(mktemp)
fields=$(tshark -r "$capture" -o ip.check_checksum:TRUE -o udp.check_checksum:TRUE -T fields \
  -e frame.number -e ip.checksum.status -e udp.checksum -e udp.checksum.status 2>"$errors")
status=$?
if [ $status -ne 0 ]; then
  echo "check_pcap: tshark failed on $capture" >&2
  cat "$errors" >&2
  rm -f "$errors"
  exit 1
fi
rm -f "$errors"

awk -v min="$min_frames" -F '\t' '
  /^[0-9]+(\t|$)/ {
    frames++
    if ($2 == "") next
    ip++
    if ($2 != "1") { print "check_pcap: frame " $1 " has a bad IPv4 header checksum"; bad++ }
    if ($4 == "1") next
    if (($4 == "2" || $4 == "3") && $3 == "0x0000") next
    print "check_pcap: frame " $1 " has UDP checksum " $3 " with status " $4; bad++
    next
  }
  { print "check_pcap: unparsed line: " $0; bad++ }
  END {
    printf "check_pcap: %d frames, %d IPv4, %d bad\n", frames, ip, bad
    if (frames == 0 || ip < min || bad > 0) exit 1
  }' <<<"$fields"
