#!/usr/bin/env python3
"""Dissects the transmit capture with tshark and compares its fields with the testbench's list."""
import argparse
import json
import subprocess
import sys

FIELDS = ["frame.number", "frame.len", "eth.type", "vlan.id", "ip.src", "ip.dst", "ip.len",
          "ip.checksum.status", "udp.srcport", "udp.dstport", "eth.src", "eth.dst", "ip.hdr_len",
          "udp.length", "ieee8021ad.id"]


def tshark(args):
    result = subprocess.run(["tshark", "-o", "ip.check_checksum:TRUE"] + args,
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"tshark failed: {result.stderr.strip()}")
    return result.stdout


def load_templates(path):
    templates = {}
    with open(path) as lines:
        for line in lines:
            if line.startswith("#") or not line.strip():
                continue
            slot, tpl_len, frame_len, vlan, src, dst, sport, dport = line.split()
            tags = [] if vlan == "0" else vlan.split(",")
            # an outer 802.1ad tag dissects apart from the 802.1Q tag
            templates[int(slot)] = dict(tpl_len=int(tpl_len), ip_len=int(frame_len) - 4 - 14 - 4 * len(tags),
                                        ip_offset=14 + 4 * len(tags), vlan=tags[-1] if tags else "",
                                        outer_vlan=tags[0] if len(tags) == 2 else "", src=src, dst=dst,
                                        sport=sport, dport=dport)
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
            expected.append(dict(slot=int(slot), length=int(length), sig_pos=int(sig_pos), sig=sig, fields=fields))

    rows = [row.split("\t") for row in tshark(["-r", args.pcap, "-T", "fields"] +
                                              [arg for f in FIELDS for arg in ("-e", f)]).splitlines()]
    packets = json.loads(tshark(["-r", args.pcap, "-T", "json", "-x"]))
    errors = 0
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
            # header fields as the model built them, the lengths as the frame's own
            checks = [(field, value) for field, value in want["fields"].items() if field != "ipv4"]
            checks.append(("vlan.id", tpl["vlan"] if tpl else ""))
            checks.append(("ieee8021ad.id", tpl["outer_vlan"] if tpl else ""))
            checks.append(("ip.checksum.status", "1"))
            if want["fields"].get("ipv4") == "1" and tpl is not None:
                ip_len = want["length"] - tpl["ip_offset"]
                checks.append(("ip.len", str(ip_len)))
                if seen.get("ip.hdr_len", "").isdigit():
                    checks.append(("udp.length", str(ip_len - int(seen["ip.hdr_len"]))))
                else:
                    problems.append("no IPv4 header length")
            for field, value in checks:
                if seen.get(field, "") != value:
                    problems.append(f"{field} {seen.get(field, '')!r} != {value!r}")
        elif tpl is not None:
            checks = [("vlan.id", tpl["vlan"]), ("ieee8021ad.id", tpl["outer_vlan"]), ("ip.src", tpl["src"]),
                      ("ip.dst", tpl["dst"]), ("ip.len", str(tpl["ip_len"])), ("ip.checksum.status", "1"),
                      ("udp.srcport", tpl["sport"]), ("udp.dstport", tpl["dport"])]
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

    print(f"{len(expected)} frames dissected, {errors} with differences")
    if errors or not expected:
        sys.exit(1)
    print("RESULT: PASS")


if __name__ == "__main__":
    main()
