#!/usr/bin/env python3
"""Turn a testbench frame dump into pcap and check tshark's decode of every frame.

Dump lines:
  frame INDEX TIME_PS INST PORT HEX      (DA to FCS)
  expect INDEX FIELD=VALUE FIELD~VALUE FIELD@LOW..HIGH   (~ allows a difference of one)
"""
import json
import shutil
import subprocess
import sys

from scapy.all import Ether, wrpcap

EXPERT_ERROR = 8388608


def load(path):
    frames, expects = {}, {}
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            words = line.split()
            if not words:
                continue
            if words[0] == "frame" and len(words) == 6:
                frames[int(words[1])] = (int(words[2]), int(words[3]), int(words[4]),
                                         bytes.fromhex(words[5]))
            elif words[0] == "expect" and len(words) >= 2:
                expects[int(words[1])] = words[2:]
            else:
                raise SystemExit(f"{path}:{number}: unparsed line")
    return frames, expects


def flatten(node, out):
    if isinstance(node, dict):
        for key, value in node.items():
            if isinstance(value, (dict, list)):
                if key.startswith(("ptp.", "_ws.")) and not isinstance(value, list):
                    out.setdefault(key, "")
                flatten(value, out)
            else:
                out.setdefault(key, value)
                if key == "_ws.expert.severity":
                    out.setdefault("severities", []).append(int(value))
    elif isinstance(node, list):
        for item in node:
            flatten(item, out)


def as_number(text):
    return int(text, 0) if text.lower().startswith("0x") else int(text)


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: check_pcap.py DUMP")
    dump = sys.argv[1]
    if shutil.which("tshark") is None:
        raise SystemExit("tshark is not installed")
    frames, expects = load(dump)
    if not frames:
        raise SystemExit("no frames in the dump")

    order = sorted(frames)
    packets = []
    for index in order:
        time_ps, _, _, data = frames[index]
        packet = Ether(data)
        packet.time = time_ps / 1e12
        packets.append(packet)
    pcap = dump.rsplit(".", 1)[0] + ".pcap"
    wrpcap(pcap, packets)

    # Frames keep their FCS, so tshark checks it as well
    run = subprocess.run(["tshark", "-r", pcap, "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE",
                          "-T", "json"], capture_output=True, text=True)
    if run.returncode != 0:
        raise SystemExit(f"tshark failed: {run.stderr.strip()}")
    decoded = json.loads(run.stdout)
    if len(decoded) != len(order):
        raise SystemExit(f"tshark decoded {len(decoded)} of {len(order)} frames")

    failures = 0
    for index, packet in zip(order, decoded):
        fields = {}
        flatten(packet["_source"]["layers"], fields)
        where = f"frame {index} (inst {frames[index][1]} port {frames[index][2]})"
        problems = []
        if "ptp" not in packet["_source"]["layers"]:
            problems.append("not decoded as PTP")
        if fields.get("eth.fcs.status") != "1":
            problems.append("FCS not good")
        if "_ws.malformed" in fields:
            problems.append("malformed")
        if any(level >= EXPERT_ERROR for level in fields.get("severities", [])):
            problems.append("expert error")
        for item in expects.get(index, []):
            operator = "@" if "@" in item else "~" if "~" in item else "="
            name, value = item.split(operator, 1)
            if name not in fields:
                problems.append(f"{name} missing")
                continue
            seen = as_number(fields[name])
            if operator == "@":
                low, high = (int(bound) for bound in value.split(".."))
                if not low <= seen <= high:
                    problems.append(f"{name} is {seen}, expected {low} to {high}")
                continue
            wanted = as_number(value)
            if (abs(seen - wanted) > 1) if operator == "~" else (seen != wanted):
                problems.append(f"{name} is {seen}, expected {wanted}")
        if problems:
            failures += 1
            if failures <= 20:
                print(f"check_pcap: {where}: {', '.join(problems)}")

    print(f"check_pcap: {len(order)} frames, {failures} failed, pcap {pcap}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
