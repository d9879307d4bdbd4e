#!/usr/bin/env python3
# =============================================================================
# gen_frames.py : parser frame set and expected key records
# =============================================================================
"""Writes dv/tests/cases/parser_frames.txt.

Frames are built with Scapy. The expected record of each frame is found by
decoding the frame's bytes again with Scapy's header classes, header by header,
and applying the parse status rules of the interface specification
(section Classification, Parsing) to the decoded fields.

Run from the repository root:
    python3 dv/unit/parser/gen_frames.py [--seed N] [--out PATH]
"""

import argparse
import ipaddress
import logging
import random
import sys

from scapy.all import (
    ICMP,
    IP,
    TCP,
    UDP,
    Dot1AD,
    Dot1Q,
    Ether,
    ICMPv6EchoRequest,
    ICMPv6Unknown,
    IPOption,
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting,
    Raw,
)
import scapy

# Upper layers are built apart from their IP header, so Scapy leaves their
# checksums empty and says so for every frame
logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

# -----------------------------------------------------------------------------
# Encodings of the key record (parse_status_e in the shared package)
# -----------------------------------------------------------------------------

OK, BEYOND_WINDOW, MALFORMED, FRAGMENT, NON_IP = 0, 1, 2, 3, 4

WINDOW = 192
STORED_BEATS = 4
BEAT = 64
MIN_FRAME = 60
TPIDS = (0x8100, 0x88A8)
EXTENSIONS = (0, 43, 60)
FRAGMENT_HEADER = 44

EXTENSION_DECODERS = {0: IPv6ExtHdrHopByHop, 43: IPv6ExtHdrRouting, 60: IPv6ExtHdrDestOpt}

# Fixed transport header lengths used for the window and cut checks
TRANSPORT_BYTES = {6: 20, 17: 8}
ICMP_BYTES = 8


# -----------------------------------------------------------------------------
# Expected record from the frame's bytes
# -----------------------------------------------------------------------------

def expected_record(frame):
    """Decode frame with Scapy and return the fields of its key record."""
    length = len(frame)
    ended = length <= WINDOW
    limit = min(length, WINDOW)
    cut_status = MALFORMED if ended else BEYOND_WINDOW
    record = {
        "status": OK,
        "vlan_valid": 0,
        "vlan": 0,
        "ip_v6": 0,
        "protocol": 0,
        "src_port": 0,
        "dst_port": 0,
        "src_addr": 0,
        "dst_addr": 0,
    }

    def finish(status):
        if status != OK:
            for field in ("ip_v6", "protocol", "src_port", "dst_port", "src_addr", "dst_addr"):
                record[field] = 0
        record["status"] = status
        return record

    # Ethernet and up to two tags
    # Scapy decodes a type field up to 1500 as an 802.3 length
    link = Ether(frame[:14])
    ethertype = link.type if "type" in link.fields else link.len
    l3 = 14
    for tag_index in range(2):
        if ethertype not in TPIDS:
            break
        tag = Dot1Q(frame[l3:l3 + 4])
        if tag_index == 0:
            record["vlan_valid"] = 1
            record["vlan"] = tag.vlan
        ethertype = tag.type
        l3 += 4
    l3_limit = max(limit - l3, 0)

    if ethertype == 0x0800:
        ip = IP(frame[l3:])
        if ip.version != 4 or ip.ihl < 5:
            return finish(MALFORMED)
        if ip.ihl * 4 > l3_limit:
            return finish(cut_status)
        if ended and ip.len > l3_limit:
            return finish(MALFORMED)
        if ip.flags.MF or ip.frag != 0:
            return finish(FRAGMENT)
        record["src_addr"] = int(ipaddress.IPv4Address(ip.src))
        record["dst_addr"] = int(ipaddress.IPv4Address(ip.dst))
        protocol = ip.proto
        offset = ip.ihl * 4
        icmp_protocol = 1
    elif ethertype == 0x86DD:
        if l3_limit < 40:
            return finish(cut_status)
        ip6 = IPv6(frame[l3:])
        if ended and ip6.plen + 40 > l3_limit:
            return finish(MALFORMED)
        record["ip_v6"] = 1
        record["src_addr"] = int(ipaddress.IPv6Address(ip6.src))
        record["dst_addr"] = int(ipaddress.IPv6Address(ip6.dst))
        protocol = ip6.nh
        offset = 40
        icmp_protocol = 58
        # Two extension headers are walked; a third one is beyond the window
        for position in range(3):
            if protocol == FRAGMENT_HEADER:
                return finish(FRAGMENT)
            if protocol not in EXTENSIONS:
                break
            if position == 2:
                return finish(BEYOND_WINDOW)
            if offset + 2 > l3_limit:
                return finish(cut_status)
            header_class = EXTENSION_DECODERS[protocol]
            header = header_class(frame[l3 + offset:l3 + offset + 8])
            protocol = header.nh
            offset += (header.len + 1) * 8
    else:
        return finish(NON_IP)

    record["protocol"] = protocol
    if protocol in TRANSPORT_BYTES or protocol == icmp_protocol:
        size = TRANSPORT_BYTES.get(protocol, ICMP_BYTES)
        if offset + size > l3_limit:
            return finish(cut_status)
        # Zero bytes behind the slice let type-dependent fields decode
        header = frame[l3 + offset:] + bytes(BEAT)
        if protocol == 6:
            transport = TCP(header)
            record["src_port"], record["dst_port"] = transport.sport, transport.dport
        elif protocol == 17:
            transport = UDP(header)
            record["src_port"], record["dst_port"] = transport.sport, transport.dport
        elif protocol == 1:
            transport = ICMP(header)
            record["src_port"] = (transport.type << 8) | transport.code
        else:
            transport = ICMPv6Unknown(header)
            record["src_port"] = (transport.type << 8) | transport.code
    return finish(OK)


# -----------------------------------------------------------------------------
# Frame set
# -----------------------------------------------------------------------------

def random_ipv4(rng):
    return str(ipaddress.IPv4Address(rng.getrandbits(32)))


def random_ipv6(rng):
    return str(ipaddress.IPv6Address(rng.getrandbits(128)))


def tags(rng, count):
    layers = []
    for _ in range(count):
        kind = rng.choice((Dot1Q, Dot1AD))
        layers.append(kind(vlan=rng.randrange(4096), prio=rng.randrange(8)))
    return layers


def ether(rng, tag_count):
    packet = Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
    for layer in tags(rng, tag_count):
        packet = packet / layer
    return packet


def transport_v4(rng, kind):
    if kind == "tcp":
        return TCP(sport=rng.randrange(65536), dport=rng.randrange(65536))
    if kind == "udp":
        return UDP(sport=rng.randrange(65536), dport=rng.randrange(65536))
    if kind == "icmp":
        return ICMP(type=rng.randrange(256), code=rng.randrange(256))
    return Raw(bytes(rng.randrange(256) for _ in range(8)))


def transport_v6(rng, kind):
    if kind == "icmp":
        return ICMPv6EchoRequest(code=rng.randrange(256), id=rng.randrange(65536))
    return transport_v4(rng, kind)


def payload(rng, size):
    return Raw(bytes(rng.randrange(256) for _ in range(size)))


def pad(frame, rng):
    if len(frame) < MIN_FRAME:
        frame += bytes(rng.randrange(256) for _ in range(MIN_FRAME - len(frame)))
    return frame


def raw_extension(next_header, units):
    """Extension header bytes built by hand so that its length is exact.

    The body is one PadN option, which every kind decodes without complaint.
    """
    pad_length = units * 8 + 4
    return bytes([next_header, units, 1, pad_length]) + bytes(pad_length)


def build_ipv6(rng, tag_count, chain, transport_kind, units=None, extra=0):
    """IPv6 frame with extension headers in chain (list of kinds)."""
    protocol = {"tcp": 6, "udp": 17, "icmp": 58, "other": 59}[transport_kind]
    upper = bytes(transport_v6(rng, transport_kind)) + bytes(payload(rng, extra))
    ext_bytes = b""
    next_headers = chain[1:] + [protocol]
    for index, kind in enumerate(chain):
        if kind == FRAGMENT_HEADER:
            header = IPv6ExtHdrFragment(nh=next_headers[index], offset=rng.randrange(8192),
                                        m=rng.randrange(2), id=rng.getrandbits(32))
            ext_bytes += bytes(header)
        else:
            size = rng.randrange(4) if units is None else units[index]
            ext_bytes += raw_extension(next_headers[index], size)
    first = chain[0] if chain else protocol
    ip6 = IPv6(src=random_ipv6(rng), dst=random_ipv6(rng), nh=first, plen=len(ext_bytes) + len(upper))
    frame = bytes(ether(rng, tag_count) / ip6) + ext_bytes + upper
    return pad(frame, rng)


def build_ipv4(rng, tag_count, transport_kind, option_words=0, extra=0, **ip_fields):
    options = [IPOption(b"\x01" * (4 * option_words))] if option_words else []
    protocol = {"tcp": 6, "udp": 17, "icmp": 1, "other": rng.choice((47, 50, 132, 58))}[transport_kind]
    packet = ether(rng, tag_count) / IP(src=random_ipv4(rng), dst=random_ipv4(rng), proto=protocol,
                                        options=options, **ip_fields)
    packet = packet / transport_v4(rng, transport_kind) / payload(rng, extra)
    return pad(bytes(packet), rng)


def frame_set(rng):
    frames = []

    def add(name, frame):
        frames.append((name, frame))

    kinds = ("tcp", "udp", "icmp", "other")

    # IPv4 over 0, 1 and 2 tags, all transports, lengths around the window edge
    for tag_count in range(3):
        for kind in kinds:
            for extra in (0, 10, 100, 120, 130, 140, 150, 300, 1400):
                add(f"ipv4 tags={tag_count} {kind} extra={extra}",
                    build_ipv4(rng, tag_count, kind, extra=extra))

    # Lengths at the beat and window edges, for both kinds of tail
    for target in (60, 63, 64, 65, 127, 128, 129, 191, 192, 193, 255, 256, 257, 320):
        for tag_count in range(3):
            header_bytes = 14 + 4 * tag_count + 20 + 8
            add(f"ipv4 udp length={target} tags={tag_count}",
                build_ipv4(rng, tag_count, "udp", extra=max(target - header_bytes, 0)))

    # IPv4 options, every IHL from 6 to 15
    for words in range(1, 11):
        for kind in kinds:
            add(f"ipv4 options={words} {kind}",
                build_ipv4(rng, rng.randrange(3), kind, option_words=words, extra=rng.randrange(200)))

    # IPv4 fragments
    for _ in range(12):
        add("ipv4 more fragments", build_ipv4(rng, rng.randrange(3), rng.choice(kinds), flags="MF",
                                              extra=rng.randrange(200)))
        add("ipv4 fragment offset", build_ipv4(rng, rng.randrange(3), rng.choice(kinds),
                                               frag=rng.randrange(1, 8192), extra=rng.randrange(200)))

    # Bad IHL and version
    for ihl in range(5):
        add(f"ipv4 ihl={ihl}", build_ipv4(rng, rng.randrange(3), "tcp", ihl=ihl, extra=20))
    for version in (0, 5, 6, 15):
        add(f"ipv4 version={version}", build_ipv4(rng, rng.randrange(3), "udp", version=version, extra=20))

    # IPv4 total length beyond the frame, and transport cut by the frame end
    for _ in range(8):
        frame = build_ipv4(rng, rng.randrange(3), rng.choice(kinds), extra=rng.randrange(60))
        frame = bytearray(frame)
        l3 = 14 + 4 * sum(1 for i in (12, 16) if int.from_bytes(frame[i:i + 2], "big") in TPIDS)
        total = int.from_bytes(frame[l3 + 2:l3 + 4], "big")
        frame[l3 + 2:l3 + 4] = (total + rng.randrange(1, 200)).to_bytes(2, "big")
        add("ipv4 total length beyond frame", bytes(frame))
    for words in (8, 9, 10):
        for tag_count in range(3):
            for kind in ("tcp", "udp", "icmp"):
                frame = build_ipv4(rng, tag_count, kind, option_words=words)
                cut = 14 + 4 * tag_count + 20 + 4 * words + rng.randrange(1, 8)
                frame = frame[:max(cut, MIN_FRAME)]
                # The IP header claims only what the frame holds
                frame = bytearray(frame)
                l3 = 14 + 4 * tag_count
                frame[l3 + 2:l3 + 4] = (len(frame) - l3).to_bytes(2, "big")
                add(f"ipv4 transport cut options={words} {kind}", bytes(frame))

    # IPv6 with 0 to 3 extension headers and every transport
    chains = [[], [0], [43], [60], [0, 43], [0, 60], [43, 60], [60, 43], [0, 43, 60], [60, 60, 60],
              [43, 43, 0]]
    for chain in chains:
        for kind in kinds:
            for extra in (0, 50, 120):
                add(f"ipv6 chain={chain} {kind} extra={extra}",
                    build_ipv6(rng, rng.randrange(3), list(chain), kind, extra=extra))

    # IPv6 fragment header in first, second and third place
    for chain in ([44], [0, 44], [60, 44], [0, 43, 44], [44, 60]):
        for kind in kinds:
            add(f"ipv6 fragment chain={chain} {kind}",
                build_ipv6(rng, rng.randrange(3), list(chain), kind, extra=rng.randrange(100)))

    # IPv6 transport pushed towards and past the window edge
    for units_first in range(0, 18, 2):
        for units_second in (0, 1, 3, 6):
            for kind in ("tcp", "udp", "icmp"):
                add(f"ipv6 long extensions {units_first},{units_second} {kind}",
                    build_ipv6(rng, rng.randrange(3), [0, 60], kind, units=[units_first, units_second],
                               extra=rng.choice((0, 40, 200))))
    for units in range(0, 20):
        add(f"ipv6 one long extension {units}",
            build_ipv6(rng, rng.randrange(3), [43], rng.choice(("tcp", "udp")), units=[units],
                       extra=rng.choice((0, 100))))

    # IPv6 payload length beyond the frame, header cut
    for _ in range(8):
        frame = bytearray(build_ipv6(rng, rng.randrange(3), [], rng.choice(kinds), extra=rng.randrange(40)))
        l3 = 14 + 4 * sum(1 for i in (12, 16) if int.from_bytes(frame[i:i + 2], "big") in TPIDS)
        plen = int.from_bytes(frame[l3 + 4:l3 + 6], "big")
        frame[l3 + 4:l3 + 6] = (plen + rng.randrange(1, 300)).to_bytes(2, "big")
        add("ipv6 payload beyond frame", bytes(frame))
    for tag_count in range(3):
        frame = build_ipv6(rng, tag_count, [], "tcp")
        add("ipv6 header cut", frame[:MIN_FRAME])

    # Non-IP: ARP, other EtherTypes, a third tag
    for ethertype in (0x0806, 0x88CC, 0x8847, 0x0000, 0xFFFF, 0x86DC, 0x0801):
        for tag_count in range(3):
            packet = ether(rng, tag_count)
            if tag_count:
                packet.lastlayer().type = ethertype
            else:
                packet.type = ethertype
            add(f"non-ip type={ethertype:04x} tags={tag_count}",
                pad(bytes(packet / payload(rng, rng.randrange(200))), rng))
    for _ in range(6):
        packet = ether(rng, 2) / Dot1Q(vlan=rng.randrange(4096)) / IP() / UDP()
        add("three tags", pad(bytes(packet), rng))

    # Random mix
    for _ in range(150):
        if rng.randrange(2):
            add("random ipv4", build_ipv4(rng, rng.randrange(3), rng.choice(kinds),
                                          option_words=rng.randrange(11), extra=rng.randrange(400)))
        else:
            chain = [rng.choice((0, 43, 60)) for _ in range(rng.randrange(3))]
            add("random ipv6", build_ipv6(rng, rng.randrange(3), chain, rng.choice(kinds),
                                          extra=rng.randrange(400)))

    # Another protocol whose packet ends right after the IP header. These come
    # last so that the frames above keep their random contents.
    add("ipv6 no next header, empty, two tags",
        bytes(Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02") / Dot1AD(vlan=5)
              / Dot1Q(vlan=6) / IPv6(nh=59, plen=0)))
    add("ipv4 gre header only, seven option words",
        bytes(Ether(src="02:00:00:00:00:01", dst="02:00:00:00:00:02")
              / IP(ihl=12, proto=47, options=[IPOption(b"\x01" * 28)])))
    return frames


# -----------------------------------------------------------------------------
# Output
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="dv/tests/cases/parser_frames.txt")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    frames = frame_set(rng)
    counts = [0] * 5
    lines = [
        f"# Generated by dv/unit/parser/gen_frames.py (Scapy {scapy.VERSION}, seed {args.seed}). "
        "Do not edit.",
        "# Frame line: F length status vlan_valid vlan ip_v6 protocol src_port dst_port "
        "src_addr dst_addr beats",
        "# Each beat line holds 64 bytes as one hex number, byte 0 in the low bits. Only the",
        "# first four beats are listed, and the testbench fills later beats at random.",
    ]
    for name, frame in frames:
        record = expected_record(frame)
        counts[record["status"]] += 1
        beats = min((len(frame) + BEAT - 1) // BEAT, STORED_BEATS)
        lines.append(f"# {name}")
        lines.append(
            f"F {len(frame)} {record['status']} {record['vlan_valid']} {record['vlan']} "
            f"{record['ip_v6']} {record['protocol']} {record['src_port']} {record['dst_port']} "
            f"{record['src_addr']:032x} {record['dst_addr']:032x} {beats}")
        for beat in range(beats):
            chunk = frame[beat * BEAT:(beat + 1) * BEAT]
            chunk = chunk + bytes(BEAT - len(chunk))
            lines.append(chunk[::-1].hex())
    with open(args.out, "w", encoding="ascii") as output:
        output.write("\n".join(lines) + "\n")
    names = ("ok", "beyond window", "malformed", "fragment", "non-IP")
    summary = ", ".join(f"{names[i]} {counts[i]}" for i in range(5))
    print(f"{len(frames)} frames: {summary}", file=sys.stderr)


if __name__ == "__main__":
    main()
