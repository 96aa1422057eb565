#!/usr/bin/env python3
"""Write the stimulus pcaps of the top-level tests.

Frames carry no FCS, as on the block's ports. The last 8 bytes of every frame
are left zero for the testbench, which writes its frame tag there.
Run from anywhere: python3 dv/tests/cases/gen_pcaps.py
"""
import pathlib
import random
import struct

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import wrpcap

HERE = pathlib.Path(__file__).resolve().parent
TAG_BYTES = 8
PTP_ETHERTYPE = 0x88F7
PTP_SYNC, PTP_DELAY_REQ, PTP_PDELAY_REQ, PTP_FOLLOW_UP = 0, 1, 2, 8


def ptp_message(message_type, correction, sequence, rng):
    """A 44-byte IEEE 1588 common header and body (gPTP, transportSpecific 1)."""
    header = struct.pack(
        ">BBHBBHq4s10sHBb",
        0x10 | message_type,   # transportSpecific 1, messageType
        0x02,                  # versionPTP 2
        44,                    # messageLength
        0,                     # domainNumber
        0,                     # minorSdoId
        0x0008 if message_type == PTP_SYNC else 0x0000,  # flags
        correction,            # correctionField, 2^-16 ns
        b"\x00" * 4,           # messageTypeSpecific
        bytes(rng.getrandbits(8) for _ in range(10)),  # sourcePortIdentity
        sequence,
        0x00 if message_type == PTP_SYNC else 0x05,    # controlField
        -3,                    # logMessageInterval
    )
    origin = struct.pack(">HII", 0, rng.getrandbits(32), rng.getrandbits(30))
    return header + origin


def finish(frame, length=None):
    """Pad to length (port bytes, at least 60) and leave room for the tag."""
    data = bytes(frame)
    if length is None:
        length = max(60, len(data) + TAG_BYTES)
    data = data + bytes(max(0, length - TAG_BYTES - len(data)))
    return Ether(data[: length - TAG_BYTES] + bytes(TAG_BYTES))


def stream_frame(index, length, rng):
    da = "02:00:5e:a0:00:%02x" % index
    frame = Ether(dst=da, src="02:00:00:00:00:aa") / Dot1Q(prio=7, vlan=100 + index, type=0x88B5)
    return finish(frame / Raw(bytes(rng.getrandbits(8) for _ in range(16))), length)


def e2r_mix(rng):
    frames = []
    sizes = [60, 61, 64, 65, 127, 128, 256, 511, 1000, 1514, 1518, 2000, 4000, 9000, 9212]
    for length in sizes:
        frames.append(stream_frame(rng.randrange(16), length, rng))
        payload = bytes(rng.getrandbits(8) for _ in range(32))
        ip = Ether(dst="02:00:00:00:00:%02x" % rng.randrange(256), src="02:00:00:00:00:bb") / IP(
            src="10.0.0.1", dst="10.0.0.2") / UDP(sport=319, dport=5000) / Raw(payload)
        frames.append(finish(ip, length))
        tagged = Ether(dst="02:00:00:00:01:%02x" % rng.randrange(256), src="02:00:00:00:00:cc") / Dot1Q(
            prio=rng.randrange(8), vlan=rng.randrange(1, 4095)) / IPv6() / UDP() / Raw(payload)
        frames.append(finish(tagged, length))
    frames.append(finish(Ether(dst="ff:ff:ff:ff:ff:ff", src="02:00:00:00:00:dd") / ARP()))
    for message_type in (PTP_SYNC, PTP_FOLLOW_UP, PTP_DELAY_REQ):
        body = ptp_message(message_type, rng.getrandbits(40), rng.getrandbits(16), rng)
        frames.append(finish(Ether(dst="01:80:c2:00:00:0e", src="02:00:00:00:00:ee", type=PTP_ETHERTYPE) / Raw(body)))
        frames.append(finish(Ether(dst="01:80:c2:00:00:0e", src="02:00:00:00:00:ee") / Dot1Q(prio=6, vlan=7,
                             type=PTP_ETHERTYPE) / Raw(body)))
    # runts and an oversize frame: dropped by the block
    frames.append(Ether(bytes(Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02", type=0x88B5)) + bytes(45)))
    frames.append(Ether(bytes(Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02", type=0x88B5)) + bytes(20)))
    frames.append(finish(Ether(dst="02:00:00:00:00:01", src="02:00:00:00:00:02", type=0x88B5), 9213))
    return frames


def ptp_sync(rng):
    frames = []
    corrections = [0, 1, -1, 0x7FFF_FFFF_FFFF, -(1 << 40), (1 << 62) - 1, 0x1234_5678_9ABC, -0x10000]
    for number, correction in enumerate(corrections):
        for tagged in (False, True):
            for message_type in (PTP_SYNC, PTP_FOLLOW_UP, PTP_PDELAY_REQ):
                body = ptp_message(message_type, correction, number, rng)
                frame = Ether(dst="01:80:c2:00:00:0e", src="02:00:00:00:00:ee")
                if tagged:
                    frame = frame / Dot1Q(prio=rng.randrange(8), vlan=rng.randrange(1, 4095), type=PTP_ETHERTYPE)
                else:
                    frame.type = PTP_ETHERTYPE
                frames.append(finish(frame / Raw(body)))
    return frames


def write(name, frames):
    for number, frame in enumerate(frames):
        frame.time = number * 1e-6
    wrpcap(str(HERE / name), frames)


def main():
    write("e2r_mix.pcap", e2r_mix(random.Random(2026)))
    write("ptp_sync.pcap", ptp_sync(random.Random(1588)))


if __name__ == "__main__":
    main()
