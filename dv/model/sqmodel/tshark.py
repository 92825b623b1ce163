"""tshark as an independent decoder of the frames the block sends."""

import json
import shutil
import subprocess

from .eth import PcapWriter

# Checksums are validated, so a bad IPv4 header or UDP checksum is an expert error
OPTIONS = ["-o", "ip.check_checksum:TRUE", "-o", "udp.check_checksum:TRUE"]


def tshark_decode(path, merge_keys=False):
    """Decode a pcap into one layer tree per packet. A missing tshark fails the caller.

    With `merge_keys` a subtree that occurs more than once (the TLVs of an ESMC
    PDU) becomes a list, where plain JSON output would keep only the last one.
    """
    tshark = shutil.which("tshark")
    if tshark is None:
        raise AssertionError("tshark is not installed")
    merge = ["--no-duplicate-keys"] if merge_keys else []
    # two passes, so a two-step Sync is linked to the Follow_Up after it
    out = subprocess.run([tshark, "-2", "-r", str(path), "-T", "json"] + merge + OPTIONS, check=True,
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


def esmc_fields(layers):
    """Every ESMC field once, the first occurrence, as the string tshark shows."""
    fields = {}

    def walk(node):
        if isinstance(node, dict):
            for key, value in node.items():
                if key.startswith(("ossp.", "slow.")) and not isinstance(value, (dict, list)):
                    fields.setdefault(key, value)
                walk(value)
        elif isinstance(node, list):
            for item in node:
                walk(item)
    walk(layers)
    return fields


def esmc_problems(layers, pdu):
    """Where tshark's ESMC reading of a PDU disagrees with its bytes, or flags it.

    An empty list means tshark decoded the frame as an ESMC PDU with no warning
    and read the same version, event flag, QL and extended TLV as the bytes hold.
    The layers must come from tshark_decode with `merge_keys`.
    """
    from . import esmc
    problems = [f"tshark: {text}" for text in expert_warnings(layers)]
    if "ossp" not in layers:
        return problems + [f"not decoded as OSSP: layers {list(layers)}"]
    fields = esmc_fields(layers)
    parsed = esmc.parse(pdu)
    if not parsed.accepted:
        return problems + [f"the model refuses the PDU: {parsed.reason}"]
    expected = {"slow.subtype": 0x0A, "ossp.oui": 0x0019A7, "ossp.itu.subtype": 1,
                "ossp.esmc.version": 1, "ossp.esmc.event_flag": int(parsed.event),
                "ossp.esmc.tlv_ql_ssm": parsed.ql}
    if parsed.ext is not None:
        ext = parsed.ext
        expected.update({"ossp.esmc.tlv_ext_ql_essm": ext.essm,
                         "ossp.esmc.tlv_ext_ql_clockid": ext.identity,
                         "ossp.esmc.tlv_ext_ql_flag_mixed": ext.flags & 1,
                         "ossp.esmc.tlv_ext_ql_flag_chain": (ext.flags >> 1) & 1,
                         "ossp.esmc.tlv_ext_ql_eeec": ext.eeec,
                         "ossp.esmc.tlv_ext_ql_eec": ext.eec})
    elif "ossp.esmc.tlv_ext_ql_essm" in fields and pdu[esmc.OFF_EXT_TLV] == esmc.TLV_EXT:
        problems.append("tshark reads an extended TLV the model does not")
    for name, value in expected.items():
        if name not in fields:
            problems.append(f"{name} missing")
        elif int(fields[name], 0) != value:
            problems.append(f"{name} is {fields[name]}, the PDU holds {value:#x}")
    return problems
