#!/usr/bin/env python3
# =============================================================================
# tshark_check.py : compares captured frames with their inputs through tshark
# =============================================================================
"""Usage:
  tshark_check.py decode INPUT.pcap CAPTURED.pcap
  tshark_check.py filter INPUT.pcap CAPTURED.pcap "DISPLAY FILTER"

The timestamp of each captured frame is the index of its input frame.
decode: every captured frame decodes to the same header fields as its input
(whole frames also to the same protocol list and length).
filter: the display filter selects exactly the captured input frames.
Exits 0 on success, 1 on a mismatch, 2 when tshark cannot run.
"""

import subprocess
import sys

HEADER_FIELDS = ["eth.src", "eth.dst", "eth.type", "vlan.id", "ip.src", "ip.dst", "ip.proto", "ipv6.src",
                 "ipv6.dst", "tcp.srcport", "tcp.dstport", "udp.srcport", "udp.dstport"]
WHOLE_FIELDS = ["frame.len", "frame.protocols"]


def tshark(path, fields, display_filter=None):
    # Sequence analysis would call repeated segments retransmissions, and
    # reassembly would join fragments that the captures hold in another
    # order, so both are turned off for both files.
    command = ["tshark", "-n", "-o", "tcp.analyze_sequence_numbers:FALSE", "-o", "ip.defragment:FALSE", "-r", path, "-T", "fields", "-E",
               "separator=|", "-e", "frame.time_epoch",
               "-e", "frame.cap_len"]
    for field in fields:
        command += ["-e", field]
    if display_filter:
        command += ["-Y", display_filter]
    try:
        result = subprocess.run(command, capture_output=True, text=True, check=True)
    except (OSError, subprocess.CalledProcessError) as error:
        print("tshark failed: %s" % error)
        sys.exit(2)
    rows = {}
    for line in result.stdout.splitlines():
        values = line.split("|")
        rows.setdefault(int(float(values[0])), []).append(values[1:])
    return rows


def decode(input_path, captured_path):
    fields = HEADER_FIELDS + WHOLE_FIELDS
    inputs = tshark(input_path, fields)
    failures = 0
    for index, frames in sorted(tshark(captured_path, fields).items()):
        if index not in inputs:
            print("captured frame %d has no input frame" % index)
            failures += 1
            continue
        wanted = inputs[index][0]
        for frame in frames:
            whole = frame[0] == wanted[0]
            count = len(fields) + 1 if whole else len(HEADER_FIELDS) + 1
            if frame[1:count] != wanted[1:count]:
                print("frame %d decodes differently:\n  input    %s\n  captured %s" % (index, wanted, frame))
                failures += 1
    return failures


def select(input_path, captured_path, display_filter):
    chosen = set(tshark(input_path, [], display_filter))
    kept = set(tshark(captured_path, []))
    for index in sorted(chosen - kept):
        print("input frame %d matches the filter but was not captured" % index)
    for index in sorted(kept - chosen):
        print("input frame %d was captured but does not match the filter" % index)
    return len(chosen ^ kept)


def main(argv):
    if len(argv) == 4 and argv[1] == "decode":
        failures = decode(argv[2], argv[3])
    elif len(argv) == 5 and argv[1] == "filter":
        failures = select(argv[2], argv[3], argv[4])
    else:
        print(__doc__)
        return 2
    print("tshark %s: %s" % (argv[1], "match" if failures == 0 else "%d mismatches" % failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
