#!/usr/bin/env python3
"""Dissects the transmit capture with tshark and compares its fields with the testbench's list."""
import argparse
import ipaddress
import json
import subprocess
import sys

FIELDS = ["frame.number", "frame.len", "eth.type", "vlan.id", "ip.src", "ip.dst", "ip.len",
          "ip.checksum.status", "udp.srcport", "udp.dstport", "eth.src", "eth.dst", "ip.hdr_len",
          "udp.length", "ieee8021ad.id", "ipv6.src", "ipv6.dst", "ipv6.plen", "tcp.srcport",
          "tcp.dstport", "udp.checksum.status", "tcp.checksum.status"]

# Checksum status as tshark reports it
CHECKSUM_GOOD = "1"

# Transport checksums are validated. TCP is dissected frame by frame, because the payloads
# are no conversation.
PREFERENCES = ["ip.check_checksum:TRUE", "udp.check_checksum:TRUE", "tcp.check_checksum:TRUE",
               "tcp.analyze_sequence_numbers:FALSE", "tcp.desegment_tcp_streams:FALSE"]


def tshark(args):
    options = [arg for pref in PREFERENCES for arg in ("-o", pref)]
    result = subprocess.run(["tshark"] + options + args, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"tshark failed: {result.stderr.strip()}")
    return result.stdout


def load_templates(path):
    templates = {}
    with open(path) as lines:
        for line in lines:
            if line.startswith("#") or not line.strip():
                continue
            slot, tpl_len, frame_len, vlan, src, dst, sport, dport, version, transport = line.split()
            tags = [] if vlan == "0" else vlan.split(",")
            ip_offset = 14 + 4 * len(tags)
            ip = "ip" if version == "4" else "ipv6"
            # an outer 802.1ad tag dissects apart from the 802.1Q tag
            templates[int(slot)] = dict(tpl_len=int(tpl_len), ip_offset=ip_offset, ip=ip,
                                        transport=transport, vlan=tags[-1] if tags else "",
                                        outer_vlan=tags[0] if len(tags) == 2 else "", src=src, dst=dst,
                                        sport=sport, dport=dport)
            if version == "4":
                templates[int(slot)]["ip.len"] = str(int(frame_len) - 4 - ip_offset)
            else:
                templates[int(slot)]["ipv6.plen"] = str(int(frame_len) - 4 - ip_offset - 40)
    return templates


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pcap")
    parser.add_argument("frame_list")
    parser.add_argument("templates")
    args = parser.parse_args()
    templates = load_templates(args.templates)

    expected = []
    with open(args.frame_list) as lines:
        for line in lines:
            index, slot, length, sig_pos, stream, sig, *pairs = line.split()
            fields = dict(pair.split("=", 1) for pair in pairs)
            # IPv6 addresses come as 32 hex digits and compare in tshark's text
            for field in ("ipv6.src", "ipv6.dst"):
                if field in fields:
                    fields[field] = ipaddress.IPv6Address(bytes.fromhex(fields[field])).compressed
            expected.append(dict(slot=int(slot), length=int(length), sig_pos=int(sig_pos), sig=sig, fields=fields))

    rows = [row.split("\t") for row in tshark(["-r", args.pcap, "-T", "fields"] +
                                              [arg for f in FIELDS for arg in ("-e", f)]).splitlines()]
    packets = json.loads(tshark(["-r", args.pcap, "-T", "json", "-x"]))
    errors = 0
    transport_checked = 0
    if len(rows) != len(expected) or len(packets) != len(expected):
        print(f"tshark found {len(rows)} frames, the list has {len(expected)}")
        errors += 1

    for number, (row, packet, want) in enumerate(zip(rows, packets, expected)):
        seen = dict(zip(FIELDS, row))
        tpl = templates.get(want["slot"])
        problems = []
        if int(seen["frame.len"]) != want["length"]:
            problems.append(f"frame.len {seen['frame.len']} != {want['length']}")
        if want["fields"]:
            # Header fields as the model built them, the rest as the template and the frame's own
            # length give them, where the signature has not written over them. The UDP length is
            # checked where the frame holds it.
            first = want["sig_pos"]
            last = first + 19 if first >= 0 else -1

            def intact(low, high):
                return last < low or first > high

            marks = ("ipv4", "ipv6", "l4sum")
            checks = [(field, value) for field, value in want["fields"].items() if field not in marks]
            ip = tpl["ip_offset"] if tpl else 14
            if intact(12, ip - 1):
                checks.append(("vlan.id", tpl["vlan"] if tpl else ""))
                checks.append(("ieee8021ad.id", tpl["outer_vlan"] if tpl else ""))
            if (tpl is None or tpl["ip"] == "ip") and intact(ip, ip + 19):
                checks.append(("ip.checksum.status", "1"))
            if want["fields"].get("ipv4") == "1" and tpl is not None:
                if intact(ip + 2, ip + 3):
                    checks.append(("ip.len", str(want["length"] - ip)))
                if seen.get("ip.hdr_len", "").isdigit():
                    udp = ip + int(seen["ip.hdr_len"])
                    if tpl["transport"] == "udp" and udp + 6 <= want["length"] and intact(udp + 4, udp + 5):
                        checks.append(("udp.length", str(want["length"] - udp)))
                elif intact(ip, ip):
                    problems.append("no IPv4 header length")
            if want["fields"].get("ipv6") == "1" and tpl is not None:
                udp = ip + 40
                if intact(ip + 4, ip + 5):
                    checks.append(("ipv6.plen", str((want["length"] - udp) % 65536)))
                if tpl["transport"] == "udp" and udp + 6 <= want["length"] and intact(udp + 4, udp + 5):
                    checks.append(("udp.length", str(want["length"] - udp)))
            # the model holds the transport checksum valid: tshark must verify it as good
            if want["fields"].get("l4sum") in ("udp", "tcp"):
                checks.append((want["fields"]["l4sum"] + ".checksum.status", CHECKSUM_GOOD))
                transport_checked += 1
            for field, value in checks:
                if seen.get(field, "") != value:
                    problems.append(f"{field} {seen.get(field, '')!r} != {value!r}")
        elif tpl is not None:
            ip = tpl["ip"]
            transport = tpl["transport"]
            checks = [("vlan.id", tpl["vlan"]), ("ieee8021ad.id", tpl["outer_vlan"]), (ip + ".src", tpl["src"]),
                      (ip + ".dst", tpl["dst"]), (transport + ".srcport", tpl["sport"]),
                      (transport + ".dstport", tpl["dport"])]
            if ip == "ip":
                checks += [("ip.len", tpl["ip.len"]), ("ip.checksum.status", "1")]
            else:
                checks.append(("ipv6.plen", tpl["ipv6.plen"]))
            for field, value in checks:
                if seen.get(field, "") != value:
                    problems.append(f"{field} {seen.get(field, '')!r} != {value!r}")
        if want["sig_pos"] >= 0:
            raw = packet["_source"]["layers"]["frame_raw"][0]
            got = raw[2 * want["sig_pos"]:2 * want["sig_pos"] + 40]
            if got != want["sig"]:
                problems.append(f"signature {got} != {want['sig']}")
        if problems:
            errors += 1
            if errors <= 20:
                print(f"frame {number + 1}: " + "; ".join(problems))

    print(f"{len(expected)} frames dissected, {transport_checked} transport checksums validated, "
          f"{errors} with differences")
    if errors or not expected:
        sys.exit(1)
    print("RESULT: PASS")


if __name__ == "__main__":
    main()
