#!/usr/bin/env python3
"""Frames and expected messages for the rft_rx netlist test."""
import random
import sys

INCR_PORT = 5000
SRC_IP = 0x0A000001
DST_IP = 0xEF010001


def checksum(data):
    if len(data) % 2:
        data = data + b"\0"
    total = sum(int.from_bytes(data[i:i + 2], "big") for i in range(0, len(data), 2))
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


def message(op, side, end_of_event, level, instrument, seq, price, quantity):
    fields = bytes([op, (side << 1) | end_of_event, level, 0])
    fields += instrument.to_bytes(2, "big") + bytes(2)
    fields += seq.to_bytes(4, "big") + price.to_bytes(4, "big") + quantity.to_bytes(4, "big")
    return fields + bytes(12)


def frame(payload, vlan):
    mac = bytes(range(1, 7)) + bytes(range(0x20, 0x26))
    if vlan:
        mac += bytes([0x81, 0x00, 0x00, 0x64])
    mac += bytes([0x08, 0x00])
    udp_length = 8 + len(payload)
    ip = bytearray([0x45, 0, 0, 0, 0x12, 0x34, 0x40, 0x00, 64, 17, 0, 0])
    ip[2:4] = (20 + udp_length).to_bytes(2, "big")
    ip += SRC_IP.to_bytes(4, "big") + DST_IP.to_bytes(4, "big")
    ip[10:12] = checksum(bytes(ip)).to_bytes(2, "big")
    udp = bytearray((40000).to_bytes(2, "big") + INCR_PORT.to_bytes(2, "big"))
    udp += udp_length.to_bytes(2, "big") + bytes(2)
    pseudo = SRC_IP.to_bytes(4, "big") + DST_IP.to_bytes(4, "big") + bytes([0, 17])
    pseudo += udp_length.to_bytes(2, "big")
    udp_sum = checksum(pseudo + bytes(udp) + payload) or 0xFFFF
    udp[6:8] = udp_sum.to_bytes(2, "big")
    return mac + bytes(ip) + bytes(udp) + payload


def main():
    out_dir = sys.argv[1]
    rng = random.Random(7)
    beats = []
    expected = []
    seq = 1
    for index in range(12):
        payload = b""
        count = rng.randint(1, 6)
        for position in range(count):
            fields = dict(op=rng.randint(1, 3), side=rng.randint(0, 1),
                          end_of_event=int(position == count - 1), level=rng.randint(0, 9),
                          instrument=rng.randint(0, 255), seq=seq,
                          price=rng.getrandbits(32), quantity=rng.getrandbits(32))
            seq += 1
            payload += message(**fields)
            expected.append(fields)
        data = frame(payload, vlan=index % 3 == 2)
        count = (len(data) + 7) // 8
        for beat in range(count):
            chunk = data[8 * beat:8 * beat + 8]
            keep = (1 << len(chunk)) - 1
            word = int.from_bytes(chunk, "little")
            beats.append(f"1 {int(beat == count - 1)} {keep:02x} {word:016x}")
        beats.extend(["0 0 00 0000000000000000"] * rng.randint(2, 12))
    with open(f"{out_dir}/beats.txt", "w") as handle:
        handle.write("\n".join(beats) + "\n")
    with open(f"{out_dir}/expected.txt", "w") as handle:
        for fields in expected:
            handle.write("{op} {end_of_event} {side} {level:x} {instrument:04x} {seq:08x} "
                         "{price:08x} {quantity:08x}\n".format(**fields))


if __name__ == "__main__":
    main()
