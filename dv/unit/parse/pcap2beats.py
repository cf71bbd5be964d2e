#!/usr/bin/env python3
"""Pcap to parser testbench beats."""

import struct
import sys

BEAT = 64


def frames(path):
    with open(path, "rb") as handle:
        data = handle.read()
    magic = struct.unpack("<I", data[:4])[0]
    if magic in (0xA1B2C3D4, 0xA1B23C4D):
        order = "<"
    elif magic in (0xD4C3B2A1, 0x4D3CB2A1):
        order = ">"
    else:
        raise SystemExit("pcap2beats: %s is not a pcap file" % path)
    pos = 24
    while pos < len(data):
        if pos + 16 > len(data):
            raise SystemExit("pcap2beats: %s ends inside a record header" % path)
        _, _, captured, wire = struct.unpack(order + "IIII", data[pos:pos + 16])
        pos += 16
        if captured != wire:
            raise SystemExit("pcap2beats: frame cut by the capture in %s" % path)
        yield data[pos:pos + captured]
        pos += captured


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: pcap2beats.py IN.pcap OUT.beats")
    count = 0
    beats = 0
    with open(sys.argv[2], "w") as out:
        for frame in frames(sys.argv[1]):
            if not frame:
                raise SystemExit("pcap2beats: empty frame %d" % count)
            # One line per beat: last flag, byte count, tdata with frame byte 0 lowest
            for start in range(0, len(frame), BEAT):
                chunk = frame[start:start + BEAT]
                last = int(start + BEAT >= len(frame))
                value = int.from_bytes(chunk, "little")
                out.write("%d %d %0128x\n" % (last, len(chunk), value))
                beats += 1
            count += 1
    print("pcap2beats: %s: %d frames, %d beats" % (sys.argv[1], count, beats))


if __name__ == "__main__":
    main()
