#!/usr/bin/env python3
"""Dissect every pcap of a test run with tshark and compare it with the testbench's expectations."""
import glob
import subprocess
import sys

FIELDS = ["frame.number", "frame.len", "eth.fcs.status", "rtag.seqno",
          "ptp.v2.messagetype", "ptp.v2.sequenceid", "udp.checksum", "_ws.malformed"]


def dissect(path):
    command = ["tshark", "-r", path, "-o", "eth.fcs:Always", "-o", "eth.check_fcs:TRUE",
               "-T", "fields", "-E", "separator=|", "-E", "occurrence=f"]
    for field in FIELDS:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed on {path}: {result.stderr.strip()}")
    return [line for line in result.stdout.splitlines() if line]


def number(text):
    return int(text, 0) if text else -1


def check(path):
    errors = []
    with open(path + ".expect") as handle:
        expected = [line.split() for line in handle if line.strip()]
    lines = dissect(path)
    if len(lines) != len(expected):
        return [f"{path}: tshark gave {len(lines)} frames, testbench wrote {len(expected)}"]
    for line, expect in zip(lines, expected):
        fields = line.split("|")
        if len(fields) != len(FIELDS):
            errors.append(f"{path}: unparsed line '{line}'")
            continue
        index, length, fcs, sequence, message, sequence_id, checksum, malformed = fields
        length_want, fcs_want, sequence_want, message_want, id_want, checksum_want = (
            int(value, 0) for value in expect)
        seen = (number(length), number(fcs), number(sequence), number(message),
                number(sequence_id), number(checksum))
        want = (length_want, fcs_want, sequence_want, message_want, id_want, checksum_want)
        # A checksum of -1 means no expectation, as for frames that are not PTP over UDP
        if checksum_want < 0:
            seen = seen[:5] + (-1,)
        # A frame of no bytes has no Ethernet header, which tshark can only call malformed
        if (malformed and length_want != 0) or seen != want:
            errors.append(f"{path} frame {index}: tshark {seen}{' malformed' if malformed else ''},"
                          f" expected {want}")
    return errors


def main():
    folder = sys.argv[1]
    paths = sorted(glob.glob(f"{folder}/*.pcap"))
    if not paths:
        print(f"pcap check: no pcap files in {folder}")
        return 1
    errors = []
    frames = 0
    for path in paths:
        try:
            errors += check(path)
        except (OSError, RuntimeError, ValueError) as error:
            errors.append(str(error))
        with open(path + ".expect") as handle:
            frames += sum(1 for line in handle if line.strip())
    for error in errors[:20]:
        print(f"pcap check: {error}")
    print(f"pcap check: {len(paths)} files, {frames} frames, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
