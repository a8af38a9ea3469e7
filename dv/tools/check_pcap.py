#!/usr/bin/env python3
"""Check a testbench capture with tshark's TCP and iSCSI dissectors.

Loss-related TCP analysis items pass only when the impairment log explains them.
"""

import argparse
import ipaddress
import json
import os
import shutil
import struct
import subprocess
import sys
import tempfile

SEVERITY_WARN = 0x00600000
GROUP_SEQUENCE = 0x02000000
GROUP_MALFORMED = 0x07000000

# analysis items that packet loss, reordering or duplication can cause
LOSS_FLAGS = [
    "tcp.analysis.retransmission",
    "tcp.analysis.fast_retransmission",
    "tcp.analysis.spurious_retransmission",
    "tcp.analysis.out_of_order",
    "tcp.analysis.lost_segment",
    "tcp.analysis.ack_lost_segment",
    "tcp.analysis.duplicate_ack",
    "tcp.analysis.partial_ack",
]

# analysis items that a test provokes on purpose and must allow by name
WINDOW_FLAGS = [
    "tcp.analysis.zero_window",
    "tcp.analysis.zero_window_probe",
    "tcp.analysis.zero_window_probe_ack",
    "tcp.analysis.window_full",
]
OTHER_FLAGS = ["tcp.analysis.keep_alive", "tcp.analysis.keep_alive_ack", "tcp.analysis.reused_ports"]

IMPAIRMENTS = {"drop", "reorder", "duplicate", "corrupt", "corrupt_fcs", "corrupt_pdu",
               "stale_timestamp"}

ISCSI_OPCODES = {0x00, 0x01, 0x02, 0x03, 0x04, 0x05, 0x06, 0x10, 0x1C, 0x1D, 0x1E, 0x20, 0x21, 0x22,
                 0x23, 0x24, 0x25, 0x26, 0x31, 0x32, 0x3C, 0x3D, 0x3E, 0x3F}
LOGIN_OPCODES = {0x03, 0x23}


def crc32c_table():
    table = []
    for index in range(256):
        value = index
        for _ in range(8):
            value = (value >> 1) ^ 0x82F63B78 if value & 1 else value >> 1
        table.append(value)
    return table


CRC32C_TABLE = crc32c_table()


def crc32c(data):
    value = 0xFFFFFFFF
    for byte in data:
        value = CRC32C_TABLE[(value ^ byte) & 0xFF] ^ (value >> 8)
    return value ^ 0xFFFFFFFF


def fail(message):
    print(f"check_pcap: FAIL {message}")
    sys.exit(1)


def endpoint(text):
    """Split "addr:port" or "[v6]:port" into a normalised pair."""
    host, _, port = text.rpartition(":")
    return (str(ipaddress.ip_address(host.strip("[]"))), int(port))


def read_log(path):
    """Return the impairments, the capture numbers of frames corrupted towards the block, and
    those whose PDU bytes were changed under a good checksum."""
    entries = []
    captured = {}
    corrupted = set()
    spoiled = set()
    with open(path, encoding="ascii") as log:
        for line in log:
            if line.startswith("#") or not line.strip():
                continue
            words = line.split()
            entry = {"time": int(words[0]), "direction": words[1], "kind": words[2],
                     "id": int(words[3]), "pcap": int(words[4])}
            for word in words[5:]:
                key, _, value = word.partition("=")
                entry[key] = value
            if entry["kind"] == "capture":
                captured[entry["id"]] = entry["pcap"]
                continue
            if entry["kind"] not in IMPAIRMENTS:
                fail(f"unknown impairment kind in {path}: {line.strip()}")
            if "src" in entry:
                entry["connection"] = frozenset((endpoint(entry["src"]), endpoint(entry["dst"])))
            if entry["kind"] == "corrupt" and entry["direction"] == "i2t":
                corrupted.add(entry["id"])
            if entry["kind"] == "corrupt_pdu" and entry["direction"] == "i2t":
                spoiled.add(entry["id"])
            entries.append(entry)
    removed = sorted(captured[frame] for frame in corrupted if frame in captured)
    changed = {captured[frame] for frame in spoiled if frame in captured}
    return entries, removed, changed


def run_tshark(tshark, path, extra):
    fields = ["frame.number", "frame.time_epoch", "ip.src", "ipv6.src", "ip.dst", "ipv6.dst",
              "tcp.srcport", "tcp.dstport", "_ws.malformed", "_ws.expert.message",
              "_ws.expert.severity", "_ws.expert.group", "tcp.seq_raw", "tcp.ack_raw", "tcp.len",
              "tcp.flags.ack", "tcp.flags.reset", "iscsi.opcode"] + LOSS_FLAGS + WINDOW_FLAGS + OTHER_FLAGS
    command = [tshark, "-n", "-r", path,
               "-o", "tcp.analyze_sequence_numbers:TRUE",
               "-o", "tcp.reassemble_out_of_order:TRUE",
               "-d", "tcp.port==3260,iscsi", "-T", "json"]
    for option in extra:
        command += ["-o", option]
    for field in fields:
        command += ["-e", field]
    print("check_pcap: " + " ".join(command[:12]) + " ...")
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        fail(f"tshark exited with {result.returncode}: {result.stderr.strip()}")
    return [packet["_source"]["layers"] for packet in json.loads(result.stdout or "[]")]


def first(layers, *names):
    for name in names:
        if name in layers:
            return layers[name][0]
    return None


def ack_delays(frames, target_port):
    """Return (delay in ns, frame, ACK frame) for every initiator data segment the target
    acknowledged, timed from its capture. A segment above a hole waits for the hole."""
    waiting = {}
    delays = []
    for layers in frames:
        source_port = first(layers, "tcp.srcport")
        destination_port = first(layers, "tcp.dstport")
        if source_port is None or first(layers, "tcp.seq_raw") is None:
            continue
        number = int(first(layers, "frame.number"))
        time_ns = int(float(first(layers, "frame.time_epoch")) * 1e9 + 0.5)
        length = int(first(layers, "tcp.len") or 0)
        if int(destination_port) == target_port and length > 0:
            end = (int(first(layers, "tcp.seq_raw")) + length) & 0xFFFFFFFF
            waiting.setdefault(int(source_port), []).append((end, time_ns, number))
        elif int(source_port) == target_port and first(layers, "tcp.flags.ack") in ("1", "True"):
            ack = int(first(layers, "tcp.ack_raw"))
            pending = waiting.get(int(destination_port), [])
            kept = []
            for end, sent_ns, sent_number in pending:
                if (ack - end) & 0xFFFFFFFF < 0x80000000:
                    delays.append((time_ns - sent_ns, sent_number, number))
                else:
                    kept.append((end, sent_ns, sent_number))
            waiting[int(destination_port)] = kept
    return sorted(delays)


def pcap_frames(path):
    """Yield (frame number, bytes) of a little-endian pcap file."""
    with open(path, "rb") as capture:
        data = capture.read()
    if len(data) < 24 or struct.unpack_from("<I", data, 0)[0] not in (0xA1B2C3D4, 0xA1B23C4D):
        fail(f"{path} is not a little-endian pcap file")
    offset = 24
    number = 0
    while offset + 16 <= len(data):
        length = struct.unpack_from("<I", data, offset + 8)[0]
        number += 1
        yield number, data[offset + 16:offset + 16 + length]
        offset += 16 + length


def tcp_segment(frame):
    """Return (source, destination, seq, flags, payload) of an IPv4 or IPv6 TCP frame, or None."""
    if len(frame) < 14:
        return None
    ether_type = struct.unpack_from(">H", frame, 12)[0]
    start = 14
    if ether_type == 0x8100 and len(frame) >= 18:
        ether_type = struct.unpack_from(">H", frame, 16)[0]
        start = 18
    if ether_type == 0x0800 and len(frame) >= start + 20:
        header = (frame[start] & 0x0F) * 4
        end = start + struct.unpack_from(">H", frame, start + 2)[0]
        if frame[start + 9] != 6:
            return None
        source = ipaddress.ip_address(frame[start + 12:start + 16])
        destination = ipaddress.ip_address(frame[start + 16:start + 20])
        tcp = start + header
    elif ether_type == 0x86DD and len(frame) >= start + 40:
        if frame[start + 6] != 6:
            return None
        end = start + 40 + struct.unpack_from(">H", frame, start + 4)[0]
        source = ipaddress.ip_address(frame[start + 8:start + 24])
        destination = ipaddress.ip_address(frame[start + 24:start + 40])
        tcp = start + 40
    else:
        return None
    if end > len(frame) or tcp + 20 > end:
        return None
    source_port, destination_port, seq = struct.unpack_from(">HHI", frame, tcp)
    payload = frame[tcp + (frame[tcp + 12] >> 4) * 4:end]
    return (str(source), source_port), (str(destination), destination_port), seq, frame[tcp + 13], payload


def login_digests(text, digests):
    """Take the digest keys of a Login Response's data segment."""
    for pair in text.split(b"\0"):
        key, _, value = pair.partition(b"=")
        if key in (b"HeaderDigest", b"DataDigest"):
            digests[key.decode()] = value == b"CRC32C"


def walk_iscsi(path, target_port, skipped):
    """Walk every iSCSI PDU of both directions of every connection from the raw bytes, with the
    digests the Login Responses agreed, and check each header and data digest. Frames the network
    corrupted are skipped. Return the frame numbers (after editcap) whose payload lies wholly inside
    PDUs that checked, the PDU count and the problems."""
    streams = {}
    for number, frame in pcap_frames(path):
        if number in skipped:
            continue
        segment = tcp_segment(frame)
        if segment is None:
            continue
        source, destination, seq, flags, payload = segment
        if target_port not in (source[1], destination[1]):
            continue
        stream = streams.setdefault((source, destination), {"start": None, "bytes": {}, "frames": []})
        if flags & 0x02:
            stream["start"] = (seq + 1) & 0xFFFFFFFF
        if payload and stream["start"] is not None:
            offset = (seq - stream["start"]) & 0xFFFFFFFF
            for index, byte in enumerate(payload):
                stream["bytes"].setdefault(offset + index, byte)
            stream["frames"].append((offset, offset + len(payload), number))

    # The target's Login Responses name the digests of the connection in both directions
    problems = []
    checked = set()
    pdus = 0
    contiguous = {}
    for key, stream in streams.items():
        data = bytearray()
        while len(data) in stream["bytes"]:
            data.append(stream["bytes"][len(data)])
        if len(data) != len(stream["bytes"]):
            problems.append(f"{key[0][0]}:{key[0][1]} to {key[1][0]}:{key[1][1]}: stream has a gap at byte {len(data)}")
        contiguous[key] = data
    for key, data in contiguous.items():
        if key[0][1] != target_port:
            continue
        digests = {"HeaderDigest": False, "DataDigest": False}
        walk_stream(data, digests, None)
        for direction in (key, (key[1], key[0])):
            if direction not in contiguous:
                continue
            label = f"{direction[0][0]}:{direction[0][1]} to {direction[1][0]}:{direction[1][1]}"
            good_end, count, error = walk_stream(contiguous[direction], None, digests)
            pdus += count
            if error:
                problems.append(f"{label}: {error}")
            for first, last, number in streams[direction]["frames"]:
                if last <= good_end:
                    checked.add(number - sum(1 for gone in skipped if gone < number))
    return checked, pdus, problems


def walk_stream(data, login_keys, digests):
    """Walk the PDUs of one direction. With login_keys, only collect the digest keys of Login
    Responses. Return the end of the last good PDU, the PDU count and the first problem."""
    position = 0
    count = 0
    while position + 48 <= len(data):
        opcode = data[position] & 0x3F
        if opcode not in ISCSI_OPCODES:
            return position, count, f"unknown opcode 0x{opcode:02x} at stream byte {position}"
        ahs = data[position + 4] * 4
        length = int.from_bytes(data[position + 5:position + 8], "big")
        active = opcode not in LOGIN_OPCODES and digests is not None
        header_digest = 4 if active and digests["HeaderDigest"] else 0
        data_digest = 4 if active and digests["DataDigest"] and length > 0 else 0
        header_end = position + 48 + ahs
        data_start = header_end + header_digest
        padded = (length + 3) & ~3
        end = data_start + padded + data_digest
        if end > len(data):
            return position, count, f"PDU at stream byte {position} (opcode 0x{opcode:02x}) runs past the stream end"
        if login_keys is not None and opcode == 0x23:
            login_digests(bytes(data[data_start:data_start + length]), login_keys)
        if header_digest and struct.unpack_from("<I", data, header_end)[0] != crc32c(data[position:header_end]):
            return position, count, f"header digest of the PDU at stream byte {position} (opcode 0x{opcode:02x}) is wrong"
        if data_digest and struct.unpack_from("<I", data, data_start + padded)[0] != \
                crc32c(data[data_start:data_start + padded]):
            return position, count, f"data digest of the PDU at stream byte {position} (opcode 0x{opcode:02x}) is wrong"
        position = end
        count += 1
    if position != len(data):
        return position, count, f"{len(data) - position} bytes after the last whole PDU"
    return position, count, None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("pcap")
    parser.add_argument("--log", help="impairment log written by the network model")
    parser.add_argument("--allow", action="append", default=[],
                        help="TCP analysis field a test provokes on purpose")
    parser.add_argument("--allow-message", action="append", default=[],
                        help="expert message, by its start, that the dissector raises in error")
    parser.add_argument("--allow-zero-window", action="store_true",
                        help="allow zero-window, window-full and probe items")
    parser.add_argument("--allow-reset", type=int, action="append", default=[],
                        help="initiator port of a connection that the test gives up, so the block "
                             "may reset it")
    parser.add_argument("--allow-peer-reset", type=int, action="append", default=[],
                        help="initiator port of a connection that the initiator resets on purpose")
    parser.add_argument("--target-port", type=int, default=3260)
    parser.add_argument("--tshark-option", action="append", default=[],
                        help="extra tshark preference, as name:value")
    parser.add_argument("--walk-iscsi", action="store_true",
                        help="check every PDU and digest from the raw bytes, and take a malformed "
                             "iSCSI decode by tshark in a frame of checked PDUs as a dissector limit")
    args = parser.parse_args()

    tshark = shutil.which("tshark")
    if tshark is None:
        fail("tshark is not installed")
    if not os.path.exists(args.pcap):
        fail(f"no capture {args.pcap}")

    entries, removed, changed = ([], [], set())
    if args.log:
        entries, removed, changed = read_log(args.log)
    print(f"check_pcap: {len(entries)} impairments logged, {len(removed)} corrupted frames removed, "
          f"{len(changed)} frames with changed PDU bytes")
    skipped = set(removed) | changed

    # editcap renumbers the frames that follow a removed one
    changed = {number - sum(1 for gone in removed if gone < number)
               for number in changed if number not in removed}

    allowed = set(args.allow)
    if args.allow_zero_window:
        allowed.update(WINDOW_FLAGS)

    with tempfile.TemporaryDirectory() as scratch:
        path = args.pcap
        if removed:
            editcap = shutil.which("editcap")
            if editcap is None:
                fail("editcap is not installed")
            path = os.path.join(scratch, "kept.pcap")
            subprocess.run([editcap, args.pcap, path] + [str(n) for n in removed], check=True)
        frames = run_tshark(tshark, path, args.tshark_option)

    if not frames:
        fail("the capture holds no frame")
    failures = []
    explained = 0

    # Frames whose every PDU byte was walked with good digests
    walked = set()
    if args.walk_iscsi:
        walked, pdus, problems = walk_iscsi(args.pcap, args.target_port, skipped)
        print(f"check_pcap: {pdus} iSCSI PDUs walked with their digests, {len(problems)} problems")
        failures += problems
        if pdus == 0:
            failures.append("no iSCSI PDU walked")
    for layers in frames:
        number = first(layers, "frame.number")
        time_ns = int(float(first(layers, "frame.time_epoch")) * 1e9 + 0.5)
        source = first(layers, "ip.src", "ipv6.src")
        destination = first(layers, "ip.dst", "ipv6.dst")
        source_port = first(layers, "tcp.srcport")
        destination_port = first(layers, "tcp.dstport")
        connection = None
        from_target = False
        if source and source_port:
            connection = frozenset(((str(ipaddress.ip_address(source)), int(source_port)),
                                    (str(ipaddress.ip_address(destination)), int(destination_port))))
            from_target = int(source_port) == args.target_port
        label = f"frame {number}"

        # A frame whose PDU bytes the network changed may decode as anything
        if int(number) in changed:
            if any(flag in layers for flag in LOSS_FLAGS):
                explained += 1
            continue

        dissector_limit = int(number) in walked and "iscsi.opcode" in layers
        if "_ws.malformed" in layers and not dissector_limit:
            failures.append(f"{label}: malformed packet")

        # Expert items outside the TCP sequence analysis
        messages = layers.get("_ws.expert.message", [])
        severities = layers.get("_ws.expert.severity", [])
        groups = layers.get("_ws.expert.group", [])
        for message, severity, group in zip(messages, severities, groups):
            if any(message.startswith(text) for text in args.allow_message):
                continue
            if int(group) == GROUP_MALFORMED:
                if dissector_limit:
                    print(f"check_pcap: {label}: tshark reports \"{message}\" inside PDUs whose "
                          f"framing and digests checked")
                    continue
                failures.append(f"{label}: {message}")
            elif int(group) != GROUP_SEQUENCE and int(severity) >= SEVERITY_WARN:
                failures.append(f"{label}: {message}")

        # Loss items need an impairment of the same connection before them
        flags = [flag for flag in LOSS_FLAGS if flag in layers]
        if flags:
            # The capture sees every frame the block sends before any impairment, so neither a
            # gap in them nor an initiator ACK of an uncaptured one can come from the network
            never = (from_target and "tcp.analysis.lost_segment" in flags or
                     not from_target and "tcp.analysis.ack_lost_segment" in flags)
            cause = None
            if not never and connection is not None:
                for entry in entries:
                    if entry.get("connection") == connection and \
                            entry["time"] <= time_ns + 1000:
                        cause = entry
                        break
            if cause is None:
                failures.append(f"{label}: {', '.join(flags)} without an impairment to explain it")
            else:
                explained += 1

        # Items a test provokes on purpose
        for flag in WINDOW_FLAGS + OTHER_FLAGS:
            if flag in layers and flag not in allowed:
                failures.append(f"{label}: {flag} not allowed in this test")

        # A reset from the block is allowed only on a connection the test gave up, and one from
        # the initiator only where the test sends it
        is_reset = first(layers, "tcp.flags.reset") in ("1", "True")
        reset_allowed = is_reset and from_target and int(destination_port) in args.allow_reset
        if reset_allowed:
            print(f"check_pcap: {label}: reset of the given-up connection to port {destination_port}")
        if (is_reset and source_port and not from_target and
                int(source_port) in args.allow_peer_reset):
            reset_allowed = True
            print(f"check_pcap: {label}: reset from initiator port {source_port}")

        # Sequence-group warnings must come from a known analysis item
        known = any(flag in layers for flag in LOSS_FLAGS + WINDOW_FLAGS + OTHER_FLAGS)
        for message, severity, group in zip(messages, severities, groups):
            if int(group) == GROUP_SEQUENCE and int(severity) >= SEVERITY_WARN and not known:
                if reset_allowed and message.startswith("Connection reset"):
                    continue
                failures.append(f"{label}: {message}")

    print(f"check_pcap: {len(frames)} frames decoded, {explained} analysis items explained "
          f"by impairments")

    # Report how long the target took to acknowledge, from capture stamps at its own ports
    delays = ack_delays(frames, args.target_port)
    if delays:
        count = len(delays)
        slowest = delays[-1]
        print(f"check_pcap: {count} initiator segments acknowledged, ACK delay median "
              f"{delays[count // 2][0] / 1000:.1f} us, 99% {delays[(count * 99) // 100][0] / 1000:.1f} us, "
              f"longest {slowest[0] / 1000:.1f} us (frame {slowest[1]}, acknowledged by frame {slowest[2]})")
    if failures:
        for failure in failures[:50]:
            print(f"check_pcap:   {failure}")
        fail(f"{len(failures)} problems in {args.pcap}")
    print(f"check_pcap: PASS {args.pcap}")


if __name__ == "__main__":
    main()
