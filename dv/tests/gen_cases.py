#!/usr/bin/env python3
"""Build the ingress cases in dv/tests/cases/: one pcap and one expectation file per case.

Run it from anywhere; it rewrites every case. With --check it writes into a
temporary folder and fails if any committed file differs.
"""

import argparse
import filecmp
import pathlib
import random
import struct
import sys
import tempfile

from scapy.all import ARP, IP, UDP, Dot1Q, Ether, Raw, wrpcap

CASES = pathlib.Path(__file__).resolve().parent / "cases"
GENERATOR = "dv/tests/gen_cases.py"

# Container format (Khondalite-GW interface specification, Container format)
TPID = 0x8100
RTAG_TYPE = 0xF1C1
CONTAINER_TYPE = 0x88B5
PTP_TYPE = 0x88F7
VERSION = 1
HEADER_BYTES = 40
MAX_RECORDS = 123
MAX_RECORD_BYTES = 1476
MIN_FRAME = 60
FD_LENGTHS = [0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 16, 20, 24, 32, 48, 64]

# Drop reasons of the unpacker and of a MAC error (Drop reasons and counters)
MAC_ERROR = 8
BAD_VERSION = 14
BAD_LENGTH = 15
BAD_COUNT = 16
BAD_DLC = 17
TRUNCATED = 18

SOURCE = "02:4b:47:00:00:fe"
STREAM_BASE_MAC = "02:4b:47:00:10:"


def data_length(fdf, dlc):
    return FD_LENGTHS[dlc] if fdf else min(dlc, 8)


class Record:
    def __init__(self, channel, can_id, ide, fdf, brs, esi, dlc, data, timestamp):
        self.channel, self.can_id, self.ide = channel, can_id, ide
        self.fdf, self.brs, self.esi, self.dlc = fdf, brs, esi, dlc
        self.data, self.timestamp = bytes(data), timestamp

    @property
    def length(self):
        return 12 + (len(self.data) + 3) // 4 * 4

    def encode(self):
        length = self.length
        flags = (self.channel << 5) | (self.ide << 4) | (self.fdf << 3) | (self.brs << 2) | (self.esi << 1)
        body = bytes([length, flags, self.dlc << 4, 0]) + struct.pack(">II", self.can_id, self.timestamp)
        return body + self.data + bytes(self.length - 12 - len(self.data))

    def line(self, number):
        data = self.data.hex() if self.data else "-"
        return (f"record {number} {self.channel} {self.ide} {self.fdf} {self.brs} {self.esi} {self.dlc} "
                f"{self.can_id:x} {self.timestamp:08x} {data}")


def random_record(rng, channel=None, fdf=None, dlc=None, ide=None):
    channel = rng.randrange(6) if channel is None else channel
    fdf = rng.randrange(2) if fdf is None else fdf
    dlc = rng.randrange(16) if dlc is None else dlc
    ide = rng.randrange(2) if ide is None else ide
    can_id = rng.randrange(1 << 29) if ide else rng.randrange(1 << 11)
    brs = rng.randrange(2) if fdf else 0
    esi = rng.randrange(2) if fdf else 0
    data = bytes(rng.randrange(256) for _ in range(data_length(fdf, dlc)))
    return Record(channel, can_id, ide, fdf, brs, esi, dlc, data, rng.randrange(1 << 32))


class Container:
    """One container frame; the fields below may be bent to make it malformed."""

    def __init__(self, handle, sequence, records, container_time, vid=None, pcp=6):
        self.handle, self.sequence, self.records = handle, sequence, records
        self.container_time = container_time
        self.vid = 100 + handle if vid is None else vid
        self.pcp = pcp
        self.destination = f"{STREAM_BASE_MAC}{handle:02x}"
        self.version = VERSION
        self.count = None
        self.record_bytes = None
        self.cut_bytes = 0

    def body(self):
        records = b"".join(record.encode() for record in self.records)
        if self.cut_bytes:
            records = records[:-self.cut_bytes]
        count = len(self.records) if self.count is None else self.count
        record_bytes = len(records) if self.record_bytes is None else self.record_bytes
        header = struct.pack(">BBBBHHQ", self.version, 0, self.handle, count, record_bytes, 0, self.container_time)
        return header + records, count, record_bytes

    def packet(self):
        body, _, _ = self.body()
        # The R-TAG follows the VLAN tag: reserved, sequence number, EtherType
        rtag_tail = struct.pack(">HHH", 0, self.sequence, CONTAINER_TYPE)
        frame = (Ether(dst=self.destination, src=SOURCE, type=TPID)
                 / Dot1Q(prio=self.pcp, vlan=self.vid, type=RTAG_TYPE)
                 / Raw(rtag_tail + body))
        raw = bytes(frame)
        if len(raw) < MIN_FRAME:
            raw += bytes(MIN_FRAME - len(raw))
        return Ether(raw)

    def lines(self, number, with_records):
        _, count, record_bytes = self.body()
        lines = [f"container {number} {self.destination.replace(':', '')} {self.vid} {self.pcp} {self.sequence} "
                 f"{self.handle} {count} {record_bytes} {self.container_time:016x}"]
        if with_records:
            lines += [record.line(number) for record in self.records]
        return lines


class Case:
    def __init__(self, name, description):
        self.name, self.description = name, description
        self.frames = []

    def add(self, packet, kind, verdict, reason=0, interface="express", bad=0, container=None):
        self.frames.append((packet, kind, verdict, reason, interface, bad, container))

    def add_container(self, container, verdict="accept", reason=0, interface="express", bad=0):
        self.add(container.packet(), "container", verdict, reason, interface, bad, container)

    def write(self, folder):
        packets = []
        lines = [f"# Generated by {GENERATOR}; do not edit, run the generator instead.",
                 f"case {self.description}"]
        for number, (packet, kind, verdict, reason, interface, bad, container) in enumerate(self.frames, 1):
            raw = bytes(packet)
            if len(raw) < MIN_FRAME:
                packet = Ether(raw + bytes(MIN_FRAME - len(raw)))
            packet.time = number * 20e-6
            packets.append(packet)
            lines.append(f"frame {number} {kind} {verdict} {reason} {interface} {bad}")
            if container is not None:
                lines += container.lines(number, verdict == "accept")
        wrpcap(str(folder / f"{self.name}.pcap"), packets)
        (folder / f"{self.name}.exp").write_text("\n".join(lines) + "\n")
        print(f"gen_cases: {self.name}: {len(self.frames)} frames", flush=True)


class Sequencer:
    """Gives every container of every case its own sequence number per stream."""

    def __init__(self):
        self.next = {}

    def __call__(self, handle):
        value = self.next.get(handle, 0)
        self.next[handle] = (value + 1) % 65536
        return value


def build_cases():
    rng = random.Random(0x4B47)
    sequence = Sequencer()
    time = iter(range(1_000_000, 1 << 40, 125_000))
    cases = []

    case = Case("valid_single", "one container with one classic record")
    record = Record(0, 0x123, 0, 0, 0, 0, 8, bytes(range(1, 9)), 0x00010000)
    case.add_container(Container(1, sequence(1), [record], next(time)))
    cases.append(case)

    case = Case("valid_all_dlc", "every DLC of classic and FD frames, 11- and 29-bit IDs, on every channel")
    for fdf in (0, 1):
        for ide in (0, 1):
            records = [random_record(rng, channel=dlc % 6, fdf=fdf, dlc=dlc, ide=ide) for dlc in range(16)]
            case.add_container(Container(2, sequence(2), records, next(time)))
    cases.append(case)

    case = Case("valid_limits", "an empty container, 123 records of DLC 0, and 19 records of 64 bytes")
    case.add_container(Container(3, sequence(3), [], next(time)))
    records = [random_record(rng, fdf=0, dlc=0) for _ in range(MAX_RECORDS)]
    case.add_container(Container(3, sequence(3), records, next(time)))
    records = [random_record(rng, fdf=1, dlc=15) for _ in range(19)]
    case.add_container(Container(3, sequence(3), records, next(time)))
    cases.append(case)

    case = Case("valid_preemptable", "containers on the preemptable interface, some 1,500 bytes long")
    for count in (1, 19, 5):
        records = [random_record(rng, fdf=1, dlc=15) for _ in range(count)]
        case.add_container(Container(4, sequence(4), records, next(time)), interface="preempt")
    cases.append(case)

    case = Case("bad_version", "version 0 and version 2; each container is discarded whole")
    for version in (0, 2):
        container = Container(5, sequence(5), [random_record(rng) for _ in range(3)], next(time))
        container.version = version
        case.add_container(container, "drop", BAD_VERSION)
    case.add_container(Container(5, sequence(5), [random_record(rng)], next(time)))
    cases.append(case)

    case = Case("bad_length", "record bytes past the end of the frame, and over 1,476")
    container = Container(6, sequence(6), [random_record(rng) for _ in range(3)], next(time))
    container.record_bytes = len(b"".join(r.encode() for r in container.records)) + 64
    case.add_container(container, "drop", BAD_LENGTH)
    container = Container(6, sequence(6), [random_record(rng, fdf=1, dlc=15) for _ in range(19)], next(time))
    container.record_bytes = MAX_RECORD_BYTES + 4
    case.add_container(container, "drop", BAD_LENGTH)
    case.add_container(Container(6, sequence(6), [random_record(rng)], next(time)))
    cases.append(case)

    case = Case("bad_count", "record count one above and one below the records in the record bytes")
    for delta in (1, -1):
        container = Container(7, sequence(7), [random_record(rng) for _ in range(4)], next(time))
        container.count = 4 + delta
        case.add_container(container, "drop", BAD_COUNT)
    case.add_container(Container(7, sequence(7), [random_record(rng)], next(time)))
    cases.append(case)

    case = Case("bad_dlc", "a record length that disagrees with its DLC, in the middle and at the end")
    for position in (1, 3):
        records = [random_record(rng, fdf=1, dlc=12) for _ in range(4)]
        records[position].dlc = 11
        container = Container(8, sequence(8), records, next(time))
        case.add_container(container, "drop", BAD_DLC)
    records = [random_record(rng, fdf=0, dlc=4) for _ in range(3)]
    records[0].dlc = 9
    case.add_container(Container(8, sequence(8), records, next(time)), "drop", BAD_DLC)
    case.add_container(Container(8, sequence(8), [random_record(rng)], next(time)))
    cases.append(case)

    case = Case("truncated", "the last record runs past the record bytes; no record of it may reach a channel")
    for cut in (4, 20, 40):
        records = [random_record(rng, fdf=1, dlc=14) for _ in range(5)]
        container = Container(9, sequence(9), records, next(time))
        container.cut_bytes = cut
        case.add_container(container, "drop", TRUNCATED)
    case.add_container(Container(9, sequence(9), [random_record(rng)], next(time)))
    cases.append(case)

    case = Case("mac_error", "a good container marked bad by the MAC on its last beat")
    case.add_container(Container(10, sequence(10), [random_record(rng) for _ in range(3)], next(time)),
                       "drop", MAC_ERROR, bad=1)
    case.add_container(Container(10, sequence(10), [random_record(rng)], next(time)))
    cases.append(case)

    case = Case("ptp", "PTP event and general messages, untagged and tagged")
    for message_type, destination, tagged in ((0x0, "01:1b:19:00:00:00", 0), (0x8, "01:1b:19:00:00:00", 0),
                                              (0x2, "01:80:c2:00:00:0e", 0), (0x3, "01:80:c2:00:00:0e", 0),
                                              (0x0, "01:1b:19:00:00:00", 1)):
        # Peer delay messages carry 20 bytes after the header, Sync and Follow_Up 10
        body_bytes = 20 if message_type in (0x2, 0x3) else 10
        header = struct.pack(">BBHBBHQIQHHBb", message_type, 2, 34 + body_bytes, 0, 0, 0x0200, 0, 0,
                             0x024B47FFFE000001, 1, 200 + message_type, 0, -3)
        body = header + bytes(body_bytes)
        if tagged:
            packet = Ether(dst=destination, src=SOURCE, type=TPID) / Dot1Q(prio=7, vlan=5, type=PTP_TYPE) / Raw(body)
        else:
            packet = Ether(dst=destination, src=SOURCE, type=PTP_TYPE) / Raw(body)
        case.add(packet, "ptp", "other")
    cases.append(case)

    case = Case("non_container", "IPv4, ARP, a tagged IPv4 frame, and an R-TAG over another EtherType")
    case.add(Ether(dst="02:4b:47:00:00:01", src=SOURCE) / IP(src="10.0.0.1", dst="10.0.0.2")
             / UDP(sport=4000, dport=4001) / Raw(bytes(range(32))), "other", "other")
    case.add(Ether(dst="ff:ff:ff:ff:ff:ff", src=SOURCE) / ARP(psrc="10.0.0.1", pdst="10.0.0.2"), "other", "other")
    case.add(Ether(dst=f"{STREAM_BASE_MAC}01", src=SOURCE, type=TPID) / Dot1Q(prio=3, vlan=101)
             / IP(src="10.0.0.1", dst="10.0.0.3") / UDP(sport=1, dport=2), "other", "other")
    case.add(Ether(dst=f"{STREAM_BASE_MAC}01", src=SOURCE, type=TPID) / Dot1Q(prio=6, vlan=101, type=RTAG_TYPE)
             / Raw(struct.pack(">HHH", 0, 77, 0x0800) + bytes(40)), "other", "other")
    cases.append(case)

    return cases


def write_all(folder):
    folder.mkdir(parents=True, exist_ok=True)
    cases = build_cases()
    for case in cases:
        case.write(folder)
    (folder / "index.txt").write_text(f"# Generated by {GENERATOR}; one case name a line.\n"
                                      + "".join(f"{case.name}\n" for case in cases))
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="compare with the committed cases instead of writing")
    args = parser.parse_args()

    if not args.check:
        cases = write_all(CASES)
        print(f"gen_cases: wrote {len(cases)} cases to {CASES}", flush=True)
        return 0

    with tempfile.TemporaryDirectory() as scratch:
        fresh = pathlib.Path(scratch)
        write_all(fresh)
        differ = []
        for path in sorted(fresh.iterdir()):
            committed = CASES / path.name
            if not committed.is_file() or not filecmp.cmp(path, committed, shallow=False):
                differ.append(path.name)
        if differ:
            print(f"gen_cases: out of date: {', '.join(differ)}", flush=True)
            return 1
    print("gen_cases: committed cases are up to date", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
