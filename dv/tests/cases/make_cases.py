#!/usr/bin/env python3
# =============================================================================
# make_cases.py : builds the top-level test traffic as pcap files
# =============================================================================
"""Writes every pcap of this folder. Run from anywhere; outputs land beside it.

Each frame's pcap timestamp is its index in the file, which the testbench
copies into the captured pcap so that tshark output can be joined on it.
"""

import os
import random
import sys

from scapy.all import (ARP, Dot1Q, Ether, ICMP, IP, IPv6, Padding, Raw, TCP, UDP, wrpcap)

HERE = os.path.dirname(os.path.abspath(__file__))
PATTERN = b"abcdefgh"


def stamp(frames):
    """Pads to the 60-byte minimum as a MAC does, and numbers the frames."""
    padded = []
    for index, frame in enumerate(frames):
        if len(frame) < 60:
            frame = frame / Padding(b"\x00" * (60 - len(frame)))
        frame.time = index
        padded.append(frame)
    return padded


def write(name, frames):
    wrpcap(os.path.join(HERE, name), stamp(frames))


def mac(index):
    return "02:00:00:00:%02x:%02x" % ((index >> 8) & 0xFF, index & 0xFF)


def text(rng, count, avoid=b"a"):
    """Lower-case filler that never contains the pattern's first letter."""
    letters = bytes(c for c in b"bcdefghijklmnopqrstuvwxyz" if c not in avoid)
    return bytes(rng.choice(letters) for _ in range(count))


def tcp(src, dst, sport, dport, payload=b"", index=0, **ip_fields):
    return (Ether(src=mac(index), dst=mac(index + 1)) / IP(src=src, dst=dst, **ip_fields) /
            TCP(sport=sport, dport=dport, flags="PA", seq=1000 + index) / Raw(payload))


def udp(src, dst, sport, dport, payload=b"", index=0):
    return Ether(src=mac(index), dst=mac(index + 1)) / IP(src=src, dst=dst) / UDP(sport=sport, dport=dport) / Raw(payload)


# -----------------------------------------------------------------------------
# smoke: a few ordinary frames of every kind
# -----------------------------------------------------------------------------

def smoke():
    rng = random.Random(1)
    frames = [
        tcp("10.0.0.1", "10.0.0.2", 1234, 80, text(rng, 20)),
        udp("10.0.0.3", "10.0.0.4", 5353, 53, text(rng, 100)),
        Ether(src=mac(3), dst=mac(4)) / Dot1Q(vlan=7) / IP(src="10.0.1.1", dst="10.0.1.2") /
        TCP(sport=40000, dport=443) / Raw(text(rng, 300)),
        Ether(src=mac(5), dst=mac(6)) / IPv6(src="2001:db8::1", dst="2001:db8::2") / UDP(sport=9, dport=9) /
        Raw(text(rng, 64)),
        Ether(src=mac(7), dst="ff:ff:ff:ff:ff:ff") / ARP(psrc="10.0.0.9", pdst="10.0.0.1"),
        tcp("192.168.1.1", "192.168.1.2", 22, 50000, text(rng, 1400), index=9),
    ]
    write("smoke.pcap", frames)


# -----------------------------------------------------------------------------
# cellcount: watched address pairs among other traffic
# -----------------------------------------------------------------------------

WATCHED = [("10.1.0.1", "10.2.0.1"), ("10.1.0.2", "10.2.0.2"), ("10.1.0.3", "10.2.0.3")]
CELLCOUNT_FILTER = " || ".join("(ip.src==%s && ip.dst==%s)" % pair for pair in WATCHED)


def cellcount():
    rng = random.Random(2)
    frames = []
    for index in range(48):
        choice = rng.randrange(6)
        if choice < 3:
            src, dst = WATCHED[choice]
        elif choice == 3:
            src, dst = WATCHED[rng.randrange(3)][::-1]
        else:
            src, dst = "10.3.%d.%d" % (rng.randrange(4), rng.randrange(1, 9)), "10.4.0.%d" % rng.randrange(1, 9)
        size = rng.choice([0, 10, 200, 1000])
        if rng.randrange(3) == 0:
            frames.append(udp(src, dst, 7000 + choice, 53, text(rng, size), index))
        else:
            frames.append(tcp(src, dst, 30000 + choice, 80, text(rng, size), index))
        if rng.randrange(8) == 0:
            frames.append(Ether(src=mac(index), dst="ff:ff:ff:ff:ff:ff") / ARP(psrc=src, pdst=dst))
    write("cellcount.pcap", frames)


# -----------------------------------------------------------------------------
# pattern1: the string at every alignment, near the ends, or absent
# -----------------------------------------------------------------------------

def pattern1():
    rng = random.Random(3)
    frames = []
    for index in range(40):
        size = rng.choice([8, 20, 64, 300, 1400])
        body = bytearray(text(rng, size))
        kind = index % 4
        if kind != 3 and size >= 8:
            at = {0: 0, 1: size - 8, 2: rng.randrange(size - 7)}[kind]
            body[at:at + 8] = PATTERN
        if index % 5 == 4 and size > 12:
            body[size - 4:] = b"abcd"
        if index % 2:
            frames.append(tcp("10.5.0.%d" % index, "10.6.0.1", 1000 + index, 80, bytes(body), index))
        else:
            frames.append(udp("10.5.0.%d" % index, "10.6.0.1", 1000 + index, 53, bytes(body), index))
    write("pattern1.pcap", frames)


# -----------------------------------------------------------------------------
# pattern2: pairs of packets of one flow, the string split between them
# -----------------------------------------------------------------------------

def pattern2():
    """Frames 2k and 2k+1 belong to one flow; the split point is k mod 9
    (0 puts the string whole in the second packet, 8 whole in the first)."""
    rng = random.Random(4)
    frames = []
    for flow in range(24):
        split = flow % 9
        head = text(rng, rng.choice([16, 100, 600])) + PATTERN[:split]
        tail = PATTERN[split:] + text(rng, rng.choice([16, 100, 600]))
        if flow % 6 == 5:
            tail = PATTERN[split:][:-1] + b"x" + text(rng, 40)
        src, dst = "10.7.%d.1" % flow, "10.8.%d.1" % flow
        frames.append(tcp(src, dst, 2000 + flow, 443, head, 2 * flow))
        frames.append(tcp(src, dst, 2000 + flow, 443, tail, 2 * flow + 1))
    write("pattern2.pcap", frames)


# -----------------------------------------------------------------------------
# nonflow_mix: frames without a flow and frames the parser must reject
# -----------------------------------------------------------------------------

def nonflow_mix():
    rng = random.Random(5)
    frames = [
        Ether(src=mac(1), dst="ff:ff:ff:ff:ff:ff") / ARP(psrc="10.0.0.1", pdst="10.0.0.2"),
        Ether(src=mac(2), dst=mac(3), type=0x88CC) / Raw(text(rng, 60)),
        Ether(src=mac(4), dst=mac(5)) / Dot1Q(vlan=10) / Dot1Q(vlan=20) / IP(src="10.9.0.1", dst="10.9.0.2") /
        UDP(sport=1, dport=2) / Raw(text(rng, 30)),
        Ether(src=mac(6), dst=mac(7), type=0x88A8) / Dot1Q(vlan=30) / IP(src="10.9.0.3", dst="10.9.0.4") /
        TCP(sport=3, dport=4) / Raw(text(rng, 30)),
        Ether(src=mac(8), dst=mac(9)) / Dot1Q(vlan=1) / Dot1Q(vlan=2) / Dot1Q(vlan=3) /
        IP(src="10.9.0.5", dst="10.9.0.6") / Raw(text(rng, 30)),
        Ether(src=mac(10), dst=mac(11)) / IP(src="10.9.0.7", dst="10.9.0.8", options=b"\x01" * 8) /
        TCP(sport=5, dport=6) / Raw(text(rng, 30)),
        Ether(src=mac(12), dst=mac(13)) / IP(src="10.9.0.9", dst="10.9.0.10", flags="MF", frag=0) /
        UDP(sport=7, dport=8) / Raw(text(rng, 40)),
        Ether(src=mac(14), dst=mac(15)) / IP(src="10.9.0.9", dst="10.9.0.10", frag=6, proto=17) /
        Raw(text(rng, 40)),
        Ether(src=mac(16), dst=mac(17)) / IP(src="10.9.0.11", dst="10.9.0.12") / ICMP() / Raw(text(rng, 20)),
        Ether(src=mac(18), dst=mac(19)) / IPv6(src="2001:db8::5", dst="2001:db8::6", nh=59) / Raw(text(rng, 20)),
        Ether(src=mac(20), dst=mac(21)) / IPv6(src="2001:db8::7", dst="2001:db8::8") / TCP(sport=9, dport=10) /
        Raw(text(rng, 20)),
    ]
    # Malformed: bad version, short header length, truncated headers
    frames.append(Ether(src=mac(22), dst=mac(23), type=0x0800) / Raw(b"\x65" + text(rng, 59)))
    frames.append(Ether(src=mac(24), dst=mac(25), type=0x0800) / Raw(b"\x43" + text(rng, 59)))
    frames.append(Ether(src=mac(26), dst=mac(27), type=0x0800) / Raw(b"\x4f" + text(rng, 30)))
    frames.append(Ether(src=mac(28), dst=mac(29), type=0x86DD) / Raw(b"\x60" + text(rng, 30)))
    frames.append(Ether(src=mac(30), dst=mac(31), type=0x86DD) / Raw(b"\x40" + text(rng, 70)))
    write("nonflow_mix.pcap", frames)


# -----------------------------------------------------------------------------
# counters: every verdict, end reason and table event, for the counter test
# -----------------------------------------------------------------------------

def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ 0x82F63B78 if crc & 1 else crc >> 1
    return crc ^ 0xFFFFFFFF


def table_hash(src, dst, sport, dport, proto):
    """CRC-32C of the 38-byte IPv4 flow key."""
    def address(text):
        return bytes(12) + bytes(int(part) for part in text.split("."))
    return crc32c(address(src) + address(dst) + sport.to_bytes(2, "big") + dport.to_bytes(2, "big") +
                  bytes([proto, 0]))


def symmetric_hash(src, dst, sport, dport, proto):
    def order(text, port):
        return (tuple(int(part) for part in text.split(".")), port)
    if order(dst, dport) < order(src, sport):
        return table_hash(dst, src, dport, sport, proto)
    return table_hash(src, dst, sport, dport, proto)


COUNTER_PATHS = 11
COUNTER_FLOWS_PER_PATH = 3
COUNTER_FULL_RING = 10


def counters():
    """Layout, by frame index:
      0-3    ARP frames of one length, no flow
      4-7    IPv4 frames with a bad version, malformed, of one length
      8-40   TCP flows, three per path; the destination port is the path
             (1 to 10, and 80 for path 11), the source port 20000 + index
      41-45  five TCP flows of one bucket of a 64K-record table, path 1
      46-47  two flows with buckets of their own, path 1 (fill errors)
      48     a flow with a bucket of its own, path 1 (write-back error)
    Path 6 keeps by the symmetric hash, and no flow of it lands on the full
    ring. Buckets are table hash bits [14:0]."""
    rng = random.Random(6)
    frames = []
    buckets = set()
    for index in range(4):
        frames.append(Ether(src=mac(index), dst="ff:ff:ff:ff:ff:ff") / ARP(psrc="10.20.0.1", pdst="10.20.0.%d" % index))
    for index in range(4, 8):
        frames.append(Ether(src=mac(index), dst=mac(index + 1), type=0x0800) / Raw(b"\x65" + text(rng, 59)))
    index = 8
    for path in range(1, COUNTER_PATHS + 1):
        dport = 80 if path == COUNTER_PATHS else path
        for flow in range(COUNTER_FLOWS_PER_PATH):
            sport = 20000 + index
            src = "10.21.%d.%d" % (path, flow + 1)
            while path == 6 and symmetric_hash(src, "10.22.0.1", sport, dport, 6) & 0xF == COUNTER_FULL_RING:
                sport += 1000
            buckets.add(table_hash(src, "10.22.0.1", sport, dport, 6) & 0x7FFF)
            frames.append(tcp(src, "10.22.0.1", sport, dport, text(rng, 100), index))
            index += 1
    wanted = table_hash("10.23.0.1", "10.23.0.2", 30000, 1, 6) & 0x7FFF
    mates = []
    for host in range(1, 250):
        for sport in range(30000, 65536):
            if len(mates) < 5 and table_hash("10.23.0.%d" % host, "10.23.0.2", sport, 1, 6) & 0x7FFF == wanted:
                mates.append(("10.23.0.%d" % host, sport))
        if len(mates) == 5:
            break
    buckets.add(wanted)
    for src, sport in mates:
        frames.append(tcp(src, "10.23.0.2", sport, 1, text(rng, 60), index))
        index += 1
    sport = 40000
    for _ in range(3):
        while table_hash("10.24.0.1", "10.24.0.2", sport, 1, 6) & 0x7FFF in buckets:
            sport += 1
        buckets.add(table_hash("10.24.0.1", "10.24.0.2", sport, 1, 6) & 0x7FFF)
        frames.append(tcp("10.24.0.1", "10.24.0.2", sport, 1, text(rng, 60), index))
        index += 1
    write("counters.pcap", frames)


# -----------------------------------------------------------------------------
# short_l4: transport headers cut short, at every length around the limit
# -----------------------------------------------------------------------------

def tagged(index, tags):
    """Ethernet header with no tag, one 802.1Q tag, or an 802.1ad and an 802.1Q tag."""
    if tags == 0:
        return Ether(src=mac(index), dst=mac(index + 1))
    if tags == 1:
        return Ether(src=mac(index), dst=mac(index + 1)) / Dot1Q(vlan=100 + index % 50)
    return Ether(src=mac(index), dst=mac(index + 1), type=0x88A8) / Dot1Q(vlan=200) / Dot1Q(vlan=300 + index % 50)


def short_l4():
    """Frames whose wire length with the FCS is the pcap length plus 4, from
    l4_offset - 1 to l4_offset + 14 (60 at least), so that the TCP header is
    cut inside its first 13 bytes or the UDP header inside its first 4, and
    the next lengths just hold them. IPv4 with IHL 5, 10 and 15 and IPv6,
    each with 0, 1 and 2 tags, then IPv4 first and later fragments of TCP
    with IHL 15. No frame is padded."""
    rng = random.Random(7)
    frames = []

    def add(header, l4_offset):
        lowest = max(60, l4_offset - 1)
        for length in range(lowest, max(lowest + 1, l4_offset + 14) + 1):
            whole = bytes(header(len(frames)) / Raw(text(rng, 40)))
            frame = Ether(whole[:length - 4])
            assert bytes(frame) == whole[:length - 4]
            frames.append(frame)

    for tags in range(3):
        l3_offset = 14 + 4 * tags
        for ihl in (5, 10, 15):
            options = b"\x01" * (4 * (ihl - 5))
            for protocol in (TCP, UDP):
                add(lambda index, tags=tags, options=options, protocol=protocol:
                    tagged(index, tags) / IP(src="10.30.%d.%d" % (tags, ihl), dst="10.31.0.1", options=options) /
                    protocol(sport=10000 + index, dport=80 if protocol is TCP else 53),
                    l3_offset + 4 * ihl)
        for protocol in (TCP, UDP):
            add(lambda index, tags=tags, protocol=protocol:
                tagged(index, tags) / IPv6(src="2001:db8:30::%d" % (tags + 1), dst="2001:db8:31::1") /
                protocol(sport=10000 + index, dport=80 if protocol is TCP else 53),
                l3_offset + 40)

    options = b"\x01" * 40
    add(lambda index: tagged(index, 0) / IP(src="10.32.0.1", dst="10.31.0.1", options=options, flags="MF", frag=0) /
        TCP(sport=10000 + index, dport=80), 74)
    add(lambda index: tagged(index, 0) / IP(src="10.32.0.2", dst="10.31.0.1", options=options, frag=8, proto=6) /
        Raw(text(rng, 20)), 74)

    for index, frame in enumerate(frames):
        frame.time = index
    wrpcap(os.path.join(HERE, "short_l4.pcap"), frames)


def main():
    smoke()
    cellcount()
    pattern1()
    pattern2()
    nonflow_mix()
    counters()
    short_l4()
    return 0


if __name__ == "__main__":
    sys.exit(main())
