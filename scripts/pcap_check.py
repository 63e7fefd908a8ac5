#!/usr/bin/env python3
"""Decode a capture with tshark and compare every eCPRI common header with the model dump."""
import argparse
import json
import shutil
import subprocess
import sys

FIELDS = ["revision", "reserved", "cbit", "type", "size"]


def parse_int(text):
    text = text.strip()
    if text in ("True", "true"):
        return 1
    if text in ("False", "false"):
        return 0
    return int(text, 0)


def decode(capture):
    # With per-type decoding on, tshark 4.4 does not step over a vendor-specific
    # payload and reads the next header inside it, so only the common header is decoded.
    command = ["tshark", "-o", "ecpri.ecpripref.msg.decoding:FALSE", "-r", capture,
               "-T", "fields", "-E", "separator=\t",
               "-E", "occurrence=a", "-E", "aggregator=,", "-e", "frame.number"]
    for field in FIELDS:
        command += ["-e", f"ecpri.{field}"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed: {result.stderr.strip()}")
    frames = []
    for line in result.stdout.splitlines():
        columns = line.split("\t")
        if len(columns) != 1 + len(FIELDS):
            raise RuntimeError(f"unexpected tshark line: {line!r}")
        values = [column.split(",") if column else [] for column in columns[1:]]
        count = len(values[0])
        if any(len(value) != count for value in values):
            raise RuntimeError(f"frame {columns[0]}: fields decoded for differing messages")
        messages = []
        for index in range(count):
            fields = {name: parse_int(values[i][index]) for i, name in enumerate(FIELDS)}
            messages.append(fields)
        frames.append(messages)
    return frames


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("capture")
    parser.add_argument("model", help="one JSON object per frame")
    options = parser.parse_args()

    if shutil.which("tshark") is None:
        print("pcap_check: tshark is not installed")
        return 2
    try:
        decoded = decode(options.capture)
    except (RuntimeError, ValueError) as error:
        print(f"pcap_check: {error}")
        return 2
    with open(options.model) as handle:
        expected = [json.loads(line) for line in handle if line.strip()]

    errors = []
    if len(decoded) != len(expected):
        errors.append(f"{len(decoded)} frames decoded, {len(expected)} in the model dump")
    for frame, (seen, wanted) in enumerate(zip(decoded, expected)):
        messages = wanted["messages"]
        # A chain cut on purpose is compared up to the message that cuts it
        if wanted.get("broken"):
            if len(seen) < len(messages):
                errors.append(f"frame {frame}: {len(seen)} messages decoded before the cut, "
                              f"{len(messages)} expected")
            seen = seen[:len(messages)]
        elif len(seen) != len(messages):
            errors.append(f"frame {frame}: chain of {len(seen)} messages decoded, "
                          f"{len(messages)} expected")
        for index, (got, model) in enumerate(zip(seen, messages)):
            for name, key in (("revision", "revision"), ("cbit", "c"), ("type", "type"),
                              ("size", "size")):
                if got[name] != model[key]:
                    errors.append(f"frame {frame} message {index}: {name} {got[name]}, "
                                  f"expected {model[key]}")
            if got["reserved"] != 0:
                errors.append(f"frame {frame} message {index}: reserved {got['reserved']}")
    for line in errors[:20]:
        print(f"pcap_check: {line}")
    messages = sum(len(frame) for frame in decoded)
    print(f"pcap_check: {len(decoded)} frames, {messages} messages, {len(errors)} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
