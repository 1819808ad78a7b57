#!/usr/bin/env python3
"""Decode the transmit pcaps of one top-level test run with tshark.

Every PFC frame the block sent must match the model's expectation that the
testbench wrote to pfc_expect.txt, and every IPv4 header checksum must be good.
"""

import glob
import os
import shutil
import struct
import subprocess
import sys

FIELDS = ["frame.number", "eth.type", "macc.opcode", "macc.cbfc.enbv", "ip.checksum.status"]
FIELDS += [f"macc.cbfc.pause_time.c{i}" for i in range(8)]


def count_records(path):
    """Count records by walking the pcap file itself."""
    with open(path, "rb") as handle:
        data = handle.read()
    if len(data) < 24 or struct.unpack("<I", data[:4])[0] != 0xA1B2C3D4:
        raise ValueError(f"{path}: not a little-endian classic pcap")
    offset, records = 24, 0
    while offset < len(data):
        if offset + 16 > len(data):
            raise ValueError(f"{path}: truncated record header")
        length = struct.unpack("<I", data[offset + 8 : offset + 12])[0]
        offset += 16 + length
        records += 1
    if offset != len(data):
        raise ValueError(f"{path}: truncated record")
    return records


def decode(path):
    """Return one dictionary of fields per frame."""
    command = ["tshark", "-r", path, "-o", "ip.check_checksum:TRUE", "-T", "fields", "-E", "separator=;"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed on {path}: {result.stderr.strip()}")
    rows = []
    for line in result.stdout.splitlines():
        values = line.split(";")
        if len(values) != len(FIELDS):
            raise ValueError(f"{path}: unparsed tshark line {line!r}")
        rows.append(dict(zip(FIELDS, values)))
    return rows


def load_expectations(path):
    """Map (port, record) to the class-enable vector and times, -1 for either."""
    expected = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 11:
                raise ValueError(f"{path}: unparsed line {line!r}")
            port, record, enables = (int(value) for value in fields[:3])
            expected[(port, record)] = (enables, [int(value) for value in fields[3:]])
    return expected


def number(text):
    return int(text, 0) if text else None


def check_port(path, port, expected):
    """Check one port's pcap and return the number of problems."""
    problems = 0
    records = count_records(path)
    rows = decode(path)
    if len(rows) != records:
        print(f"check_pcap: {path}: tshark decoded {len(rows)} of {records} records")
        return 1
    pfc_frames = 0
    for row in rows:
        record = int(row["frame.number"])
        if number(row["eth.type"]) == 0x8808:
            pfc_frames += 1
            want = expected.get((port, record))
            if want is None:
                print(f"check_pcap: port {port} record {record}: PFC frame the testbench did not see")
                problems += 1
                continue
            if number(row["macc.opcode"]) != 0x0101:
                print(f"check_pcap: port {port} record {record}: opcode {row['macc.opcode']}")
                problems += 1
            if number(row["macc.cbfc.enbv"]) != want[0]:
                print(f"check_pcap: port {port} record {record}: class-enable {row['macc.cbfc.enbv']}, model {want[0]:#x}")
                problems += 1
            for prio, time in enumerate(want[1]):
                seen = number(row[f"macc.cbfc.pause_time.c{prio}"])
                if time >= 0 and seen != time:
                    print(f"check_pcap: port {port} record {record}: priority {prio} time {seen}, model {time}")
                    problems += 1
        elif row["ip.checksum.status"] not in ("", "1", "2"):
            print(f"check_pcap: port {port} record {record}: IPv4 checksum status {row['ip.checksum.status']}")
            problems += 1
    listed = sum(1 for key in expected if key[0] == port)
    if listed != pfc_frames:
        print(f"check_pcap: port {port}: {pfc_frames} PFC frames in the pcap, {listed} in the expectation")
        problems += 1
    print(f"check_pcap: port {port}: {records} frames, {pfc_frames} PFC frames, {problems} problems")
    return problems


def main():
    if len(sys.argv) != 2:
        print("usage: check_pcap.py RUN_DIR")
        return 2
    run_dir = sys.argv[1]
    if shutil.which("tshark") is None:
        print("check_pcap: tshark is not installed")
        return 1
    pcaps = sorted(glob.glob(os.path.join(run_dir, "tx*.pcap")))
    expect_path = os.path.join(run_dir, "pfc_expect.txt")
    if not pcaps or not os.path.exists(expect_path):
        print(f"check_pcap: no pcap or no pfc_expect.txt in {run_dir}")
        return 1
    expected = load_expectations(expect_path)
    problems = 0
    for path in pcaps:
        port = int(os.path.basename(path)[2:-5])
        problems += check_port(path, port, expected)
    print(f"check_pcap: {len(pcaps)} pcaps, {problems} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
