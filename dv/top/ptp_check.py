#!/usr/bin/env python3
"""Decode the Sync correctionField of every frame in a pcap with tshark and
compare it with the testbench's expectations (index, frame id, value in 2^-16 ns)."""
import shutil
import subprocess
import sys


def main():
    if len(sys.argv) != 3:
        print("usage: ptp_check.py FRAMES.pcap FRAMES.expect")
        return 2
    pcap, expect_path = sys.argv[1:]
    if shutil.which("tshark") is None:
        print("ERROR: tshark expected on PATH seen missing")
        return 1

    expected = []
    with open(expect_path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 3:
                print(f"ERROR: {expect_path}:{number} expected 3 fields seen {line.strip()!r}")
                return 1
            expected.append((int(fields[0]), int(fields[1]), int(fields[2])))
    if not expected:
        print(f"ERROR: Sync frames in {expect_path} expected some seen none")
        return 1

    # Force the PTP dissector on EtherType 0x88F7 frames, tagged or not
    command = ["tshark", "-n", "-r", pcap, "-T", "fields", "-E", "separator=,",
               "-e", "frame.number", "-e", "ptp.v2.messagetype",
               "-e", "ptp.v2.correction.ns", "-e", "ptp.v2.correction.subns"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        print(f"ERROR: tshark exit status expected 0 seen {result.returncode}: {result.stderr.strip()}")
        return 1
    decoded = {}
    for line in result.stdout.splitlines():
        fields = line.split(",")
        if len(fields) != 4 or not fields[0]:
            print(f"ERROR: tshark line expected 4 fields seen {line!r}")
            return 1
        number, message_type, ns, subns = fields
        if not ns or not message_type:
            decoded[int(number)] = None
            continue
        # tshark splits the field into whole ns (floor) and a fraction in [0, 1)
        value = int(ns) * 65536 + round(float(subns or "0") * 65536)
        decoded[int(number)] = (int(message_type, 0), value)

    errors = 0
    for index, uid, value in expected:
        seen = decoded.get(index)
        if seen is None:
            print(f"ERROR: pcap frame {index} (uid {uid}) expected a PTP Sync seen no PTP decode")
            errors += 1
        elif seen[0] != 0:
            print(f"ERROR: pcap frame {index} (uid {uid}) message type expected 0 seen {seen[0]}")
            errors += 1
        elif seen[1] != value:
            print(f"ERROR: pcap frame {index} (uid {uid}) correctionField expected {value} seen {seen[1]}")
            errors += 1
    if len(decoded) != len(expected):
        print(f"ERROR: pcap frames expected {len(expected)} seen {len(decoded)}")
        errors += 1
    print(f"tshark checked {len(expected)} Sync correctionField values, {errors} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
