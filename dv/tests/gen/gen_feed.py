#!/usr/bin/env python3
import argparse
import random
import sys
from decimal import Decimal
from pathlib import Path

from scapy.layers.inet import IP, UDP, IPOption_NOP, IPOption_Router_Alert
from scapy.layers.l2 import ARP, Dot1Q, Ether
from scapy.packet import Raw
from scapy.utils import PcapWriter

BEAT_NS = Decimal("2.56")
PORTS = 4

# Type codes shared by both layouts
CODE_QUOTE2 = ord("Q")
CODE_QUOTE1 = ord("O")
CODE_CLEAR = ord("C")
CODE_HALT = ord("H")
CODE_IGNORE = ord("X")
CODE_UNKNOWN = ord("Z")

# Type-table actions, as in the package
ACTION_IGNORE = 0
ACTION_QUOTE2 = 1
ACTION_QUOTE1 = 2
ACTION_CLEAR = 3
ACTION_HALT = 4

ARB_FIRST = 0
ARB_A_ONLY = 1


# LAYOUT TEMPLATES

class Template:
    def __init__(self, number, little, header, seq, count, session, length, adjust,
                 msg_type, key, side, bid_code, bid_price, bid_size, ask_price, ask_size,
                 halt, scale, msg_bytes):
        self.number = number
        self.little = little
        self.header = header
        self.seq = seq
        self.count = count
        self.session = session
        self.length = length
        self.adjust = adjust
        self.msg_type = msg_type
        self.key = key
        self.side = side
        self.bid_code = bid_code
        self.bid_price = bid_price
        self.bid_size = bid_size
        self.ask_price = ask_price
        self.ask_size = ask_size
        self.halt = halt
        self.scale = scale
        self.msg_bytes = msg_bytes

    def put(self, buffer, field, value):
        offset, width = field
        order = "little" if self.little else "big"
        buffer[offset:offset + width] = (value & ((1 << (8 * width)) - 1)).to_bytes(width, order)

    def header_bytes(self, session, seq, count):
        buffer = bytearray(self.header)
        self.put(buffer, self.seq, seq)
        self.put(buffer, self.count, count)
        if isinstance(session, bytes):
            buffer[0:len(session)] = session
        else:
            self.put(buffer, self.session, session)
        return bytes(buffer)

    def message_bytes(self, message):
        total = message.get("bytes", self.msg_bytes)
        buffer = bytearray(total)
        self.put(buffer, self.length, total - self.adjust)
        buffer[self.msg_type[0]] = message["code"]
        key = message["key"]
        if isinstance(key, bytes):
            buffer[self.key[0]:self.key[0] + len(key)] = key
        else:
            self.put(buffer, self.key, key)
        ask_code = ord("S") if self.bid_code == ord("B") else self.bid_code ^ 1
        buffer[self.side[0]] = self.bid_code if message.get("side", "B") == "B" else ask_code
        self.put(buffer, self.bid_price, message.get("bid_price", 0))
        self.put(buffer, self.bid_size, message.get("bid_size", 0))
        self.put(buffer, self.ask_price, message.get("ask_price", 0))
        self.put(buffer, self.ask_size, message.get("ask_size", 0))
        buffer[self.halt[0]] = message.get("halt", 0)
        return bytes(buffer)

    def cfg_line(self):
        fields = [self.number, int(self.little), self.header, *self.seq, *self.count, *self.session,
                  *self.length, self.adjust, self.msg_type[0], *self.key, self.side[0], self.bid_code,
                  *self.bid_price, *self.bid_size, *self.ask_price, *self.ask_size, *self.halt,
                  self.scale]
        return "template " + " ".join(str(value) for value in fields)


# MoldUDP64-like: 10-byte session (the low 8 bytes are compared), 8-byte sequence, 2-byte count
MOLD = Template(number=0, little=False, header=20, seq=(10, 8), count=(18, 2), session=(2, 8),
                length=(0, 2), adjust=2, msg_type=(2, 1), key=(3, 2), side=(5, 1),
                bid_code=ord("B"), bid_price=(6, 4), bid_size=(10, 4), ask_price=(14, 4),
                ask_size=(18, 4), halt=(22, 1), scale=2, msg_bytes=24)

# Little-endian layout with a 4-byte sequence and an 8-byte ticker
COMPACT = Template(number=1, little=True, header=8, seq=(0, 4), count=(4, 2), session=(6, 2),
                   length=(0, 2), adjust=0, msg_type=(2, 1), key=(3, 8), side=(11, 1),
                   bid_code=0, bid_price=(12, 4), bid_size=(16, 4), ask_price=(20, 4),
                   ask_size=(24, 4), halt=(28, 1), scale=0, msg_bytes=32)

TEMPLATES = {0: MOLD, 1: COMPACT}

TYPE_TABLE = {CODE_QUOTE2: ACTION_QUOTE2, CODE_QUOTE1: ACTION_QUOTE1, CODE_CLEAR: ACTION_CLEAR,
              CODE_HALT: ACTION_HALT, CODE_IGNORE: ACTION_IGNORE, CODE_UNKNOWN: ACTION_IGNORE}


def group_address(channel, line):
    return (239 << 24) | ((1 + line) << 16) | channel


# Match-table hash: bit i of hash s is the parity of the 48-bit key ANDed with MATCH_MASKS[s][i]
MATCH_MASKS = ((0xb4f05bf05b25, 0xeef589167314, 0xe124dce825d7, 0x9c1e6f1eb3a5, 0x25eaefb5f6b8,
                0xc17367ccb7cc),
               (0xb5c641026483, 0x783b0c7def51, 0x5350dd8a2a7b, 0x4ee789b77a30, 0x1b73d526005b,
                0xd7ec3544fb14))


def match_hash(key, masks):
    return sum((bin(key & mask).count("1") & 1) << bit for bit, mask in enumerate(masks))


def match_keys_fit(base, half=64, stash=8):
    # A key goes to the candidate row with more free slots, the first on a tie, else the stash
    used = {}
    stashed = 0
    for channel in range(64):
        for line in range(2):
            key = (group_address(channel, line) << 16) | (base + 1000 * line + channel)
            rows = (match_hash(key, MATCH_MASKS[0]), half + match_hash(key, MATCH_MASKS[1]))
            free = [2 - used.get(row, 0) for row in rows]
            if max(free) == 0:
                stashed += 1
                if stashed > stash:
                    return False
                continue
            row = rows[0] if free[0] >= free[1] else rows[1]
            used[row] = used.get(row, 0) + 1
    return True


# UDP ports start where every key of 64 channels on two lines fits the match table
PORT_BASE = next(base for base in range(30000, 31000) if match_keys_fit(base))


def group_port(channel, line):
    return PORT_BASE + 1000 * line + channel


def ticker_of(instrument):
    return b"T%07d" % instrument


def session_of(template, number):
    if template is MOLD:
        return b"HFHSESS%03d" % number
    return number


# CHANNEL FEED

class Channel:
    def __init__(self, number, template=MOLD, venue=None, mode=ARB_FIRST, replay=0, every=1,
                 window=4000, cap=16, timeout=0, enable=1, keys=None, seed=1):
        self.number = number
        self.template = template
        self.venue = number % 8 if venue is None else venue
        self.mode = mode
        self.replay = replay
        self.every = every
        self.window = window
        self.cap = cap
        self.timeout = timeout
        self.enable = enable
        self.keys = list(keys) if keys is not None else list(range(16))
        self.rng = random.Random(seed * 7919 + number)
        self.session = 1
        self.sessions = {1: {}}
        self.next_seq = {1: 1}
        self.mid = {}

    def new_session(self, start_seq=1):
        self.session += 1
        self.sessions[self.session] = {}
        self.next_seq[self.session] = start_seq

    def key_bytes(self, instrument):
        return ticker_of(instrument) if self.template is COMPACT else instrument

    def random_message(self, mix="mixed"):
        rng = self.rng
        instrument = rng.choice(self.keys)
        mid = self.mid.setdefault(instrument, rng.randint(2000, 6000))
        tick = rng.randint(-2, 2)
        roll = rng.random()
        if mix == "quotes":
            roll = 0.0 if roll < 0.8 else roll
        message = {"key": self.key_bytes(instrument)}
        if roll < 0.55:
            message.update(code=CODE_QUOTE2, bid_price=mid - 2 + tick, bid_size=rng.randint(1, 900),
                           ask_price=mid + 2 + rng.randint(-2, 2), ask_size=rng.randint(1, 900))
        elif roll < 0.8:
            side = rng.choice("BS")
            price = mid - 2 + tick if side == "B" else mid + 2 + tick
            message.update(code=CODE_QUOTE1, side=side, bid_price=price, bid_size=rng.randint(1, 900))
        elif roll < 0.88:
            message.update(code=CODE_CLEAR, side=rng.choice("BS"))
        elif roll < 0.93:
            message.update(code=CODE_HALT, halt=rng.randint(0, 1))
        elif roll < 0.97:
            message.update(code=CODE_IGNORE)
            if self.template is COMPACT:
                message["bytes"] = 80
        else:
            message.update(code=CODE_UNKNOWN)
        if rng.random() < 0.1:
            self.mid[instrument] = mid + rng.choice((-1, 1))
        return message

    def add(self, messages):
        seq = self.next_seq[self.session]
        for message in messages:
            self.sessions[self.session][seq] = message
            seq += 1
        self.next_seq[self.session] = seq
        return seq

    def add_random(self, count, mix="mixed"):
        return self.add([self.random_message(mix) for _ in range(count)])

    def payload(self, lo, hi, session=None):
        session = self.session if session is None else session
        messages = self.sessions[session]
        body = b"".join(self.template.message_bytes(messages[seq]) for seq in range(lo, hi))
        return self.template.header_bytes(session_of(self.template, session), lo, hi - lo) + body

    def cfg_line(self):
        a_addr, b_addr = group_address(self.number, 0), group_address(self.number, 1)
        fields = [self.number, self.enable, self.mode, self.template.number, self.venue,
                  int(self.template is COMPACT), self.replay, self.every, self.window, self.cap,
                  self.timeout]
        return ("channel " + " ".join(str(value) for value in fields) +
                f" {a_addr:08x} {group_port(self.number, 0)} {b_addr:08x} {group_port(self.number, 1)}")


def split_range(lo, hi, rng, smallest, largest):
    ranges = []
    while lo < hi:
        size = min(hi - lo, rng.randint(smallest, largest))
        ranges.append((lo, lo + size))
        lo += size
    return ranges


# FRAMES AND PORTS

class Frame:
    def __init__(self, port, earliest_ns, data, hold=0, note=""):
        self.port = port
        self.earliest_ns = Decimal(earliest_ns)
        self.data = data
        self.hold = hold
        self.note = note
        self.marks = []
        self.time_ns = None


def udp_frame(channel, line, payload, vlan=None, options=False, ident=0):
    address = group_address(channel, line)
    dotted = ".".join(str((address >> shift) & 255) for shift in (24, 16, 8, 0))
    mac = "01:00:5e:%02x:%02x:%02x" % ((address >> 16) & 0x7F, (address >> 8) & 255, address & 255)
    ip_options = [IPOption_Router_Alert(), IPOption_NOP(), IPOption_NOP(), IPOption_NOP(),
                  IPOption_NOP()] if options else []
    ether = Ether(dst=mac, src="02:00:00:00:%02x:%02x" % (line, channel))
    inner = (IP(src="10.%d.0.%d" % (line, channel + 1), dst=dotted, ttl=8, id=ident & 0xFFFF,
                options=ip_options) /
             UDP(sport=40000 + channel, dport=group_port(channel, line)) / Raw(payload))
    frame = bytes(ether / Dot1Q(vlan=vlan) / inner) if vlan is not None else bytes(ether / inner)
    # the MAC pads short frames to 60 bytes before the FCS
    return frame + bytes(max(0, 60 - len(frame)))


class Case:
    def __init__(self, name, out):
        self.name = name
        self.out = Path(out)
        self.channels = {}
        self.frames = {port: [] for port in range(PORTS)}
        self.lines = []
        self.ident = 0
        self.pending_marks = []
        self.archived = []

    def channel(self, number, **kwargs):
        channel = Channel(number, **kwargs)
        self.channels[number] = channel
        return channel

    def send(self, port, channel, line, lo, hi, at_ns, session=None, vlan=None, options=False,
             hold=0):
        self.ident += 1
        payload = channel.payload(lo, hi, session)
        data = udp_frame(channel.number, line, payload, vlan, options, self.ident)
        note = f"{channel.number} {line} {lo} {hi}"
        self.frames[port].append(Frame(port, at_ns, data, hold, note))

    def archive(self, channel, lo, hi, session=None):
        # packets that no line delivers, written so that replays can be built from them
        self.ident += 1
        data = udp_frame(channel.number, 0, channel.payload(lo, hi, session), ident=self.ident)
        self.archived.append(Frame(0, 0, data))

    def mark(self, port, label, value):
        # the next frame sent on the port carries the mark
        self.pending_marks.append((port, len(self.frames[port]), label, value))

    def raw(self, port, at_ns, data, note="other"):
        self.frames[port].append(Frame(port, at_ns, data, 0, note))

    def schedule(self, port, gap_ratio=Decimal(0)):
        # Frames leave back to back once their earliest time has passed
        cursor = Decimal(0)
        frames = sorted(self.frames[port], key=lambda frame: frame.earliest_ns)
        for frame in frames:
            start = max(cursor, frame.earliest_ns)
            beat = (start / BEAT_NS).to_integral_value(rounding="ROUND_CEILING")
            frame.time_ns = (beat * BEAT_NS).to_integral_value(rounding="ROUND_FLOOR")
            beats = (len(frame.data) + 7) // 8
            cursor = (beat + beats + int(beats * gap_ratio)) * BEAT_NS
        self.frames[port] = frames

    def write(self, gap_ratio=Decimal(0)):
        self.out.mkdir(parents=True, exist_ok=True)
        for port, index, label, value in self.pending_marks:
            self.frames[port][index].marks.append((label, value))
        lines = [f"# case {self.name}"]
        used = sorted({channel.template.number for channel in self.channels.values()})
        for number in used:
            lines.append(TEMPLATES[number].cfg_line())
            for code, action in sorted(TYPE_TABLE.items()):
                lines.append(f"type {number} {code} {action}")
        for channel in sorted(self.channels.values(), key=lambda item: item.number):
            lines.append(channel.cfg_line())
            for instrument in channel.keys:
                if channel.template is COMPACT:
                    lines.append(f"ticker {channel.venue} {ticker_of(instrument).hex()} {instrument}")
                else:
                    lines.append(f"map {channel.venue} {instrument} {instrument}")
        lines = list(dict.fromkeys(lines))
        for port in range(PORTS):
            if not self.frames[port]:
                continue
            self.schedule(port, gap_ratio)
            name = f"{self.name}_p{port}.pcap"
            writer = PcapWriter(str(self.out / name), nano=True, linktype=1, sync=False)
            for frame in self.frames[port]:
                packet = Ether(frame.data)
                packet.time = frame.time_ns / Decimal(10 ** 9)
                writer.write(packet)
            writer.close()
            lines.append(f"port {port} {name}")
            for index, frame in enumerate(self.frames[port]):
                if frame.hold:
                    lines.append(f"hold {port} {index}")
                for label, value in frame.marks:
                    lines.append(f"mark {port} {index} {label} {value}")
        if self.archived:
            name = f"{self.name}_archive.pcap"
            writer = PcapWriter(str(self.out / name), nano=True, linktype=1, sync=False)
            for frame in self.archived:
                packet = Ether(frame.data)
                packet.time = Decimal(0)
                writer.write(packet)
            writer.close()
            lines.append(f"archive {name}")
        lines.extend(self.lines)
        (self.out / f"{self.name}.cfg").write_text("\n".join(lines) + "\n")


def stream(case, port, channel, line, ranges, start_ns, step_ns, rng=None, vlan_every=0,
           options_every=0, skew_ns=0, session=None):
    at = Decimal(start_ns)
    for index, (lo, hi) in enumerate(ranges):
        vlan = 100 + channel.number if vlan_every and index % vlan_every == 0 else None
        options = bool(options_every) and index % options_every == 1
        jitter = Decimal(rng.randint(0, 40)) if rng else Decimal(0)
        case.send(port, channel, line, lo, hi, at + Decimal(skew_ns) + jitter, session, vlan, options)
        at += Decimal(step_ns)
    return at


# A heartbeat starts each channel's first session, whose epoch flip starts a sweep pass. Traffic
# that must see gaps flip rather than merge begins after that pass.
WARMUP_NS = 36000


def warmup(case, channel, a_port, b_port):
    case.send(a_port, channel, 0, 1, 1, 50 + 20 * channel.number)
    case.send(b_port, channel, 1, 1, 1, 60 + 20 * channel.number)


# DIRECTED CASES

def case_one_port(out, seed):
    case = Case("one_port", out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, mode=ARB_A_ONLY, keys=range(12), window=3000, seed=seed)
        channel.add([{"code": CODE_QUOTE2, "key": key, "bid_price": 1000 + key, "bid_size": 10,
                      "ask_price": 1004 + key, "ask_size": 20} for key in range(12)])
        channel.add_random(48)
        if number == 1:
            channel.add([{"code": CODE_QUOTE2, "key": 3, "bid_price": 0xFFFFFFF0, "bid_size": 5,
                          "ask_price": 0xFFFFFFF8, "ask_size": 5},
                         {"code": CODE_QUOTE1, "key": 4, "side": "B", "bid_price": 999,
                          "bid_size": 0x7FFFFFFF}])
        end = channel.add_random(8)
        ranges = split_range(1, end, rng, 1, 8) + [(end, end)]
        stream(case, 0, channel, 0, ranges, 200 + 97 * number, 400, rng, vlan_every=2,
               options_every=3)
    unknown = Channel(40, keys=range(2))
    unknown.add_random(3)
    case.send(0, unknown, 0, 1, 4, 900)
    case.raw(0, 1500, bytes(Ether(dst="ff:ff:ff:ff:ff:ff", src="02:00:00:00:00:99") /
                            ARP(pdst="10.0.0.9")))
    case.write()


def case_four_ports_ab(out, seed):
    case = Case("four_ports_ab", out)
    rng = random.Random(seed)
    for number in range(64):
        group = number // 8
        template = COMPACT if number >= 56 else MOLD
        channel = case.channel(number, template=template, keys=range(16 * group, 16 * group + 16),
                               seed=seed)
        end = channel.add_random(24)
        ranges = split_range(1, end, rng, 2, 7) + [(end, end)]
        base = 1 if number < 32 else 3
        start = 100 + 61 * (number % 32)
        skew = rng.randint(-800, 1500)
        stream(case, base - 1, channel, 0, ranges, start, 350, vlan_every=3 if number % 2 else 0,
               options_every=4)
        stream(case, base, channel, 1, ranges, start, 350, skew_ns=max(skew, -start),
               vlan_every=3 if number % 2 == 0 else 0, options_every=5)
    case.write()


def case_ab_overlap(out, seed):
    case = Case("ab_overlap", out)
    rng = random.Random(seed)
    for number in range(8):
        channel = case.channel(number, keys=range(24), window=5000, seed=seed)
        end = channel.add_random(72)
        a_ranges = split_range(1, end, rng, 3, 9) + [(end, end)]
        b_ranges = split_range(1, end, rng, 2, 11) + [(end, end)]
        start = 150 + 83 * number
        if number < 2:
            # A loses one packet and B lags, so A's later packets wait behind the hole
            a_ranges.pop(3)
            stream(case, 0, channel, 0, a_ranges, start, 300)
            stream(case, 1, channel, 1, b_ranges, start + 1800, 300)
        else:
            at = Decimal(start)
            for lo, hi in a_ranges:
                case.send(0, channel, 0, lo, hi, at + rng.randint(0, 500))
                at += 300
            at = Decimal(start)
            for lo, hi in b_ranges:
                case.send(1, channel, 1, lo, hi, at + rng.randint(0, 500), vlan=7)
                at += 300
    case.write()


def case_fill_expiry(out, seed):
    case = Case("fill_expiry", out)
    channels = [case.channel(number, keys=range(8), window=1000, seed=seed) for number in range(16)]
    for channel in channels:
        channel.add_random(32, "quotes")
    for trial in range(32):
        channel = channels[trial % 16]
        base = 1 + 16 * (trial // 16)
        start = 300 + 2600 * trial
        case.send(0, channel, 0, base, base + 4, start)
        case.mark(0, "hole", trial)
        case.send(0, channel, 0, base + 8, base + 12, start + 300)
        case.mark(1, "fill", trial)
        case.send(1, channel, 1, base + 4, base + 8, start + 300, hold=1)
        case.send(0, channel, 0, base + 12, base + 16, start + 2300)
        case.send(1, channel, 1, base + 12, base + 16, start + 2350)
    for channel in channels:
        case.send(0, channel, 0, 33, 33, 300 + 2600 * 32 + 30 * channel.number)
    case.write()


def case_fill_rehole(out, seed):
    case = Case("fill_rehole", out)
    channels = [case.channel(number, keys=range(8), window=1000, seed=seed) for number in range(16)]
    for channel in channels:
        channel.add_random(24, "quotes")
    for trial in range(16):
        channel = channels[trial]
        start = 300 + 4000 * trial
        case.send(0, channel, 0, 1, 5, start)
        case.mark(0, "hole", trial)
        case.send(0, channel, 0, 9, 13, start + 300)
        # a second break behind the hole opens a new hole when the fill reaches the buffered run
        case.send(0, channel, 0, 17, 21, start + 300)
        case.mark(1, "fill", trial)
        case.send(1, channel, 1, 5, 9, start + 300, hold=1)
    for channel in channels:
        case.send(0, channel, 0, 21, 25, 300 + 4000 * 16 + 30 * channel.number)
    case.write()


def case_gap_replay_off(out, seed):
    case = Case("gap_replay_off", out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, keys=range(16), window=600, seed=seed)
        channel.add([{"code": CODE_QUOTE2, "key": key, "bid_price": 3000 + key + number,
                      "bid_size": 10 + number, "ask_price": 3010 + key, "ask_size": 30}
                     for key in range(16)])
        channel.add_random(40, "quotes")
        # one-sided refreshes after the hole leave the other side stale
        channel.add([{"code": CODE_QUOTE1, "key": key, "side": "B", "bid_price": 3001 + key,
                      "bid_size": 7} for key in range(0, 16, 3)])
        end = channel.add_random(40, "quotes")
        ranges = split_range(1, end, rng, 3, 6) + [(end, end)]
        # channel 1 loses a second packet while the pass of its first gap runs
        lost = {6} if number != 1 else {6, 9}
        kept = [item for index, item in enumerate(ranges) if index not in lost]
        for index in sorted(lost):
            case.archive(channel, *ranges[index])
        warmup(case, channel, 0, 1)
        start = WARMUP_NS + 113 * number
        step = 500 if number != 1 else 4000
        stream(case, 0, channel, 0, kept, start, step)
        stream(case, 1, channel, 1, kept, start + 250, step)
    case.write()


def case_venue_clear(out, seed):
    case = Case("venue_clear", out)
    channels = [case.channel(number, mode=ARB_A_ONLY, keys=range(2), seed=seed) for number in range(8)]
    for number, channel in enumerate(channels):
        best = 5000 if number == 3 else 4990 + number
        channel.add([{"code": CODE_QUOTE2, "key": key, "bid_price": best, "bid_size": 100 + number,
                      "ask_price": 5010 - (number == 5), "ask_size": 50} for key in range(2)])
    for round_number in range(4):
        for number, channel in enumerate(channels):
            burst = []
            for index in range(8):
                key = index % 2
                if number == 3 and index == 2 + round_number:
                    burst.append({"code": CODE_CLEAR, "key": key, "side": "B"})
                elif number == 3 and index == 5:
                    burst.append({"code": CODE_QUOTE1, "key": key, "side": "B",
                                  "bid_price": 5001 + round_number, "bid_size": 9})
                elif number == 5 and index == round_number:
                    burst.append({"code": CODE_HALT, "key": key, "halt": 1 - round_number % 2})
                else:
                    burst.append({"code": CODE_QUOTE2, "key": key,
                                  "bid_price": 4995 + (index + number) % 6, "bid_size": 10 + index,
                                  "ask_price": 5000 + (index * number) % 7, "ask_size": 5 + number})
            channel.add(burst)
    for number, channel in enumerate(channels):
        port = number // 2
        end = channel.next_seq[1]
        ranges = [(1, 3)] + [(3 + 8 * index, 11 + 8 * index) for index in range(4)] + [(end, end)]
        at = Decimal(300 + 40 * (number % 2))
        for lo, hi in ranges:
            case.send(port, channel, 0, lo, hi, at)
            at += 700
    case.write()


def case_fcs(out, seed):
    case = Case("fcs", out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, keys=range(16), window=6000, seed=seed)
        end = channel.add_random(150, "quotes")
        ranges = split_range(1, end, rng, 20, 30) + [(end, end)]
        start = 200 + 150 * number
        stream(case, 0, channel, 0, ranges, start, 900)
        stream(case, 1, channel, 1, ranges, start + 1500, 900)
    case.write()


def case_resets(out, seed):
    case = Case("resets", out)
    rng = random.Random(seed)
    for number in range(16):
        channel = case.channel(number, keys=range(32), window=6000, seed=seed)
        end = channel.add_random(120, "quotes")
        ranges = split_range(1, end, rng, 4, 10) + [(end, end)]
        a_port, b_port = number // 8, 2 + number // 8
        start = 200 + 37 * number
        stream(case, a_port, channel, 0, ranges, start, 1400, vlan_every=5)
        stream(case, b_port, channel, 1, ranges, start + 700, 1400, options_every=4)
    case.write()


def case_session_skew(out, seed):
    case = Case("session_skew", out)
    rng = random.Random(seed)
    lag = 20000
    for number in range(4):
        channel = case.channel(number, keys=range(16), window=3000, seed=seed)
        first_end = channel.add_random(40, "quotes")
        channel.new_session(1)
        second_end = channel.add_random(40, "quotes")
        channel.new_session(1)
        third_end = channel.add_random(30, "quotes")
        plan = [(1, split_range(1, first_end, rng, 3, 8)),
                (2, split_range(1, second_end, rng, 3, 8)),
                (3, split_range(1, third_end, rng, 3, 8) + [(third_end, third_end)])]
        start = 200 + 131 * number
        for line, port, offset in ((0, 0, 0), (1, 1, lag)):
            at = Decimal(start + offset)
            for session, ranges in plan:
                for lo, hi in ranges:
                    case.send(port, channel, line, lo, hi, at, session=session)
                    at += 500
                if session == 2 and line == 0:
                    # A runs ahead into the third session well after B has moved to the second
                    at += lag + 8000
    case.write()


def case_replay_epoch(out, seed):
    case = Case("replay_epoch", out)
    rng = random.Random(seed)
    for number in range(12):
        channel = case.channel(number, keys=range(8), replay=1, window=500, seed=seed)
        channel.add_random(39, "quotes")
        channel.add([{"code": CODE_QUOTE1, "key": 0, "side": "B", "bid_price": 4444,
                      "bid_size": 44} if seq == 43 else
                     {"code": CODE_QUOTE2, "key": 1 + seq % 7, "bid_price": 4000 + seq,
                      "bid_size": 3, "ask_price": 4100 + seq, "ask_size": 4}
                     for seq in range(40, 50)])
        channel.add_random(20, "quotes")
        channel.add([{"code": CODE_QUOTE1, "key": 0, "side": "B", "bid_price": 4150,
                      "bid_size": 15}])
        end = channel.add_random(30, "quotes")
        case.archive(channel, 40, 50)
        case.archive(channel, 71, 80)
        first = split_range(1, 40, rng, 5, 9)
        after_first_gap = split_range(50, 60, rng, 5, 9)
        refresh = split_range(60, 71, rng, 5, 9)
        after_second_gap = split_range(80, end, rng, 5, 9) + [(end, end)]
        warmup(case, channel, 0, 1)
        start = WARMUP_NS + 2700 * number
        for line, port, skew in ((0, 0, 0), (1, 1, 200)):
            stream(case, port, channel, line, first, start + skew, 120)
            stream(case, port, channel, line, after_first_gap, start + 1500 + skew, 120)
            # the pass of the first gap has ended before 70 refreshes key 0 and the second hole opens
            stream(case, port, channel, line, refresh, start + 45000 + skew, 120)
            if line == 0:
                case.mark(port, "second_hole", number)
            stream(case, port, channel, line, after_second_gap, start + 46000 + skew, 120)
    case.write()


# LOAD CASES, GENERATED AT TEST TIME

def case_load(out, seed, name, messages, gap_ratio=0, gap_channel=-1, lag_channel=-1,
              mixed_split=False, warm=False):
    case = Case(name, out)
    rng = random.Random(seed)
    per_channel = messages // 16
    origin = WARMUP_NS if warm else 0
    for number in range(16):
        group = number // 8
        channel = case.channel(number, keys=range(128 * group, 128 * group + 128), window=4000,
                               cap=56, seed=seed)
        end = channel.add_random(per_channel, "quotes")
        a_ranges = split_range(1, end, rng, 24, 40) + [(end, end)]
        b_ranges = list(a_ranges)
        if mixed_split:
            # the second half is packetized differently on B, with overlapping ranges
            half = a_ranges[len(a_ranges) // 2][0]
            b_ranges = ([item for item in a_ranges if item[1] <= half] +
                        split_range(half, end, rng, 20, 44) + [(end, end)])
        a_kept, b_kept = a_ranges, b_ranges
        if number == gap_channel:
            lost = a_ranges[len(a_ranges) // 3]
            case.archive(channel, *lost)
            a_kept = [item for item in a_ranges if item != lost]
            b_kept = [item for item in b_ranges if item[1] <= lost[0] or item[0] >= lost[1]]
        if number == lag_channel:
            a_kept = [item for index, item in enumerate(a_ranges) if index != len(a_ranges) // 2]
        a_port, b_port = 2 * group, 2 * group + 1
        if warm:
            warmup(case, channel, a_port, b_port)
        # packets of one port interleave by channel, and the schedule packs them back to back
        for line, port, ranges in ((0, a_port, a_kept), (1, b_port, b_kept)):
            lag = 3000 if (number == lag_channel and line == 1) else 0
            for index, (lo, hi) in enumerate(ranges):
                case.send(port, channel, line, lo, hi, origin + index * 16 + (number % 8) + lag)
    case.write(Decimal(gap_ratio))


CASES = {
    "one_port": case_one_port,
    "four_ports_ab": case_four_ports_ab,
    "ab_overlap": case_ab_overlap,
    "fill_expiry": case_fill_expiry,
    "fill_rehole": case_fill_rehole,
    "gap_replay_off": case_gap_replay_off,
    "venue_clear": case_venue_clear,
    "fcs": case_fcs,
    "resets": case_resets,
    "session_skew": case_session_skew,
    "replay_epoch": case_replay_epoch,
}

LOADS = {
    "load_full": dict(mixed_split=True),
    "load_latency": dict(lag_channel=3),
    "load_held": dict(),
    "load_gap_held": dict(gap_channel=0, warm=True),
    "load_half": dict(gap_ratio=1, gap_channel=0, warm=True),
}


def main():
    parser = argparse.ArgumentParser(description="Write pcap feeds and case files.")
    parser.add_argument("cases", nargs="*", help="case names; all directed cases if none")
    parser.add_argument("--out", default=str(Path(__file__).resolve().parents[1] / "cases"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--messages", type=int, default=20000)
    args = parser.parse_args()
    names = args.cases or list(CASES)
    for name in names:
        if name in CASES:
            CASES[name](args.out, args.seed)
        elif name in LOADS:
            case_load(args.out, args.seed, name, args.messages, **LOADS[name])
        else:
            sys.exit(f"unknown case {name}")


if __name__ == "__main__":
    main()
