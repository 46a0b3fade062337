#!/usr/bin/env python3
"""Dissect every pcap of a test run with tshark and compare it with the testbench's expectations.

tshark starts slowly, so the files are joined into one pcap for a single tshark run, and its
lines are dealt back to the files by their frame counts."""
import glob
import os
import struct
import subprocess
import sys
import tempfile

FIELDS = ["frame.number", "frame.len", "eth.fcs.status", "rtag.seqno",
          "ptp.v2.messagetype", "ptp.v2.sequenceid", "udp.checksum", "_ws.malformed"]
HEADER = 24
RECORD = 16


def records(path):
    """The global header and the records of one pcap file."""
    with open(path, "rb") as handle:
        data = handle.read()
    if len(data) < HEADER:
        raise ValueError(f"{path}: no pcap header")
    frames = []
    offset = HEADER
    while offset < len(data):
        if offset + RECORD > len(data):
            raise ValueError(f"{path}: cut record header at byte {offset}")
        length = struct.unpack_from("<I", data, offset + 8)[0]
        end = offset + RECORD + length
        if end > len(data):
            raise ValueError(f"{path}: cut record at byte {offset}")
        frames.append(data[offset:end])
        offset = end
    return data[:HEADER], frames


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


def check(path, lines, expected):
    errors = []
    if len(lines) != len(expected):
        return [f"{path}: tshark gave {len(lines)} frames, testbench wrote {len(expected)}"]
    for index, (line, expect) in enumerate(zip(lines, expected), 1):
        fields = line.split("|")
        if len(fields) != len(FIELDS):
            errors.append(f"{path}: unparsed line '{line}'")
            continue
        _, length, fcs, sequence, message, sequence_id, checksum, malformed = fields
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
    expected = {}
    joined = []
    header = None
    for path in paths:
        try:
            with open(path + ".expect") as handle:
                expected[path] = [line.split() for line in handle if line.strip()]
            file_header, frames = records(path)
            if header is not None and file_header != header:
                raise ValueError(f"{path}: pcap header differs from {paths[0]}")
            header = file_header
            joined.append((path, frames))
        except (OSError, ValueError) as error:
            errors.append(str(error))
    if joined:
        with tempfile.NamedTemporaryFile(suffix=".pcap", delete=False) as handle:
            handle.write(header)
            for _, frames in joined:
                handle.write(b"".join(frames))
        try:
            lines = dissect(handle.name)
        except (OSError, RuntimeError) as error:
            errors.append(str(error))
            lines = None
        finally:
            os.unlink(handle.name)
        if lines is not None and len(lines) != sum(len(frames) for _, frames in joined):
            errors.append(f"tshark gave {len(lines)} frames for the "
                          f"{sum(len(frames) for _, frames in joined)} records of the files")
        elif lines is not None:
            start = 0
            for path, frames in joined:
                errors += check(path, lines[start:start + len(frames)], expected[path])
                start += len(frames)
    frames = sum(len(lines) for lines in expected.values())
    for error in errors[:20]:
        print(f"pcap check: {error}")
    print(f"pcap check: {len(paths)} files, {frames} frames, {len(errors)} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
