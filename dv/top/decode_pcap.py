#!/usr/bin/env python3
"""Capture field check"""

import argparse
import csv
import pathlib
import shutil
import struct
import subprocess
import sys

COLUMNS = ["frame", "vid", "pcp", "sequence", "ethertype", "ptp_type", "ptp_sequence"]

# Field names of the tshark dissectors, first choice first
RTAG_FIELDS = [("rtag.seqno", "rtag.protocol"), ("ieee8021cb.seq", "ieee8021cb.etype")]
BASE_FIELDS = ["frame.number", "eth.type", "vlan.id", "vlan.priority", "vlan.etype"]
PTP_FIELDS = ["ptp.v2.messagetype", "ptp.v2.sequenceid"]


def fail(message, status=2):
    print(f"decode_pcap: {message}", flush=True)
    sys.exit(status)


def known_fields(tshark):
    """Return the set of field names that this tshark knows."""
    result = subprocess.run([tshark, "-G", "fields"], capture_output=True, text=True, check=False)
    if result.returncode != 0:
        fail(f"tshark -G fields failed: {result.stderr.strip()}")
    return {line.split("\t")[2] for line in result.stdout.splitlines() if line.startswith("F\t")}


def number(text):
    text = text.strip()
    if text == "":
        return None
    return int(text, 0)


def raw_rtags(capture):
    """Read R-TAG sequence and EtherType from the raw bytes, for a tshark without the dissector."""
    data = capture.read_bytes()
    magic = struct.unpack("<I", data[:4])[0]
    order = "<" if magic in (0xA1B2C3D4, 0xA1B23C4D) else ">"
    offset = 24
    tags = []
    while offset + 16 <= len(data):
        captured = struct.unpack(order + "I", data[offset + 8:offset + 12])[0]
        frame = data[offset + 16:offset + 16 + captured]
        offset += 16 + captured
        position = 12
        if frame[position:position + 2] == b"\x81\x00":
            position += 4
        if frame[position:position + 2] == b"\xf1\xc1" and len(frame) >= position + 8:
            tags.append((struct.unpack(">H", frame[position + 4:position + 6])[0],
                         struct.unpack(">H", frame[position + 6:position + 8])[0]))
        else:
            tags.append((None, None))
    return tags


def decode(tshark, capture, fields):
    """Run tshark once and return one dict of decoded values per frame."""
    rtag = next((pair for pair in RTAG_FIELDS if set(pair) <= fields), None)
    names = BASE_FIELDS + PTP_FIELDS + (list(rtag) if rtag else [])
    missing = [name for name in BASE_FIELDS + PTP_FIELDS if name not in fields]
    if missing:
        fail(f"tshark lacks the fields {', '.join(missing)}")
    if rtag:
        print(f"decode_pcap: R-TAG read by the tshark dissector ({rtag[0]}, {rtag[1]})", flush=True)
    else:
        print("decode_pcap: this tshark has no R-TAG dissector; R-TAG read from the raw bytes", flush=True)

    command = [tshark, "-n", "-r", str(capture), "-T", "fields", "-E", "separator=,", "-E", "occurrence=f"]
    for name in names:
        command += ["-e", name]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        fail(f"tshark failed with status {result.returncode}: {result.stderr.strip()}")

    frames = []
    for line in result.stdout.splitlines():
        values = line.split(",")
        if len(values) != len(names):
            fail(f"cannot read tshark line '{line}'")
        row = dict(zip(names, (number(value) for value in values)))
        frames.append(row)

    raw = None if rtag else raw_rtags(capture)
    decoded = []
    for index, row in enumerate(frames):
        if rtag:
            sequence, inner = row[rtag[0]], row[rtag[1]]
        else:
            sequence, inner = raw[index] if index < len(raw) else (None, None)
        ethertype = inner
        if ethertype is None:
            ethertype = row["vlan.etype"] if row["vlan.etype"] is not None else row["eth.type"]
        decoded.append({
            "frame": row["frame.number"],
            "vid": row["vlan.id"],
            "pcp": row["vlan.priority"],
            "sequence": sequence,
            "ethertype": ethertype,
            "ptp_type": row["ptp.v2.messagetype"],
            "ptp_sequence": row["ptp.v2.sequenceid"],
        })
    return decoded


# Read the expected list, a CSV file with the columns of COLUMNS. An empty cell means that the
# field must be absent from the frame, and ethertype is the EtherType after the last tag.
def read_expected(path):
    with open(path, newline="") as handle:
        reader = csv.DictReader(handle)
        if reader.fieldnames != COLUMNS:
            fail(f"{path} has columns {reader.fieldnames}, expected {COLUMNS}")
        rows = []
        for line_number, row in enumerate(reader, 2):
            try:
                rows.append({name: number(row[name]) for name in COLUMNS})
            except (ValueError, TypeError):
                fail(f"{path}:{line_number}: cannot read {row}")
    return rows


# Exit 0 when every frame matches, 1 on a mismatch and 2 when the check cannot run
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("capture", type=pathlib.Path, help="pcap file written by the testbench")
    parser.add_argument("expected", type=pathlib.Path, help="expected list written by the testbench")
    args = parser.parse_args()

    for path in (args.capture, args.expected):
        if not path.is_file():
            fail(f"{path} does not exist")
    tshark = shutil.which("tshark")
    if tshark is None:
        fail("tshark is not installed")

    print(f"decode_pcap: decoding {args.capture}", flush=True)
    decoded = decode(tshark, args.capture, known_fields(tshark))
    expected = read_expected(args.expected)
    print(f"decode_pcap: {len(decoded)} frames decoded, {len(expected)} expected", flush=True)

    mismatches = 0
    if len(decoded) != len(expected):
        print(f"decode_pcap: MISMATCH frame count {len(decoded)}, expected {len(expected)}", flush=True)
        mismatches += 1
    for seen, want in zip(decoded, expected):
        if seen["frame"] != want["frame"]:
            print(f"decode_pcap: MISMATCH frame number {seen['frame']}, expected {want['frame']}", flush=True)
            mismatches += 1
            continue
        for name in COLUMNS[1:]:
            if seen[name] != want[name]:
                print(f"decode_pcap: MISMATCH frame {seen['frame']} {name} {seen[name]}, expected {want[name]}",
                      flush=True)
                mismatches += 1

    if mismatches:
        print(f"decode_pcap: {args.capture} FAILED with {mismatches} mismatches", flush=True)
        return 1
    print(f"decode_pcap: {args.capture} matches in all {len(decoded)} frames", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
