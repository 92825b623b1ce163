"""tshark as an independent decoder of the frames the block sends."""

import json
import shutil
import subprocess

from .eth import PcapWriter

# Checksums are validated, so a bad IPv4 header or UDP checksum is an expert error
OPTIONS = ["-o", "ip.check_checksum:TRUE", "-o", "udp.check_checksum:TRUE"]


def tshark_decode(path):
    """Decode a pcap into one layer tree per packet. A missing tshark fails the caller."""
    tshark = shutil.which("tshark")
    if tshark is None:
        raise AssertionError("tshark is not installed")
    # two passes, so a two-step Sync is linked to the Follow_Up after it
    out = subprocess.run([tshark, "-2", "-r", str(path), "-T", "json"] + OPTIONS, check=True,
                         capture_output=True, text=True, timeout=120)
    return [packet["_source"]["layers"] for packet in json.loads(out.stdout)]


# Expert notes on Sync and Follow_Up pairing, about the capture rather than the frame
PAIRING = ("ptp.v2.sync_no_fup", "ptp.v2.fup_without_sync")


def expert_warnings(layers, ignore=()):
    """Expert messages of warning or error severity, and malformed-packet marks.

    An expert message that carries one of the field names in `ignore` is left out.
    """
    found = []

    def walk(node):
        if isinstance(node, dict):
            for key, value in node.items():
                if key == "_ws.malformed":
                    found.append("malformed")
                elif key == "_ws.expert" and isinstance(value, dict):
                    if int(value.get("_ws.expert.severity", "0")) >= 0x600000 and \
                            not any(name in value for name in ignore):
                        found.append(value.get("_ws.expert.message", "expert"))
                walk(value)
        elif isinstance(node, list):
            for item in node:
                walk(item)
    walk(layers)
    return found


def ptp_fields(layers):
    """Every PTP field once, the first occurrence, as the string tshark shows."""
    fields = {}

    def walk(node):
        if isinstance(node, dict):
            for key, value in node.items():
                if key.startswith("ptp.") and not isinstance(value, (dict, list)):
                    fields.setdefault(key, value)
                walk(value)
        elif isinstance(node, list):
            for item in node:
                walk(item)
    walk(layers.get("ptp", {}))
    return fields


def flatten(layers):
    """Every field of every layer, name to the list of its values in packet order."""
    out = {}

    def walk(node):
        if isinstance(node, dict):
            for key, value in node.items():
                if isinstance(value, (dict, list)):
                    walk(value)
                else:
                    out.setdefault(key, []).append(value)
        elif isinstance(node, list):
            for item in node:
                walk(item)
    walk(layers)
    return out


def write_pcap(path, frames):
    """Classic pcap, Ethernet link type, frames without FCS, one per microsecond."""
    pcap = PcapWriter(path)
    for n, frame in enumerate(frames):
        pcap.write(n * 1000, frame)
    pcap.close()


def frame_flags(layers):
    """What tshark finds wrong with the frame itself: checksums, malformed fields."""
    return expert_warnings(layers, ignore=PAIRING)
