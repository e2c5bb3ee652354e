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

    def ticker(self):
        return self.key[1] == 8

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
        self.put(buffer, self.length, message.get("length", total - self.adjust))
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
    if template.session == MOLD.session and template.header == MOLD.header:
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
        return ticker_of(instrument) if self.template.ticker() else instrument

    def random_message(self, mix="mixed"):
        rng = self.rng
        instrument = rng.choice(self.keys)
        mid = self.mid.setdefault(instrument, rng.randint(2000, 6000))
        tick = rng.randint(-2, 2)
        roll = rng.random()
        if mix == "quotes":
            roll = 0.0 if roll < 0.8 else roll
        elif mix == "quote2":
            roll = 0.0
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

    def payload(self, lo, hi, session=None, template=None):
        session = self.session if session is None else session
        template = self.template if template is None else template
        messages = self.sessions[session]
        body = b"".join(template.message_bytes(messages[seq]) for seq in range(lo, hi))
        return template.header_bytes(session_of(template, session), lo, hi - lo) + body

    def cfg_line(self):
        a_addr, b_addr = group_address(self.number, 0), group_address(self.number, 1)
        fields = [self.number, self.enable, self.mode, self.template.number, self.venue,
                  int(self.template.ticker()), self.replay, self.every, self.window, self.cap,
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
        self.extra_templates = set()

    def channel(self, number, **kwargs):
        channel = Channel(number, **kwargs)
        self.channels[number] = channel
        return channel

    def send(self, port, channel, line, lo, hi, at_ns, session=None, vlan=None, options=False,
             hold=0, template=None):
        self.ident += 1
        payload = channel.payload(lo, hi, session, template)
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
        used = sorted({channel.template.number for channel in self.channels.values()} |
                      self.extra_templates)
        for number in used:
            lines.append(TEMPLATES[number].cfg_line())
            for code, action in sorted(TEMPLATE_TYPES.get(number, TYPE_TABLE).items()):
                lines.append(f"type {number} {code} {action}")
        for channel in sorted(self.channels.values(), key=lambda item: item.number):
            lines.append(channel.cfg_line())
            for instrument in channel.keys:
                if channel.template.ticker():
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


# RUN-TIME MODES, TEMPLATES, KEYS AND TABLES

ARB_B_ONLY = 2

# Big-endian without a session, a 6-byte sequence, a 1-byte count and 5-byte prices at scale 0
WIDE = Template(number=2, little=False, header=16, seq=(4, 6), count=(12, 1), session=(0, 0),
                length=(2, 1), adjust=3, msg_type=(0, 1), key=(4, 3), side=(1, 1),
                bid_code=ord("b"), bid_price=(8, 5), bid_size=(13, 3), ask_price=(16, 5),
                ask_size=(21, 4), halt=(25, 1), scale=0, msg_bytes=28)

# Little-endian fixed 20-byte messages without a length field, 2-byte prices at scale 7
SCALED = Template(number=3, little=True, header=12, seq=(0, 8), count=(8, 2), session=(10, 2),
                  length=(0, 0), adjust=20, msg_type=(19, 1), key=(0, 2), side=(2, 1), bid_code=1,
                  bid_price=(3, 2), bid_size=(5, 2), ask_price=(7, 2), ask_size=(9, 2),
                  halt=(11, 2), scale=7, msg_bytes=20)

# Ticker-keyed 72-byte messages; the ask size straddles the end of the 64-byte field window
LONG = Template(number=4, little=False, header=24, seq=(8, 8), count=(16, 2), session=(0, 8),
                length=(4, 2), adjust=0, msg_type=(6, 1), key=(8, 8), side=(16, 1),
                bid_code=ord("B"), bid_price=(20, 4), bid_size=(24, 4), ask_price=(28, 4),
                ask_size=(62, 4), halt=(36, 1), scale=4, msg_bytes=72)

TEMPLATES.update({2: WIDE, 3: SCALED, 4: LONG})

# Template 0's messages behind a 12-byte header, so that they start at payload offsets 12 and 4
# modulo 16
OFFSET = Template(number=5, little=False, header=12, seq=(0, 8), count=(8, 2), session=(10, 2),
                  length=(0, 2), adjust=2, msg_type=(2, 1), key=(3, 2), side=(5, 1),
                  bid_code=ord("B"), bid_price=(6, 4), bid_size=(10, 4), ask_price=(14, 4),
                  ask_size=(18, 4), halt=(22, 1), scale=2, msg_bytes=24)

# Template 0's header with 32-byte messages keyed by an 8-byte ticker
MOLD_TICKER = Template(number=6, little=False, header=20, seq=(10, 8), count=(18, 2),
                       session=(2, 8), length=(0, 2), adjust=2, msg_type=(2, 1), key=(3, 8),
                       side=(11, 1), bid_code=ord("B"), bid_price=(12, 4), bid_size=(16, 4),
                       ask_price=(20, 4), ask_size=(24, 4), halt=(28, 1), scale=2, msg_bytes=32)

TEMPLATES.update({5: OFFSET, 6: MOLD_TICKER})

# WIDE numbers its types, so "Q" has no entry there and stays ignored
TEMPLATE_TYPES = {2: {1: ACTION_QUOTE2, 2: ACTION_QUOTE1, 3: ACTION_CLEAR, 4: ACTION_HALT,
                      9: ACTION_IGNORE}}
TYPE_CODES = {2: {"quote2": 1, "quote1": 2, "clear": 3, "halt": 4, "ignore": 9}}
LETTER_CODES = {"quote2": CODE_QUOTE2, "quote1": CODE_QUOTE1, "clear": CODE_CLEAR,
                "halt": CODE_HALT, "ignore": CODE_IGNORE}


def grid_message(channel, kind, key, grid, level=0, size=0, ask_level=0, ask_size=0, side="B",
                 halt=0):
    # A level is the price level * 10**grid in the block's units, whatever the template's scale
    template = channel.template
    unit = 10 ** (grid - template.scale)
    code = TYPE_CODES.get(template.number, LETTER_CODES)[kind]
    message = {"code": code, "key": key if isinstance(key, bytes) else channel.key_bytes(key)}
    if kind == "quote2":
        message.update(bid_price=level * unit, bid_size=size, ask_price=ask_level * unit,
                       ask_size=ask_size)
    elif kind == "quote1":
        message.update(side=side, bid_price=level * unit, bid_size=size)
    elif kind == "clear":
        message["side"] = side
    elif kind == "halt":
        message["halt"] = halt
    return message


def ask_size_of(channel, rng):
    if channel.template is LONG:
        # only the two bytes inside the field window count
        return (rng.randint(1, 200) << 16) | rng.randint(1, 0xFFFF)
    return rng.randint(1, 900)


def grid_messages(channel, rng, count, grid, repeat=0.0, keys=None):
    keys = channel.keys if keys is None else keys
    messages = []
    last = {}
    for _ in range(count):
        key = rng.choice(keys)
        mid = channel.mid.setdefault(key, rng.randint(3000, 3400))
        if key in last and rng.random() < repeat:
            messages.append(dict(last[key]))
            continue
        roll = rng.random()
        if key not in last or roll < 0.45:
            message = grid_message(channel, "quote2", key, grid, mid - rng.randint(0, 2),
                                   rng.randint(1, 900), mid + rng.randint(0, 2),
                                   ask_size_of(channel, rng))
        elif roll < 0.7:
            side = rng.choice("BS")
            level = mid - rng.randint(0, 2) if side == "B" else mid + rng.randint(0, 2)
            message = grid_message(channel, "quote1", key, grid, level, rng.randint(1, 900),
                                   side=side)
        elif roll < 0.8:
            message = grid_message(channel, "clear", key, grid, side=rng.choice("BS"))
        elif roll < 0.9:
            message = grid_message(channel, "halt", key, grid, halt=rng.randint(0, 1))
        else:
            message = grid_message(channel, "ignore", key, grid)
        if rng.random() < 0.1:
            channel.mid[key] = mid + rng.choice((-1, 1))
        last[key] = message
        messages.append(message)
    return messages


def heartbeats(case, channel, lines, seq, at_ns):
    for line, port in lines:
        case.send(port, channel, line, seq, seq, at_ns + 10 * line)


def admitted(mode, line):
    return mode == ARB_FIRST or (mode == ARB_A_ONLY and line == 0) or (mode == ARB_B_ONLY and
                                                                         line == 1)


def case_arb_modes(out, seed):
    case = Case("arb_modes", out)
    rng = random.Random(seed)
    # Channels 0 to 11 keep their mode on ports 0 and 1, channels 12 to 15 change it on ports 2
    # and 3 between two phases of traffic
    modes = {number: (mode, mode) for number, mode in
             enumerate([ARB_FIRST] * 4 + [ARB_A_ONLY] * 4 + [ARB_B_ONLY] * 4)}
    modes.update({12: (ARB_FIRST, ARB_A_ONLY), 13: (ARB_FIRST, ARB_B_ONLY),
                  14: (ARB_A_ONLY, ARB_FIRST), 15: (ARB_B_ONLY, ARB_FIRST)})
    for number in range(16):
        first, second = modes[number]
        ports = (0, 1) if number < 12 else (2, 3)
        channel = case.channel(number, mode=first, keys=range(12) if number < 8 else range(12, 24),
                               window=1500, seed=seed)
        heartbeats(case, channel, [(line, ports[line]) for line in range(2)
                                   if admitted(first, line)], 1, 50 + 20 * number)
        start = WARMUP_NS + 4000 + 97 * number
        phases = [(first, start)] if number < 12 else [(first, start), (second, start + 30000)]
        for phase, (mode, at) in enumerate(phases):
            lo = channel.next_seq[1]
            end = channel.add(grid_messages(channel, rng, 60 if number < 12 else 40, 2))
            ranges = split_range(lo, end, rng, 3, 6)
            # One line loses a packet. In first-arrival mode the other line fills it, otherwise
            # it becomes a declared gap because the other line is not admitted.
            lost_line = 1 if mode == ARB_B_ONLY or (mode == ARB_FIRST and number % 2) else 0
            lost = ranges[len(ranges) // 2]
            lead = 1 if mode == ARB_A_ONLY else 0
            for line in range(2):
                kept = [item for item in ranges if line != lost_line or item != lost]
                skew = 0 if line == lead else 300
                if number >= 12 and phase == 0:
                    stream(case, ports[line], channel, line, kept[:-1], at + skew, 500)
                    case.mark(ports[line], "before_change", number)
                    stream(case, ports[line], channel, line, kept[-1:],
                           at + skew + 500 * (len(kept) - 1), 500)
                else:
                    stream(case, ports[line], channel, line, kept, at + skew, 500)
        end = channel.next_seq[1]
        heartbeats(case, channel, [(line, ports[line]) for line in range(2)
                                   if admitted(modes[number][1], line)], end, start + 60000)
    # Channel 16 is in mode 3, which admits neither line, and channel 17 is disabled
    for number, mode, enable in ((16, 3, 1), (17, ARB_FIRST, 0)):
        idle = case.channel(number, mode=mode, enable=enable, keys=range(24, 28), window=1500,
                            seed=seed)
        end = idle.add(grid_messages(idle, rng, 12, 2))
        ranges = split_range(1, end, rng, 3, 4)
        for line in range(2):
            stream(case, line, idle, line, ranges, WARMUP_NS + 5000 + 150 * line, 900)
    case.write()


def template_specials(channel, grid):
    # Scale extremes, a price one past the 36-bit range, saturating sizes and a halt with its end
    limit = 1 << 36
    messages = [grid_message(channel, "halt", 3, grid, halt=1),
                grid_message(channel, "clear", 4, grid, side="S"),
                grid_message(channel, "halt", 3, grid, halt=0),
                grid_message(channel, "clear", 5, grid, side="B")]
    if channel.template is WIDE:
        top = grid_message(channel, "quote2", 14, grid, size=5, ask_size=0x7FFFFFFF)
        top.update(bid_price=limit - 1, ask_price=limit - 1)
        over = grid_message(channel, "quote1", 15, grid, size=6, side="S")
        over["bid_price"] = limit
        wrong_code = grid_message(channel, "quote2", 6, grid, 3100, 7, 3101, 7)
        wrong_code["code"] = CODE_QUOTE2
        far = grid_message(channel, "quote2", 6, grid, 3100, 7, 3101, 7)
        far["key"] = 9000
        messages += [top, over, wrong_code, far]
    elif channel.template is SCALED:
        fits = grid_message(channel, "quote1", 13, grid, size=9, side="B")
        fits["bid_price"] = limit // 10 ** 7
        over = grid_message(channel, "quote2", 12, grid, 3000, 9, 0, 9)
        over["ask_price"] = limit // 10 ** 7 + 1
        messages += [fits, over]
    elif channel.template is LONG:
        unknown = grid_message(channel, "quote2", 6, grid, 3100, 7, 3101, 7 << 16)
        unknown["key"] = b"ZZZZ0000"
        messages.append(unknown)
    return messages


def case_templates(out, seed):
    case = Case("templates", out)
    rng = random.Random(seed)
    plan = [WIDE, WIDE, SCALED, SCALED, LONG, LONG, MOLD]
    for number, template in enumerate(plan):
        channel = case.channel(number, template=template, keys=range(16), window=3000, seed=seed)
        channel.add(grid_messages(channel, rng, 20, 7))
        channel.add(template_specials(channel, 7))
        end = channel.add(grid_messages(channel, rng, 50, 7))
        ranges = split_range(1, end, rng, 2, 6) + [(end, end)]
        a_port, b_port = number // 4, 2 + number // 4
        warmup(case, channel, a_port, b_port)
        start = WARMUP_NS + 4000 + 131 * number
        stream(case, a_port, channel, 0, ranges, start, 600, vlan_every=4)
        stream(case, b_port, channel, 1, ranges, start + 250, 600, options_every=3)
    case.write()


def case_ticker_keys(out, seed):
    case = Case("ticker_keys", out)
    rng = random.Random(seed)
    # Locate channels 0 to 3 and ticker channels 4 to 7 quote the same instruments. Channel 7
    # alone is on port 3 and also quotes two tickers that the test inserts and deletes.
    late, gone = b"LATE0001", b"GONE0001"
    for number in range(8):
        template = MOLD if number < 4 else COMPACT
        channel = case.channel(number, template=template, mode=ARB_A_ONLY if number == 7 else
                               ARB_FIRST, keys=range(32), window=3000, seed=seed)
        a_port, b_port = (0, 1) if number < 4 else (2, 1) if number < 7 else (3, 3)
        lines = [(0, a_port)] if number == 7 else [(0, a_port), (1, b_port)]
        # Small little-endian sequences look like CIGI to the tshark heuristics, so start higher
        channel.next_seq[1] = 1001
        heartbeats(case, channel, lines, 1001, 50 + 20 * number)
        packets = 120
        start = WARMUP_NS + 4000 + 211 * number
        bounds = []
        for index in range(packets):
            messages = grid_messages(channel, rng, rng.randint(2, 4), 2)
            if number == 7:
                for key, instrument in ((late, 40), (gone, 41)):
                    level = 3000 + instrument + index % 3
                    messages.append(grid_message(channel, "quote2", key, 2, level, 5 + index,
                                                 level + 1, 6 + index))
            lo = channel.next_seq[1]
            bounds.append((lo, channel.add(messages)))
        insert_at, delete_at = packets // 4, packets // 2
        for line, port in lines:
            for index, (lo, hi) in enumerate(bounds):
                hold = number == 7 and index in (insert_at, delete_at)
                if hold:
                    case.mark(port, "insert" if index == insert_at else "delete", number)
                case.send(port, channel, line, lo, hi, start + 5000 * index + 200 * line,
                          hold=hold)
        heartbeats(case, channel, lines, channel.next_seq[1], start + 5000 * packets)
        if number == 7:
            case.lines.append(f"ticker_span {late.hex()} 40 7 {bounds[insert_at][0]} {1 << 62}")
            case.lines.append(f"ticker_span {gone.hex()} 41 7 1 {bounds[delete_at][0]}")
    case.write()


def case_output_modes(out, seed):
    case = Case("output_modes", out)
    rng = random.Random(seed)
    # Every change on channels 0 to 3, consolidated changes only on 4 to 7. Each channel quotes
    # instruments of its own, and a third of the messages repeat the last quote of their key.
    for number in range(8):
        channel = case.channel(number, every=int(number < 4), keys=range(16 * number,
                               16 * number + 16), window=3000, seed=seed)
        a_port, b_port = (0, 1) if number < 4 else (2, 3)
        warmup(case, channel, a_port, b_port)
        end = channel.add(grid_messages(channel, rng, 600, 2, repeat=0.33))
        ranges = split_range(1, end, rng, 4, 8) + [(end, end)]
        # the test reads STAT_CONFLATED between the warm-up pass and the first quote
        start = WARMUP_NS + 24000 + 89 * number
        stream(case, a_port, channel, 0, ranges, start, 800)
        stream(case, b_port, channel, 1, ranges, start + 200, 800)
    case.write()


def ipv4_patch(frame, changes, offset=14):
    # Rewrites IPv4 header bytes and recomputes the header checksum
    data = bytearray(frame)
    for position, value in changes:
        data[offset + position] = value
    words = 4 * (data[offset] & 15) if data[offset] & 15 >= 5 else 20
    data[offset + 10:offset + 12] = b"\0\0"
    total = sum(int.from_bytes(data[offset + i:offset + i + 2], "big") for i in range(0, words, 2))
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    data[offset + 10:offset + 12] = (~total & 0xFFFF).to_bytes(2, "big")
    return bytes(data)


def header_error_frame(kind, channel, line, payload):
    from scapy.layers.inet import TCP
    from scapy.layers.inet6 import IPv6
    frame = udp_frame(channel, line, payload)
    address = group_address(channel, line)
    dotted = ".".join(str((address >> shift) & 255) for shift in (24, 16, 8, 0))
    ether = Ether(dst="01:00:5e:00:00:%02x" % channel, src="02:00:00:00:%02x:%02x" % (line, channel))
    ip = IP(src="10.%d.0.%d" % (line, channel + 1), dst=dotted, ttl=8)
    udp = UDP(sport=40000 + channel, dport=group_port(channel, line))
    total = len(payload) + 28
    if kind == "checksum":
        data = bytearray(frame)
        data[24] ^= 0xFF
        return bytes(data)
    if kind == "version":
        return ipv4_patch(frame, [(0, 0x65)])
    if kind == "ihl":
        return ipv4_patch(frame, [(0, 0x44)])
    if kind == "total_long":
        return ipv4_patch(frame, [(2, 1600 >> 8), (3, 1600 & 255)])
    if kind == "total_short":
        return ipv4_patch(frame, [(2, 0), (3, 24)])
    if kind == "udp_short":
        return ipv4_patch(frame, [(24, 0), (25, 7)])
    if kind == "udp_long":
        return ipv4_patch(frame, [(24, (total - 12) >> 8), (25, (total - 12) & 255)])
    if kind == "runt":
        return frame[:38]
    if kind == "tcp":
        return bytes(ether / ip / TCP(sport=40000, dport=group_port(channel, line)) / Raw(payload))
    if kind == "fragment":
        return bytes(ether / IP(src=ip.src, dst=dotted, ttl=8, flags="MF") / udp / Raw(payload))
    if kind == "offset":
        return bytes(ether / IP(src=ip.src, dst=dotted, ttl=8, frag=64, proto=17) / Raw(payload))
    if kind == "qinq":
        return bytes(ether / Dot1Q(vlan=5) / Dot1Q(vlan=6) / ip / udp / Raw(payload))
    if kind == "ipv6":
        return bytes(ether / IPv6(dst="ff0e::%x" % channel) / udp / Raw(payload))
    raise ValueError(kind)


def case_header_errors(out, seed):
    case = Case("header_errors", out)
    rng = random.Random(seed)
    # Ports 0 and 1 carry lines A and B with VLAN tags and IPv4 options. Port 2 carries frames
    # that tshark reports as malformed, port 3 well-formed frames that the block must still drop.
    malformed = ["checksum", "version", "ihl", "total_long", "total_short", "udp_short",
                 "udp_long", "runt"]
    dropped = ["tcp", "fragment", "offset", "qinq", "ipv6"]
    channels = []
    for number in range(4):
        channel = case.channel(number, keys=range(16), window=3000, seed=seed)
        end = channel.add(grid_messages(channel, rng, 100, 2))
        ranges = split_range(1, end, rng, 3, 6) + [(end, end)]
        warmup(case, channel, 0, 1)
        start = WARMUP_NS + 4000 + 113 * number
        stream(case, 0, channel, 0, ranges, start, 700, vlan_every=3, options_every=4)
        stream(case, 1, channel, 1, ranges, start + 300, 700, vlan_every=2, options_every=5)
        channels.append((channel, ranges, start))
    # Each bad frame names a live channel and a range far ahead, so one taken would open a hole
    at = WARMUP_NS + 5000
    for index, kind in enumerate(malformed + dropped + ["miss"]):
        number = index % 4
        scratch = Channel(number, keys=range(16), seed=seed + 100 + index)
        scratch.next_seq[1] = 900000 + 10 * index
        hi = scratch.add(grid_messages(scratch, rng, 3, 2))
        payload = scratch.payload(900000 + 10 * index, hi)
        if kind == "miss":
            port, data = 3, udp_frame(50, 0, payload)
        else:
            port = 2 if kind in malformed else 3
            data = header_error_frame(kind, number, index % 2, payload)
        case.mark(port, "miss" if kind == "miss" else "drop", index)
        case.raw(port, at, data, kind)
        at += 1000
    # A copy of a packet of channel 1 that ends inside its first message, ahead of lines A and B
    # and after the last header error on its port
    channel, ranges, start = channels[1]
    lo, hi = ranges[18]
    frame = udp_frame(1, 0, channel.payload(lo, hi))
    case.mark(2, "truncated", 1)
    case.raw(2, start + 700 * 18 - 400, frame[:14 + 20 + 8 + MOLD.header + 10], "truncated")
    # A copy of a packet of channel 2 whose 60 bytes end 6 bytes into its payload, inside the
    # session field and ahead of the sequence and count
    channel, ranges, start = channels[2]
    lo, hi = ranges[18]
    frame = udp_frame(2, 0, channel.payload(lo, hi), vlan=5, options=True)
    case.mark(2, "truncated", 2)
    case.raw(2, start + 700 * 18 - 400, frame[:14 + 4 + 28 + 8 + 6], "truncated before its fields")
    case.write()


def case_match_book(out, seed):
    case = Case("match_book", out)
    rng = random.Random(seed)
    # Line A of channel 2 loses its match key and line B of channel 3 gains its key at the held
    # frames. After its key is deleted, line B of channel 2 runs 2 us behind line A, and after
    # line B of channel 3 is admitted, line A of channel 3 loses a packet that B fills.
    for number in range(6):
        channel = case.channel(number, keys=range(8), window=3000, seed=seed)
        a_port, b_port = (2, 3) if number in (2, 3) else (0, 1)
        warmup(case, channel, a_port, b_port)
        end = channel.add(grid_messages(channel, rng, 240, 2))
        ranges = split_range(1, end, rng, 2, 5) + [(end, end)]
        change = len(ranges) // 3
        start = WARMUP_NS + 4000 + 151 * number
        for line, port in ((0, a_port), (1, b_port)):
            at = Decimal(start + 300 * line)
            for index, (lo, hi) in enumerate(ranges):
                if number == 3 and line == 0 and index == change + 3:
                    at += 1000
                    continue
                hold = index == change and ((number, line) in ((2, 0), (3, 1)))
                if hold:
                    case.mark(port, "delete" if number == 2 else "insert", number)
                lag = 2000 if number == 2 and line == 1 and index >= change else 0
                case.send(port, channel, line, lo, hi, at + lag, hold=hold)
                at += 1000
    case.write()



# RECOVERY CASES

def quote2(key, bid, ask, size=10):
    return {"code": CODE_QUOTE2, "key": key, "bid_price": bid, "bid_size": size,
            "ask_price": ask, "ask_size": size + 5}


def quote1(key, side, price, size=7):
    return {"code": CODE_QUOTE1, "key": key, "side": side, "bid_price": price, "bid_size": size}


def halt(key, value=1):
    return {"code": CODE_HALT, "key": key, "halt": value}


def snapshot(channel, keys, base=3000):
    return channel.add([quote2(channel.key_bytes(key), base + key, base + 9 + key,
                               10 + channel.number) for key in keys])


def line_ports(number):
    a_port = 2 * ((number // 2) % 2)
    return a_port, a_port + 1


def send_lines(case, channel, ranges, start_ns, step_ns, skew_ns=200, lost=(), a_only=(),
               marks=None, session=None, ports=None):
    # A and B carry the same packets except the lost ones (neither line) and a_only (A alone)
    a_port, b_port = ports or line_ports(channel.number)
    at = Decimal(start_ns)
    for index, (lo, hi) in enumerate(ranges):
        if index in lost:
            case.archive(channel, lo, hi, session)
        else:
            for label, value in (marks or {}).get(index, ()):
                case.mark(a_port, label, value)
            case.send(a_port, channel, 0, lo, hi, at, session)
            if index not in a_only:
                case.send(b_port, channel, 1, lo, hi, at + skew_ns, session)
        at += step_ns
    return at


def case_replay_on(out, seed):
    case = Case("replay_on", out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, keys=range(12), replay=1, window=600, every=int(number != 3),
                               seed=seed)
        snapshot(channel, range(14))
        lost_lo = channel.add_random(24, "quotes")
        channel.add_random(3, "quotes")
        channel.add([quote2(13, 3400 + number, 3420, 33)])
        lost_hi = channel.add_random(3, "quotes")
        end = channel.add_random(30, "quotes")
        ranges = (split_range(1, lost_lo, rng, 4, 8) + [(lost_lo, lost_hi)] +
                  split_range(lost_hi, end, rng, 4, 8) + [(end, end)])
        channel.keys += [12, 13]
        warmup(case, channel, *line_ports(number))
        send_lines(case, channel, ranges, WARMUP_NS + 150 * number, 450,
                   lost={ranges.index((lost_lo, lost_hi))})
    case.write()


def case_replay_timeout(out, seed):
    case = Case("replay_timeout", out)
    rng = random.Random(seed)
    settings = ((1, 3000), (1, 6000), (0, 0), (1, 0))
    for number, (replay, timeout) in enumerate(settings):
        channel = case.channel(number, keys=range(12), replay=replay, timeout=timeout, window=600,
                               seed=seed)
        snapshot(channel, range(12))
        first_lo = channel.add_random(20, "quotes")
        first_hi = channel.add_random(6, "quotes")
        middle = channel.add_random(24, "quotes")
        second_hi = channel.add_random(6, "quotes")
        end = channel.add_random(16, "quotes")
        before = split_range(1, first_lo, rng, 4, 8) + [(first_lo, first_hi)]
        after = split_range(first_hi, middle, rng, 4, 8)
        later = [(middle, second_hi)] + split_range(second_hi, end, rng, 4, 8) + [(end, end)]
        warmup(case, channel, *line_ports(number))
        start = WARMUP_NS + 150 * number
        send_lines(case, channel, before + after, start, 450, lost={len(before) - 1})
        # the second loss of channel 3 comes after the pass of its first gap has ended
        send_lines(case, channel, later, start + 50000, 450, lost={0} if number == 3 else ())
    case.write()


def case_replay_refresh(out, seed):
    case = Case("replay_refresh", out)
    rng = random.Random(seed)
    for number in range(4):
        template = COMPACT if number == 3 else MOLD
        channel = case.channel(number, template=template, keys=range(8), replay=1, window=600,
                               every=int(number != 2), seed=seed)
        key = channel.key_bytes
        snapshot(channel, range(14))
        lost_lo = channel.add_random(16, "quotes")
        channel.add([quote1(key(8), "B", 3100, 21), quote2(key(9), 3105, 3112, 22), halt(key(10)),
                     halt(key(11)), quote1(key(12), "S", 3130, 23), quote2(key(13), 3101, 3111, 24)])
        lost_hi = channel.add_random(2, "quotes")
        after_hi = channel.add_random(6, "quotes")
        refresh_hi = channel.add([quote1(key(8), "B", 3200, 31), quote2(key(10), 3202, 3208, 32),
                                  quote1(key(11), "B", 3203, 33), quote1(key(12), "B", 3204, 34)])
        end = channel.add_random(20, "quotes")
        ranges = (split_range(1, lost_lo, rng, 4, 8) + [(lost_lo, lost_hi), (lost_hi, after_hi)])
        refresh_index = len(ranges)
        ranges += [(after_hi, refresh_hi)] + split_range(refresh_hi, end, rng, 4, 8) + [(end, end)]
        channel.keys += [8, 9, 10, 11, 12, 13]
        warmup(case, channel, *line_ports(number))
        start = WARMUP_NS + 150 * number
        lost_index = refresh_index - 2
        head = ranges[:refresh_index]
        send_lines(case, channel, head, start, 450, lost={lost_index})
        # the refresh leaves well after the gap is declared
        send_lines(case, channel, ranges[refresh_index:], start + 450 * len(head) + 3000, 450,
                   marks={0: [("refresh", number)]})
    case.write()


def case_replay_truncated(out, seed):
    case = Case("replay_truncated", out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, keys=range(12), replay=1, window=600,
                               timeout=5000 if number == 2 else 0, seed=seed)
        snapshot(channel, range(12))
        lost_lo = channel.add_random(20, "quotes")
        lost_hi = channel.add_random(8, "quotes")
        end = channel.add_random(24, "quotes")
        ranges = (split_range(1, lost_lo, rng, 4, 8) + [(lost_lo, lost_hi)] +
                  split_range(lost_hi, end, rng, 4, 8) + [(end, end)])
        warmup(case, channel, *line_ports(number))
        send_lines(case, channel, ranges, WARMUP_NS + 150 * number, 450,
                   lost={ranges.index((lost_lo, lost_hi))})
    case.write()


def case_replay_cut_record(out, seed):
    # One packet of 30 messages lost on both lines, so the record is [lo, lo + 30) and the test
    # answers it with three packets of its own
    case = Case("replay_cut_record", out)
    rng = random.Random(seed)
    channel = case.channel(0, keys=range(12), replay=1, window=600, seed=seed)
    snapshot(channel, range(12))
    lost_lo = channel.add_random(20, "quotes")
    lost_hi = channel.add_random(30, "quotes")
    end = channel.add_random(24, "quotes")
    ranges = (split_range(1, lost_lo, rng, 4, 8) + [(lost_lo, lost_hi)] +
              split_range(lost_hi, end, rng, 4, 8) + [(end, end)])
    warmup(case, channel, *line_ports(0))
    send_lines(case, channel, ranges, WARMUP_NS, 450, lost={ranges.index((lost_lo, lost_hi))})
    case.write()


def case_session_sweep(out, seed):
    case = Case("session_sweep", out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, keys=range(12), replay=1, window=600, seed=seed)
        snapshot(channel, range(12))
        lost_lo = channel.add_random(16, "quotes")
        lost_hi = channel.add_random(5, "quotes")
        hole_lo = channel.add_random(12, "quotes")
        hole_hi = channel.add_random(4, "quotes")
        old_end = channel.add_random(4, "quotes")
        ranges = (split_range(1, lost_lo, rng, 4, 8) + [(lost_lo, lost_hi)] +
                  split_range(lost_hi, hole_lo, rng, 4, 8))
        lost = {ranges.index((lost_lo, lost_hi))}
        tail = [(hole_lo, hole_hi), (hole_hi, old_end)]
        warmup(case, channel, *line_ports(number))
        start = WARMUP_NS + 150 * number
        at = send_lines(case, channel, ranges, start, 450, lost=lost, session=1)
        # channel 1 loses a packet just before the session changes, so its hole is still open
        at = send_lines(case, channel, tail, at + 1500, 300, lost={0} if number == 1 else (),
                        session=1)
        case.mark(line_ports(number)[0], "new_session", number)
        channel.new_session(1)
        new_end = channel.add_random(30, "quotes")
        fresh = split_range(1, new_end, rng, 4, 8) + [(new_end, new_end)]
        send_lines(case, channel, fresh, at - 50, 450, session=2)
    case.write()


def case_gap_merge(out, seed):
    case = Case("gap_merge", out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, keys=range(12), replay=1, window=600, seed=seed)
        snapshot(channel, range(12))
        first_lo = channel.add_random(16, "quotes")
        first_hi = channel.add_random(5, "quotes")
        if number == 3:
            # a heartbeat opens the first hole, so no message clears fresh before the second gap
            second_lo = first_hi
            second_hi = channel.add_random(5, "quotes")
            middle_hi = second_hi
        else:
            second_lo = channel.add_random(10, "quotes")
            second_hi = channel.add_random(5, "quotes")
            middle_hi = second_lo
        third_lo = channel.add_random(16, "quotes")
        third_hi = channel.add_random(5, "quotes")
        end = channel.add_random(16, "quotes")
        warmup(case, channel, *line_ports(number))
        start = WARMUP_NS + 150 * number
        head = split_range(1, first_lo, rng, 4, 8) + [(first_lo, first_hi)]
        if number == 3:
            at = send_lines(case, channel, head + [(first_hi, first_hi)], start, 450,
                            lost={len(head) - 1})
            at = send_lines(case, channel, [(second_lo, second_hi)] +
                            split_range(second_hi, third_lo, rng, 4, 8), at + 3000, 450, lost={0})
        else:
            middle = split_range(first_hi, middle_hi, rng, 4, 8)
            at = send_lines(case, channel, head + middle, start, 450, lost={len(head) - 1})
            at = send_lines(case, channel, [(second_lo, second_hi)] +
                            split_range(second_hi, third_lo, rng, 4, 8), at + 2000, 450, lost={0})
        # the third loss comes after the follow-up pass of the merge has ended
        tail = [(third_lo, third_hi)] + split_range(third_hi, end, rng, 4, 8) + [(end, end)]
        send_lines(case, channel, tail, start + 75000, 450, lost={0} if number == 2 else ())
    case.write()


def case_abort_replay(out, seed):
    case = Case("abort_replay", out)
    rng = random.Random(seed)
    for number in range(4):
        a_only = number < 2
        channel = case.channel(number, keys=range(12), replay=1, window=600,
                               mode=ARB_A_ONLY if a_only else ARB_FIRST, seed=seed)
        snapshot(channel, range(12))
        long_lo = channel.add_random(16, "quotes")
        long_hi = channel.add_random(30, "quotes")
        overtake_hi = channel.add_random(5, "quotes")
        end = channel.add_random(20, "quotes")
        a_port, b_port = line_ports(number)
        warmup(case, channel, a_port, b_port)
        at = Decimal(WARMUP_NS + 150 * number)
        for lo, hi in split_range(1, long_lo, rng, 4, 8):
            case.send(a_port, channel, 0, lo, hi, at)
            if not a_only:
                case.send(b_port, channel, 1, lo, hi, at + 200)
            at += 450
        case.mark(a_port, "long", number)
        case.send(a_port, channel, 0, long_lo, long_hi, at)
        # B alone carries the next packet, and its header arrives while A's long packet runs
        case.send(a_port, channel, 0, long_hi, overtake_hi, at + 600)
        if not a_only:
            case.send(b_port, channel, 1, long_hi, overtake_hi, at + 40)
        at += 1200
        for lo, hi in split_range(overtake_hi, end, rng, 4, 8) + [(end, end)]:
            case.send(a_port, channel, 0, lo, hi, at)
            if not a_only:
                case.send(b_port, channel, 1, lo, hi, at + 200)
            at += 450
    case.write()


def case_host_regs(out, seed):
    case = Case("host_regs", out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, keys=range(12), replay=int(number == 3),
                               every=int(number != 3), window=30000 if number == 1 else 600,
                               cap=56, seed=seed)
        if number == 2:
            # the sequence crosses 2**32, so both halves of CHAN_NEXT change
            channel.next_seq[1] = (1 << 32) - 40
        first = channel.next_seq[1]
        snapshot(channel, range(12))
        end = channel.add_random(80, "quotes")
        ranges = split_range(first, end, rng, 4, 8) + [(end, end)]
        a_port, b_port = line_ports(number)
        case.send(a_port, channel, 0, first, first, 50 + 20 * number)
        case.send(b_port, channel, 1, first, first, 60 + 20 * number)
        start = WARMUP_NS + 150 * number
        if number == 1:
            # A loses a packet and the copy on B is held, so the hole stays open until released
            hole = len(ranges) // 2
            at = send_lines(case, channel, ranges[:hole], start, 450, skew_ns=300)
            case.mark(b_port, "held", number)
            case.send(b_port, channel, 1, *ranges[hole], at + 300, hold=1)
            at += 450
            send_lines(case, channel, ranges[hole + 1:], at, 450, skew_ns=300)
        elif number == 3:
            send_lines(case, channel, ranges, start, 450, skew_ns=300, lost={len(ranges) // 3})
        else:
            send_lines(case, channel, ranges, start, 450, skew_ns=300)
    unknown = Channel(40, keys=range(2))
    unknown.add_random(3)
    case.send(2, unknown, 0, 1, 4, WARMUP_NS + 5000)
    case.write()


def case_mixed(out, seed, name):
    # Eight channels with random settings, losses on one line or both, and session changes
    case = Case(name, out)
    rng = random.Random(seed * 1009 + 17)
    for number in range(8):
        template = COMPACT if number in (3, 6) else MOLD
        replay = rng.random() < 0.75
        timeout = rng.choice((0, 8000, 16000)) if replay else 0
        channel = case.channel(number, template=template, keys=range(16), replay=int(replay),
                               every=int(rng.random() < 0.7), window=rng.choice((400, 800, 1500)),
                               cap=6, timeout=timeout, seed=seed * 31 + number)
        a_port, b_port = number % 4, (number + 1) % 4
        warmup(case, channel, a_port, b_port)
        at = Decimal(WARMUP_NS + 97 * number)
        for session_number in range(rng.choice((1, 2, 2))):
            if session_number:
                channel.new_session(rng.choice((1, 500)))
            lo = channel.next_seq[channel.session]
            if session_number == 0:
                snapshot(channel, range(16), 2000 + 40 * number)
            end = channel.add_random(rng.randint(60, 110), "quotes")
            skew = rng.randint(-150, 600)
            for index, (first, last) in enumerate(split_range(lo, end, rng, 2, 9)):
                fate = rng.random()
                session = channel.session
                if fate < 0.07:
                    case.archive(channel, first, last)
                else:
                    if fate >= 0.15:
                        case.send(a_port, channel, 0, first, last, at, session)
                    if fate < 0.15 or fate >= 0.23:
                        case.send(b_port, channel, 1, first, last, at + skew, session)
                at += rng.randint(250, 700)
            at += rng.randint(0, 3000)
        case.send(a_port, channel, 0, channel.next_seq[channel.session],
                  channel.next_seq[channel.session], at + 2000)
        case.send(b_port, channel, 1, channel.next_seq[channel.session],
                  channel.next_seq[channel.session], at + 2100)
    case.write()


# PROTOCOL-MODEL COUNTEREXAMPLES
# The channels run A only, so a lost or cut packet can be recovered only by replay.

def case_ce_reuse_extends_record(out, seed):
    case = Case("ce_reuse_extends_record", out)
    rng = random.Random(seed)
    channel = case.channel(0, keys=range(12), replay=1, window=600, mode=ARB_A_ONLY, seed=seed)
    snapshot(channel, range(12))
    abort_lo = channel.add_random(8, "quotes")
    abort_hi = channel.add_random(2, "quotes")
    holes_hi = channel.add_random(5, "quotes")
    end = channel.add_random(24, "quotes")
    a_port = line_ports(0)[0]
    case.send(a_port, channel, 0, 1, 1, 50)
    at = stream(case, a_port, channel, 0, split_range(1, abort_lo, rng, 4, 8), WARMUP_NS, 450)

    # The test cuts this packet inside its first message, so nothing of it is delivered
    case.mark(a_port, "abort", 0)
    case.send(a_port, channel, 0, abort_lo, abort_hi, at)

    # Each heartbeat opens a hole of one message once the previous hole has been declared
    for seq in range(abort_hi, holes_hi):
        case.archive(channel, seq, seq + 1)
        at += 3000
        case.send(a_port, channel, 0, seq + 1, seq + 1, at)

    tail = split_range(holes_hi, end, rng, 4, 8) + [(end, end)]
    stream(case, a_port, channel, 0, tail, at + 40000, 450)
    case.write()


def replay_race(out, seed, name, second_gap_ns, third_loss):
    # Four A-only channels, one a port, each losing a packet that ends with a quote of
    # instrument 12, so its replay reaches the book last. The packet after the second loss is held
    # by the test and quotes the bid of 12 live. The channels start 15 us apart, so that their
    # replays do not overlap.
    case = Case(name, out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, keys=range(12), replay=1, window=16, mode=ARB_A_ONLY,
                               seed=seed)
        snapshot(channel, range(12))
        first_lo = channel.add_random(8, "quotes")
        channel.add_random(23, "quotes")
        first_hi = channel.add([quote2(12, 3500, 3520, 41)])
        second_lo = channel.add_random(3 * int(second_gap_ns / 900), "quotes")
        second_hi = channel.add_random(3, "quotes")
        held_hi = channel.add([quote1(12, "B", 3600 + number, 43)] +
                              [channel.random_message("quotes") for _ in range(3)])
        third_lo = channel.add_random(8, "quotes")
        third_hi = channel.add_random(3, "quotes")
        end = channel.add_random(16, "quotes")
        channel.keys.append(12)
        port = number
        case.send(port, channel, 0, 1, 1, 50 + 20 * number)
        at = stream(case, port, channel, 0, split_range(1, first_lo, rng, 4, 8),
                    WARMUP_NS + 15000 * number, 450)
        case.archive(channel, first_lo, first_hi)
        at = stream(case, port, channel, 0, split_range(first_hi, second_lo, rng, 3, 3), at + 450,
                    900)
        case.archive(channel, second_lo, second_hi)
        case.mark(port, "held", number)
        case.send(port, channel, 0, second_hi, held_hi, at + 450, hold=1)
        at = stream(case, port, channel, 0, split_range(held_hi, third_lo, rng, 4, 4), at + 900,
                    450)
        if third_loss:
            case.archive(channel, third_lo, third_hi)
        else:
            case.send(port, channel, 0, third_lo, third_hi, at)
        tail = split_range(third_hi, end, rng, 4, 8) + [(end, end)]
        stream(case, port, channel, 0, tail, at + 450, 450)
    case.write()


def case_ce_recovered_then_merge(out, seed):
    # The second loss comes while the pass of the first runs
    replay_race(out, seed, "ce_recovered_then_merge", 3000, third_loss=False)


def case_ce_replay_two_flips(out, seed):
    # The second loss comes after the pass of the first has ended, and the third during the
    # pass of the second
    replay_race(out, seed, "ce_replay_two_flips", 80000, third_loss=True)



CORE_PS = 1666


def case_hole_burst(out, seed):
    # Every channel loses one packet on both lines and then sends a one-message packet, which is
    # stored ahead. The first copies leave ports 0 and 2 one every 64 ns, a whole number of beats
    # and nanoseconds, with port 2 half a slot behind, and each window is shortened by the core
    # cycles its copy comes after the first one, so that the holes expire together. The B copies
    # follow once every hole is open.
    case = Case("hole_burst", out)
    rng = random.Random(seed)
    window = 3000
    slot_ns = 64
    burst_ns = WARMUP_NS + 12000
    ahead = {}
    for number in range(56):
        channel = case.channel(number, keys=[256 + number], seed=seed)
        snapshot(channel, channel.keys)
        lost_lo = channel.add_random(3, "quotes")
        lost_hi = channel.add_random(4, "quotes")
        end = channel.add([quote2(256 + number, 3100 + number, 3120 + number, 20 + number)])
        a_port, b_port = line_ports(number)
        warmup(case, channel, a_port, b_port)
        start = WARMUP_NS + 60 * number + rng.randint(0, 20)
        send_lines(case, channel, [(1, lost_lo), (lost_lo, lost_hi)], start, 400, lost={1})
        index = number // 4 * 2 + number % 2
        at = burst_ns + slot_ns * index + (slot_ns // 2 if a_port == 2 else 0)
        case.send(a_port, channel, 0, lost_hi, end, at)
        ahead[number] = case.frames[a_port][-1]
        case.send(b_port, channel, 1, lost_hi, end, at + 2000)
        heartbeats(case, channel, ((0, a_port), (1, b_port)), end, burst_ns + 12000 + 20 * number)
    for port in range(PORTS):
        case.schedule(port)
    first = min(frame.time_ns for frame in ahead.values())
    for number, frame in ahead.items():
        late = (Decimal(1000) * (frame.time_ns - first) / CORE_PS).to_integral_value(
            rounding="ROUND_HALF_UP")
        case.channels[number].window = window - int(late)
    case.write()


RECOVERY_CASES = {
    "replay_on": case_replay_on,
    "replay_timeout": case_replay_timeout,
    "replay_refresh": case_replay_refresh,
    "replay_truncated": case_replay_truncated,
    "replay_cut_record": case_replay_cut_record,
    "session_sweep": case_session_sweep,
    "gap_merge": case_gap_merge,
    "abort_replay": case_abort_replay,
    "host_regs": case_host_regs,
    "mixed_1": lambda out, seed: case_mixed(out, seed, "mixed_1"),
    "mixed_2": lambda out, seed: case_mixed(out, seed + 1, "mixed_2"),
    "mixed_3": lambda out, seed: case_mixed(out, seed + 2, "mixed_3"),
    "ce_reuse_extends_record": case_ce_reuse_extends_record,
    "ce_recovered_then_merge": case_ce_recovered_then_merge,
    "ce_replay_two_flips": case_ce_replay_two_flips,
}


# LOAD CASES, GENERATED AT TEST TIME

def case_load(out, seed, name, messages, gap_ratio=0, gap_channel=-1, lag_channel=-1,
              mixed_split=False, warm=False, template=MOLD, lag_ns=3000, lag_window=4000):
    case = Case(name, out)
    rng = random.Random(seed)
    per_channel = messages // 16
    origin = WARMUP_NS if warm else 0
    for number in range(16):
        group = number // 8
        window = lag_window if number == lag_channel else 4000
        channel = case.channel(number, template=template,
                               keys=range(128 * group, 128 * group + 128), window=window, cap=56,
                               seed=seed)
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
            lag = lag_ns if (number == lag_channel and line == 1) else 0
            for index, (lo, hi) in enumerate(ranges):
                case.send(port, channel, line, lo, hi, origin + index * 16 + (number % 8) + lag)
    case.write(Decimal(gap_ratio))


def case_load_holes(out, seed, name, messages, lag_channels=(), gap_channels=(), window=4000,
                    gap_ratio="0.15"):
    # Load after the warm-up, with one hole on each listed channel, spread over the run. A lagging
    # B fills what A loses on the lag channels, and the gap channels lose a packet on both lines
    # and have replay on. Idle beats after each frame, 15% of its length, bring the book to about
    # 70% of its rate.
    case = Case(name, out)
    rng = random.Random(seed)
    per_channel = messages // 16
    holes = list(lag_channels) + list(gap_channels)
    for number in range(16):
        group = number // 8
        channel = case.channel(number, keys=range(128 * group, 128 * group + 128), window=window,
                               cap=56, replay=int(number in gap_channels), seed=seed)
        end = channel.add_random(per_channel, "quotes")
        ranges = split_range(1, end, rng, 24, 40) + [(end, end)]
        lost = None
        if number in holes:
            lost = ranges[(holes.index(number) + 1) * (len(ranges) - 1) // (len(holes) + 1)]
            if number in gap_channels:
                case.archive(channel, *lost)
        a_port, b_port = 2 * group, 2 * group + 1
        warmup(case, channel, a_port, b_port)
        # A port sends back to back in due order, and a due time 24 ns later puts B's copy about
        # one and a half rounds of the port's eight channels behind A, about 3 us
        for line, port in ((0, a_port), (1, b_port)):
            lag = 24 if number in lag_channels and line == 1 else 0
            for index, (lo, hi) in enumerate(ranges):
                if (lo, hi) == lost and (line == 0 or number in gap_channels):
                    continue
                case.send(port, channel, line, lo, hi, WARMUP_NS + index * 16 + number % 8 + lag)
    case.write(Decimal(gap_ratio))


def case_load_packetized(out, seed, name, messages):
    # A and B both in packets of 9 messages, B's boundaries shifted by 4, so every packet decided
    # after the other line's overlaps its head and extends past it. Each packet then crosses the
    # merge whole and every unique byte crosses twice. Frames of a port are due one slot apart,
    # 236 bytes of UDP payload at 19.25 Gb/s, just above the specification's 19.2.
    case = Case(name, out)
    per_channel = messages // 16
    skews = (-150, -90, -40, 0, 20, 60, 110, 170)
    size = 9
    shift = 4
    payload_bytes = len(MOLD.header_bytes(1, 1, size)) + size * MOLD.msg_bytes
    slot_ns = Decimal(payload_bytes * 8) / Decimal("19.25")
    for number in range(16):
        group = number // 8
        channel = case.channel(number, keys=range(128 * group, 128 * group + 128), window=4000,
                               cap=56, seed=seed)
        end = channel.add_random(per_channel, "quotes")
        a_ranges = [(lo, min(lo + size, end)) for lo in range(1, end, size)]
        b_ranges = [(1, 1 + shift)] + [(lo, min(lo + size, end)) for lo in range(1 + shift, end, size)]
        a_port, b_port = 2 * group, 2 * group + 1
        warmup(case, channel, a_port, b_port)

        # message m is due when its line's frame of it would start
        def due(seq):
            return WARMUP_NS + (Decimal(seq - 1) / size * 8 + number % 8) * slot_ns
        for lo, hi in a_ranges:
            case.send(a_port, channel, 0, lo, hi, due(lo) + skews[number % 8])
        for lo, hi in b_ranges:
            case.send(b_port, channel, 1, lo, hi, due(lo))
    case.write()


# Quote seeds of the sub-runs of load_packetized_abort on feed seed 1
PACKETIZED_ABORT_SEEDS = (1, 2, 3, 4, 5, 6, 7, 8)


def case_load_packetized_abort(out, seed, name, messages):
    # Channel 10 on ports 0 (A) and 1 (B), channel 11 on ports 2 and 3, both lines of 20-message
    # packets, B's first one of 19. Every packet is due when its first message is, at 10 ns a
    # message from the same start, so each line sends a packet every 200 ns and B's packets lead
    # A's by one message. One case per sub-run, each with quotes from a seed of its own.
    size = 20
    message_ns = Decimal(10)
    for run, quote_seed in enumerate(PACKETIZED_ABORT_SEEDS):
        case = Case(f"{name}_{run}", out)
        for number, a_port in ((10, 0), (11, 2)):
            first = 16 * (number - 10)
            channel = case.channel(number, keys=range(first, first + 16), window=3000, cap=56,
                                   seed=quote_seed + 1000 * (seed - 1))
            end = channel.add_random(messages, "quote2")
            a_ranges = [(lo, min(lo + size, end)) for lo in range(1, end, size)]
            b_ranges = [(1, size)] + [(lo, min(lo + size, end)) for lo in range(size, end, size)]
            for line, port, ranges in ((0, a_port, a_ranges), (1, a_port + 1, b_ranges)):
                for lo, hi in ranges:
                    case.send(port, channel, line, lo, hi, (lo - 1) * message_ns)
        case.write()


def case_load_refill(out, seed, name, messages):
    # One channel alone on each pair of ports, A and B back to back at line rate with B lagging
    # by about two packets on channel 0 and four on channel 1. A loses three packets, and each
    # hole is filled by B's copy while A's later packets keep arriving at line rate.
    case = Case(name, out)
    rng = random.Random(seed)
    per_channel = messages // 2
    lags = (600, 1200)
    for number in range(2):
        channel = case.channel(number, keys=range(64 * number, 64 * number + 64), window=4000,
                               cap=56, seed=seed)
        end = channel.add_random(per_channel, "quotes")
        ranges = split_range(1, end, rng, 24, 40) + [(end, end)]
        lost = {len(ranges) * part // 4 + number for part in (1, 2, 3)}
        a_port, b_port = 2 * number, 2 * number + 1

        # both lines keep one timeline of frames back to back, so a lost packet leaves A idle
        at = Decimal(0)
        for index, (lo, hi) in enumerate(ranges):
            if index not in lost:
                case.send(a_port, channel, 0, lo, hi, at)
            case.send(b_port, channel, 1, lo, hi, at + lags[number])
            at += Decimal(len(channel.payload(lo, hi)) + 42 + 24) * 8 / 25
    case.write()


def case_load_lockstep(out, seed, name, messages):
    # A and B copies of two streams in lockstep on all four ports: channels 0 to 3 on ports 0 and
    # 1, channels 4 to 7 on ports 2 and 3, and every frame of one slot has the same length on
    # every port, so the four headers arrive together. Idle beats after each frame, half its
    # length, keep the book at about 60% of its rate.
    case = Case(name, out)
    rng = random.Random(seed)
    per_channel = messages // 8
    ranges = split_range(1, per_channel + 1, rng, 8, 30)
    ranges.append((ranges[-1][1], ranges[-1][1]))
    for number in range(8):
        channel = case.channel(number, keys=range(32 * number, 32 * number + 32), window=4000,
                               seed=seed)
        channel.add_random(per_channel, "quotes")
    for index, (lo, hi) in enumerate(ranges):
        for pair in range(4):
            for group in range(2):
                channel = case.channels[pair + 4 * group]
                for line in range(2):
                    case.send(2 * group + line, channel, line, lo, hi, 4 * index + pair)
    case.write(Decimal("0.5"))


def case_start_all(out, seed, name, messages):
    # Every channel's first packet on both lines at once, A and B on all four ports, then the
    # rest back to back at line rate
    case = Case(name, out)
    rng = random.Random(seed)
    per_channel = max(24, messages // 64)
    for number in range(64):
        channel = case.channel(number, keys=range(64 * (number // 4), 64 * (number // 4) + 64),
                               window=4000, cap=16, seed=seed)
        end = channel.add_random(per_channel, "quotes")
        ranges = split_range(1, end, rng, 10, 20) + [(end, end)]
        pair = 2 * (number // 32)
        a_port = pair + number % 2
        b_port = pair + 1 - number % 2
        for line, port in ((0, a_port), (1, b_port)):
            for index, (lo, hi) in enumerate(ranges):
                case.send(port, channel, line, lo, hi, index * 40 + number % 32)
    case.write()


def case_first_abort(out, seed):
    # The first packet of each channel is cut by the tests, and the other line's copy overlaps it
    # and comes after it has ended. Channels 0 and 1 lose A's first packet, channels 2 and 3 B's.
    # A second session follows on both lines.
    case = Case("first_abort", out)
    for number in range(4):
        channel = case.channel(number, keys=range(8 * number, 8 * number + 8), window=3000,
                               seed=seed)
        first_end = channel.add_random(60, "quotes")
        channel.new_session(1)
        second_end = channel.add_random(30, "quotes")
        ports = line_ports(number)
        cut_line = 0 if number < 2 else 1
        other = 1 - cut_line
        start = 200 + 400 * number
        case.mark(ports[cut_line], "first", number)
        case.send(ports[cut_line], channel, cut_line, 1, 25, start, session=1)
        case.send(ports[other], channel, other, 10, 40, start + 2000, session=1)
        at = Decimal(start + 2600)
        for lo, hi in ((40, 50), (50, first_end)):
            case.send(ports[cut_line], channel, cut_line, lo, hi, at, session=1)
            case.send(ports[other], channel, other, lo, hi, at + 150, session=1)
            at += 600
        at += 1000
        case.mark(ports[other], "session", number)
        for lo, hi in ((1, 12), (12, second_end), (second_end, second_end)):
            case.send(ports[other], channel, other, lo, hi, at, session=2)
            case.send(ports[cut_line], channel, cut_line, lo, hi, at + 200, session=2)
            at += 600
    case.write()


def case_skew_packetized(out, seed):
    # A and B packetized differently with overlapping ranges. A leads in the first half and B in
    # the second, by a skew that differs per channel.
    case = Case("skew_packetized", out)
    rng = random.Random(seed)
    skews = (30, 60, 100, 150, 250, 400, 700, 1200)
    step = 50
    for number in range(8):
        channel = case.channel(number, keys=range(16 * number, 16 * number + 16), window=6000,
                               seed=seed)
        end = channel.add_random(200, "quotes")
        half = end // 2
        a_ranges = split_range(1, end, rng, 3, 9) + [(end, end)]
        b_ranges = split_range(1, end, rng, 5, 14) + [(end, end)]
        a_port, b_port = line_ports(number)
        warmup(case, channel, a_port, b_port)
        skew = skews[number]
        base = WARMUP_NS + 37 * number
        for line, port, ranges in ((0, a_port, a_ranges), (1, b_port, b_ranges)):
            for lo, hi in ranges:
                at = base + step * lo
                if lo < half:
                    at += skew if line == 1 else 0
                else:
                    at += 2 * skew + (skew if line == 0 else 0)
                case.send(port, channel, line, lo, hi, at)
    case.write()


def case_late_abort_skew(out, seed):
    # Each channel's long packet on A is cut by the test, and B carries the same packets with a
    # lag of its own, from 60 ns to 2.5 us. Channels 0 to 3 share ports 0 and 1 one after another,
    # and channels 4 to 7 ports 2 and 3. A leaves 3 us after the long packet, so the abort is
    # reported before A's next packet of the channel is decided.
    case = Case("late_abort_skew", out)
    lags = (60, 200, 520, 1000, 300, 340, 2500, 700)
    for number in range(8):
        channel = case.channel(number, keys=range(16 * number, 16 * number + 16), window=6000,
                               replay=1, seed=seed)
        end = channel.add_random(100, "quotes")
        plan = [(1, 11, 1500), (11, 21, 1500), (21, 71, 3000), (71, 81, 1500), (81, end, 1500),
                (end, end, 0)]
        a_port = 2 * (number // 4)
        at = Decimal(1000 + 16000 * (number % 4))
        for lo, hi, step in plan:
            if lo == 21:
                case.mark(a_port, "long", number)
            case.send(a_port, channel, 0, lo, hi, at)
            case.send(a_port + 1, channel, 1, lo, hi, at + lags[number])
            at += step
    case.write()


def phase_line(channel, from_ns, **changes):
    settings = dict(enable=channel.enable, mode=channel.mode, template=channel.template,
                    venue=channel.venue, replay=channel.replay, every=channel.every,
                    window=channel.window, cap=channel.cap, timeout=channel.timeout)
    settings.update(changes)
    template = settings["template"]
    fields = [channel.number, from_ns, settings["enable"], settings["mode"], template.number,
              settings["venue"], int(template.ticker()), settings["replay"], settings["every"],
              settings["window"], settings["cap"], settings["timeout"]]
    return "phase " + " ".join(str(value) for value in fields)


def case_cfg_change(out, seed):
    # Channels 0 to 4 change their settings twice while channels 5 to 12 keep all four ports
    # loaded. Each changed channel is quiet for 10 us around a change, and the phases start at
    # PHASE_NS. Channel 0 changes the arbitration mode, 1 the template and key kind, 2 the wait
    # window, 3 and 4 replay and the output mode.
    case = Case("cfg_change", out)
    rng = random.Random(seed)
    phase_ns = (WARMUP_NS, WARMUP_NS + 16000, WARMUP_NS + 32000)
    packet_ns = 500
    packets = 12
    for number in range(5, 13):
        channel = case.channel(number, keys=range(16 * number, 16 * number + 16), seed=seed)
        end = channel.add_random(12 * 5 * packets, "quotes")
        a_port, b_port = line_ports(number)
        warmup(case, channel, a_port, b_port)
        ranges = split_range(1, end, rng, 4, 8) + [(end, end)]
        stream(case, a_port, channel, 0, ranges, WARMUP_NS - 2000 + 31 * number, 48000 // len(ranges),
               vlan_every=5)
        stream(case, b_port, channel, 1, ranges, WARMUP_NS - 1800 + 31 * number,
               48000 // len(ranges), options_every=4)

    settings = {
        0: [dict(), dict(mode=ARB_A_ONLY), dict(mode=2)],
        1: [dict(), dict(template=MOLD_TICKER), dict(template=MOLD)],
        2: [dict(), dict(window=300), dict(window=4000)],
        3: [dict(), dict(replay=1, every=0), dict(replay=0, every=1)],
        4: [dict(replay=1, every=0), dict(replay=0, every=1), dict(replay=1, every=0)],
    }
    for number, phases in settings.items():
        # Channels 3 and 4 declare soon, so that the replay answer comes before the next change
        channel = case.channel(number, keys=range(16 * number, 16 * number + 16),
                               window=1000 if number in (3, 4) else 4000, seed=seed,
                               **phases[0])
        a_port, b_port = line_ports(number)
        warmup(case, channel, a_port, b_port)
        for index, changes in enumerate(phases):
            template = changes.get("template", MOLD if index else channel.template)
            if index > 0:
                case.lines.append(phase_line(channel, phase_ns[index], **changes))
            if template is not MOLD:
                case.extra_templates.add(template.number)
                for instrument in channel.keys:
                    case.lines.append(
                        f"ticker {channel.venue} {ticker_of(instrument).hex()} {instrument}")
            saved = channel.template
            channel.template = template
            lo = channel.next_seq[channel.session]
            messages = [channel.random_message("quotes") for _ in range(5 * packets)]
            # Repeated quotes change no view, so consolidated phases send fewer records
            for position in range(0, len(messages), 6):
                messages.insert(position + 1, dict(messages[position]))
            end = channel.add(messages)
            channel.template = saved
            ranges = split_range(lo, end, rng, 5, 7)
            lost = len(ranges) // 2
            lost_a = lost_b = False
            if number == 0:
                lost_a, lost_b = index == 1, index == 2
            elif number == 2:
                lost_a = True
            elif number in (3, 4):
                lost_a = lost_b = index == 1
            skew = 1500 if number == 2 else 150
            at = Decimal(phase_ns[index] + 23 * number)
            for position, (first, last) in enumerate(ranges):
                if position == lost and lost_a and lost_b:
                    case.archive(channel, first, last)
                if not (position == lost and lost_a):
                    case.send(a_port, channel, 0, first, last, at, template=template)
                if not (position == lost and lost_b):
                    case.send(b_port, channel, 1, first, last, at + skew, template=template)
                at += packet_ns
        # The last sequence is shown by a heartbeat on both lines
        end = channel.next_seq[channel.session]
        case.send(a_port, channel, 0, end, end, phase_ns[2] + 9000)
        case.send(b_port, channel, 1, end, end, phase_ns[2] + 9200)
    case.write()


# TICKER MAP UNDER HOST COMMANDS

TICKER_BUCKETS = 10240 // 8


def splitmix64(value):
    value = (value + 0x9E3779B97F4A7C15) & (1 << 64) - 1
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & (1 << 64) - 1
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & (1 << 64) - 1
    return value ^ (value >> 31)


TICKER_MASKS = tuple(tuple(splitmix64(16 * table + bit) for bit in range(16)) for table in range(2))


def ticker_bucket(key, table):
    value = int.from_bytes(key, "big")
    hashed = sum((bin(value & mask).count("1") & 1) << bit
                 for bit, mask in enumerate(TICKER_MASKS[table]))
    return (hashed * TICKER_BUCKETS) >> 16


def tickers_in_bucket(prefix, table, bucket, count, start=0):
    found = []
    number = start
    while len(found) < count:
        key = b"%s%05d" % (prefix, number)
        if ticker_bucket(key, table) == bucket:
            found.append(key)
        number += 1
    return found, number


# Tickers the test changes at run time and their first instruments (-1 absent)
HITLESS_CHANGED = ((b"NEWTCK00", -1), (b"GONETK00", 201), (b"MOVETK00", 202))


def case_ticker_hitless(out, seed):
    # Eight ticker channels at line rate, A and B on all four ports, quote three tickers that the
    # host inserts, deletes and moves while they run, beside eight neighbours that fill both
    # candidate buckets of the inserted ticker, so its first insert must move one of them.
    case = Case("ticker_hitless", out)
    rng = random.Random(seed)
    new_key = HITLESS_CHANGED[0][0]
    home = ticker_bucket(new_key, 0), ticker_bucket(new_key, 1)
    fillers, table1_neighbours = [], []
    number = 0
    while len(table1_neighbours) < 4:
        key = b"NBR%05d" % number
        number += 1
        if ticker_bucket(key, 1) != home[1] or ticker_bucket(key, 0) == home[0]:
            continue
        # Four fillers in its table 0 bucket push this neighbour into the shared table 1 bucket
        prefix = b"FL%d" % len(table1_neighbours)
        group, _ = tickers_in_bucket(prefix, 0, ticker_bucket(key, 0), 4)
        fillers += group
        table1_neighbours.append(key)
    table0_neighbours, _ = tickers_in_bucket(b"NBZ", 0, home[0], 4)
    table = [(key, 220 + index) for index, key in enumerate(fillers)]
    table += [(key, 214 + index) for index, key in enumerate(table1_neighbours)]
    table += [(key, 210 + index) for index, key in enumerate(table0_neighbours)]
    table += [(key, instrument) for key, instrument in HITLESS_CHANGED[1:]]
    plain = [(b"PLN%05d" % index, 240 + index) for index in range(8)]
    table += plain
    neighbours = table0_neighbours + table1_neighbours
    changed = [key for key, _ in HITLESS_CHANGED]
    for number in range(8):
        channel = case.channel(number, template=MOLD_TICKER, keys=[], window=4000, cap=16,
                               seed=seed)
        for key, instrument in table:
            case.lines.append(f"ticker {channel.venue} {key.hex()} {instrument}")
        messages = []
        for _ in range(900):
            roll = rng.random()
            if roll < 0.45:
                key = rng.choice(changed)
            elif roll < 0.85:
                key = rng.choice(neighbours)
            elif roll < 0.93:
                key = rng.choice(fillers)
            else:
                key = rng.choice(plain)[0]
            messages += grid_messages(channel, rng, 1, 2, keys=[key])
        end = channel.add(messages)
        ranges = split_range(1, end, rng, 3, 8) + [(end, end)]
        a_port, b_port = number % 4, (number + 2) % 4
        warmup(case, channel, a_port, b_port)
        for line, port in ((0, a_port), (1, b_port)):
            for index, (lo, hi) in enumerate(ranges):
                case.send(port, channel, line, lo, hi, WARMUP_NS + index * 16 + number + 8 * line)
    case.lines = list(dict.fromkeys(case.lines))
    case.write()


# BOOK AT FULL RATE, ONE INSTRUMENT ACROSS EVERY VENUE

def case_venue_burst(out, seed):
    # In each round all eight venues send a packet on the round's instrument together, A only and
    # two channels a port, so the book takes their updates back to back. Venue 3 holds the best
    # bid and venue 5 the best ask, and each clears its side somewhere in every packet before
    # quoting it again. Venue 6 halts and resumes in alternate rounds.
    case = Case("venue_burst", out)
    rng = random.Random(seed)
    channels = [case.channel(number, mode=ARB_A_ONLY, keys=range(4), window=3000, seed=seed)
                for number in range(8)]
    for number, channel in enumerate(channels):
        bid = 5006 if number == 3 else 4990 + number
        ask = 5010 if number == 5 else 5030 - number
        channel.add([quote2(key, bid, ask, 50 + number) for key in range(4)])
    rounds = 40
    for round_number in range(rounds):
        key = round_number % 4
        clear_at = 1 + round_number % 9
        for number, channel in enumerate(channels):
            burst = []
            for index in range(12):
                subject = key if index % 5 != 4 else (key + 1) % 4
                if number == 3 and index == clear_at:
                    burst.append({"code": CODE_CLEAR, "key": subject, "side": "B"})
                elif number == 3 and index == clear_at + 2:
                    burst.append(quote1(subject, "B", 5005 + rng.randint(0, 3), 9 + index))
                elif number == 5 and index == 11 - clear_at:
                    burst.append({"code": CODE_CLEAR, "key": subject, "side": "S"})
                elif number == 5 and index == 11 - clear_at + 1:
                    burst.append(quote1(subject, "S", 5009 + rng.randint(0, 3), 9 + index))
                elif number == 6 and index == 6:
                    burst.append(halt(subject, 1 - round_number % 2))
                elif number == 3:
                    burst.append(quote2(subject, 5005 + rng.randint(0, 3), 5016 + rng.randint(0, 9),
                                        10 + rng.randint(0, 90)))
                elif number == 5:
                    burst.append(quote2(subject, 4990 + rng.randint(0, 12), 5009 + rng.randint(0, 3),
                                        10 + rng.randint(0, 90)))
                else:
                    burst.append(quote2(subject, 4990 + rng.randint(0, 12),
                                        5014 + rng.randint(0, 12), 10 + rng.randint(0, 90)))
            channel.add(burst)
    for number, channel in enumerate(channels):
        port = number // 2
        end = channel.next_seq[1]
        ranges = [(1, 5)] + [(5 + 12 * index, 17 + 12 * index) for index in range(rounds)]
        ranges.append((end, end))
        case.send(port, channel, 0, 1, 1, 50 + 20 * number)
        at = Decimal(WARMUP_NS)
        for lo, hi in ranges:
            case.send(port, channel, 0, lo, hi, at + 3 * (number % 2))
            at += 600
    case.write()


# BOOK OWNERSHIP, PROVISIONAL PACKETS AND CUT HEADERS

def quote_sized(key, bid, bid_size, ask, ask_size):
    return {"code": CODE_QUOTE2, "key": key, "bid_price": bid, "bid_size": bid_size,
            "ask_price": ask, "ask_size": ask_size}


def case_replay_merge_owner(out, seed):
    # Channels 7 and 15 both write venue 1, whose locates 0 to 2 are instruments 300 to 302.
    # Channel 15 loses a packet, then a second one during its pass, so it is merge-stale when it
    # quotes instrument 300 live after channel 7's own gap. The test replays channel 7's loss.
    case = Case("replay_merge_owner", out)
    owner = case.channel(7, venue=1, keys=(), replay=1, window=40, cap=56, seed=seed)
    writer = case.channel(15, venue=1, keys=(), window=40, cap=56, seed=seed)
    case.lines += [f"map 1 {locate} {300 + locate}" for locate in range(3)]
    owner.add([quote2(0, 1000, 1100, 4), quote_sized(0, 990, 5, 1110, 5), quote2(2, 2000, 2100)])
    writer.add([quote2(1, 1500, 1600), quote2(1, 1501, 1601), quote2(1, 1502, 1602),
                quote2(1, 1503, 1603), quote2(1, 1504, 1604), quote_sized(0, 1005, 7, 1095, 7)])
    plan = ((writer, (1, 2), 1100), (owner, (1, 2), 1000), (writer, (3, 4), 3000),
            (writer, (5, 6), 5000), (owner, (3, 4), 7000), (writer, (6, 7), 9000))
    for channel, (lo, hi), at in plan:
        a_port = 0 if channel is owner else 2
        if channel is writer and lo == 6:
            case.mark(a_port, "refresh", channel.number)
        case.send(a_port, channel, 0, lo, hi, at)
        case.send(a_port + 1, channel, 1, lo, hi, at + 200)
    for channel, lo in ((writer, 2), (writer, 4), (owner, 2)):
        case.archive(channel, lo, lo + 1)
    case.write()


def case_provisional_filled(out, seed):
    # Packets of two messages. A leaves [3, 5) open below the run [5, 7), then sends [9, 11)
    # while B's [3, 5) follows 5 ns behind, so the hole is filled between the header and the
    # end of A's packet.
    case = Case("provisional_filled", out)
    channel = case.channel(3, keys=range(8), window=6000, cap=4, seed=seed)
    channel.add_random(18, "quotes")
    packets = [(1 + 2 * index, 3 + 2 * index) for index in range(9)]
    a_port, b_port = line_ports(3)
    at = Decimal(1000)
    steps = ((0, 0, 0), (1, 0, 200), (0, 2, 600), (0, 4, 600), (1, 1, 5), (0, 5, 595),
             (1, 2, 200), (0, 6, 400), (1, 3, 200), (0, 7, 400), (0, 8, 600), (1, 5, 600),
             (1, 6, 600), (1, 7, 600), (1, 8, 600))
    for line, packet, delay in steps:
        at += delay
        lo, hi = packets[packet]
        if packet == 4 or (line == 1 and packet == 1):
            case.mark(b_port if line else a_port, "race", line)
        case.send(b_port if line else a_port, channel, line, lo, hi, at)
    case.write()


def case_reserve_fill_count(out, seed):
    # Channels 6 and 7 lose [5, 9) on both lines, then store 40-message packets on A, four pages
    # each, until they hold 48 and 8 pages and only the reserve is free. Channel 5 then sends
    # [9, 49) on A above its missing [5, 9), and B's [5, 9) starts 12 receive cycles later. B's
    # [9, 49) is held by the test until A's copy has ended.
    case = Case("reserve_fill_count", out)
    race_ns = 16000
    for number, stored in ((6, 12), (7, 2)):
        channel = case.channel(number, keys=range(8), window=60000, cap=56, seed=seed)
        channel.add_random(8, "quotes")
        ranges = [(1, 5), (5, 9)]
        for _ in range(stored):
            lo = ranges[-1][1]
            ranges.append((lo, channel.add_random(40, "quotes")))
        send_lines(case, channel, ranges, 1000 + 100 * (number - 6), 400, lost={1},
                   a_only=range(2, len(ranges)), marks={len(ranges) - 1: [("stored", number)]})

    channel = case.channel(5, keys=range(8), window=60000, cap=56, seed=seed)
    channel.add_random(8, "quotes")
    end = channel.add_random(40, "quotes")
    a_port, b_port = line_ports(5)
    send_lines(case, channel, [(1, 5)], 1000, 400)
    case.mark(a_port, "race", 0)
    case.send(a_port, channel, 0, 9, end, race_ns)
    case.mark(b_port, "race", 1)
    case.send(b_port, channel, 1, 5, 9, race_ns + 12 * BEAT_NS)
    case.mark(b_port, "fill", 5)
    case.send(b_port, channel, 1, 9, end, race_ns + 200, hold=1)
    case.write()


def case_header_cut(out, seed):
    # Channel 0 sends a heartbeat five sequences beyond next on A, which the test cuts with an
    # FCS error. Channels 1 and 2 each send a four-message packet on A that the test cuts with a
    # receive reset before its first message ends, B trailing by 300 ns on channel 1 and by 5 ns
    # on channel 2.
    case = Case("header_cut", out)
    for number in range(3):
        channel = case.channel(number, keys=range(8 * number, 8 * number + 8), window=600,
                               seed=seed)
        channel.add_random(12, "quotes")
        a_port, b_port = (0, 1) if number == 0 else (2, 3)
        at = Decimal(1000 + 12000 * number)
        lag = 5 if number == 2 else 300
        for index, (lo, hi) in enumerate(((1, 5), (5, 9), (9, 13), (13, 13))):
            if number == 0 and index == 2:
                case.mark(a_port, "heartbeat", number)
                case.send(a_port, channel, 0, 14, 14, at - 600)
            if number > 0 and index == 1:
                case.mark(a_port, "reset", number)
            case.send(a_port, channel, 0, lo, hi, at)
            case.send(b_port, channel, 1, lo, hi, at + (lag if index == 1 else 200))
            at += 1200
    case.write()


def case_reduced_tables(out, seed):
    # Four channels inside the reduced build, and a frame on port 0 to the A group of channel 20,
    # which the reduced build does not have
    case = Case("reduced_tables", out)
    rng = random.Random(seed)
    for number in range(4):
        channel = case.channel(number, venue=number, keys=range(8 * number, 8 * number + 8),
                               window=600, seed=seed)
        end = channel.add_random(24, "quotes")
        send_lines(case, channel, split_range(1, end, rng, 4, 8) + [(end, end)],
                   1000 + 150 * number, 450)
    outside = Channel(20, keys=range(4), seed=seed)
    outside.add_random(4, "quotes")
    case.mark(0, "outside", 20)
    case.send(0, outside, 0, 1, 5, 6000)
    case.write()


# SESSIONS

def use_session(channel, number, start_seq):
    channel.session = number
    channel.sessions.setdefault(number, {})
    channel.next_seq.setdefault(number, start_seq)


def case_restart_below_first(out, seed):
    # B's one-message packet [1, 2) is cut by the test, and B's [2, 7) starts the session 35 ns
    # behind it, once the cut has been reported. A's copies follow B's [2, 7) by 13 ns, [1, 2)
    # first, so A's [1, 2) is decided before B's [2, 7) ends.
    case = Case("restart_below_first", out)
    channel = case.channel(25, template=OFFSET, keys=range(8), window=3000, seed=seed)
    use_session(channel, 0x25, 1)
    end = channel.add_random(12, "quotes")
    b_port, a_port = 0, 2
    case.mark(b_port, "first", 25)
    case.send(b_port, channel, 1, 1, 2, 1000)
    case.mark(b_port, "start", 25)
    case.send(b_port, channel, 1, 2, 7, 1060)
    case.mark(a_port, "below", 25)
    case.send(a_port, channel, 0, 1, 2, 1073)
    case.send(a_port, channel, 0, 2, 7, 1073)
    at = Decimal(3000)
    for lo, hi in ((7, 10), (10, end), (end, end)):
        case.send(a_port, channel, 0, lo, hi, at)
        case.send(b_port, channel, 1, lo, hi, at + 200)
        at += 600
    case.write()


def case_lagging_session(out, seed):
    # A starts session 0x51 with [1, 51) while B still carries session 0x50, whose [7000, 7002)
    # starts 30 receive cycles after A's first beat. Both lines then carry session 0x51.
    case = Case("lagging_session", out)
    channel = case.channel(32, template=OFFSET, keys=range(8), window=3000, seed=seed)
    use_session(channel, 0x50, 7000)
    channel.add_random(2, "quotes")
    use_session(channel, 0x51, 1)
    end = channel.add_random(68, "quotes")
    a_port, b_port = 0, 1
    case.mark(a_port, "first", 32)
    case.send(a_port, channel, 0, 1, 51, 1000, session=0x51)
    case.mark(b_port, "old", 32)
    case.send(b_port, channel, 1, 7000, 7002, Decimal(1000) + 30 * BEAT_NS, session=0x50)
    case.send(b_port, channel, 1, 1, 51, 1100, session=0x51)
    send_lines(case, channel, [(lo, lo + 3) for lo in range(51, end, 3)], 2500, 600,
               session=0x51)
    case.write()


def case_malformed_first(out, seed):
    # The first packet of channel 40 has a zero-length first message and a good FCS. Both lines
    # start the channel later from [5003, 5006).
    case = Case("malformed_first", out)
    channel = case.channel(40, template=OFFSET, keys=range(8), window=3000, seed=seed)
    use_session(channel, 0x9999, 5000)
    channel.add_random(9, "quotes")
    channel.sessions[0x9999][5000]["length"] = (0x10000 - OFFSET.adjust) & 0xFFFF
    a_port = 0
    case.mark(a_port, "first", 40)
    case.send(a_port, channel, 0, 5000, 5003, 1000)
    send_lines(case, channel, [(5003, 5006), (5006, 5009), (5009, 5009)], 9000, 600)
    case.write()


def case_replaced_start(out, seed):
    # A starts session 0x51 with [900, 950). B's [10, 12) of session 0x52 starts 46 core cycles
    # after A's first beat and replaces the unconfirmed start. Both lines go on in 0x52.
    case = Case("replaced_start", out)
    channel = case.channel(41, template=OFFSET, keys=range(8), window=3000, seed=seed)
    use_session(channel, 0x51, 900)
    channel.add_random(50, "quotes")
    use_session(channel, 0x52, 10)
    end = channel.add_random(8, "quotes")
    a_port, b_port = 2, 3
    case.mark(a_port, "first", 41)
    case.send(a_port, channel, 0, 900, 950, 1000, session=0x51)
    case.mark(b_port, "replacing", 41)
    case.send(b_port, channel, 1, 10, 12, Decimal(1000) + Decimal(46 * 5) / 3, session=0x52)
    at = Decimal(2500)
    for lo, hi in ((10, 12), (12, 15), (15, end), (end, end)):
        if lo > 10:
            case.send(b_port, channel, 1, lo, hi, at + 200, session=0x52)
        case.send(a_port, channel, 0, lo, hi, at, session=0x52)
        at += 600
    case.write()


def case_held_session_resume(out, seed):
    # A starts session 0x51 with [1, 4) and [4, 7), so the start takes hold. B then sends the last
    # packet of its old session 0x50, and afterwards 0x51's [1, 4) and [4, 7), before both lines
    # go on in 0x51. Each step starts microseconds after the one before it has been decided.
    case = Case("held_session_resume", out)
    channel = case.channel(31, template=OFFSET, keys=range(8), window=60000, seed=seed)
    use_session(channel, 0x50, 7000)
    channel.add_random(2, "quotes")
    use_session(channel, 0x51, 1)
    end = channel.add_random(24, "quotes")
    a_port, b_port = 0, 1
    case.mark(a_port, "first", 31)
    case.send(a_port, channel, 0, 1, 4, 1000, session=0x51)
    case.mark(a_port, "second", 31)
    case.send(a_port, channel, 0, 4, 7, 2000, session=0x51)
    case.mark(b_port, "old", 31)
    case.send(b_port, channel, 1, 7000, 7002, 6000, session=0x50)
    case.mark(b_port, "resume", 31)
    case.send(b_port, channel, 1, 1, 4, 9000, session=0x51)
    case.mark(b_port, "copy", 31)
    case.send(b_port, channel, 1, 4, 7, 12000, session=0x51)
    send_lines(case, channel, [(lo, lo + 3) for lo in range(7, end, 3)], 15000, 600,
               marks={0: [("live", 31)]}, session=0x51, ports=(a_port, b_port))
    case.write()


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
    "arb_modes": case_arb_modes,
    "templates": case_templates,
    "ticker_keys": case_ticker_keys,
    "output_modes": case_output_modes,
    "header_errors": case_header_errors,
    "match_book": case_match_book,
    "first_abort": case_first_abort,
    "skew_packetized": case_skew_packetized,
    "cfg_change": case_cfg_change,
    "ticker_hitless": case_ticker_hitless,
    "venue_burst": case_venue_burst,
    "late_abort_skew": case_late_abort_skew,
    "hole_burst": case_hole_burst,
    "replay_merge_owner": case_replay_merge_owner,
    "provisional_filled": case_provisional_filled,
    "reserve_fill_count": case_reserve_fill_count,
    "header_cut": case_header_cut,
    "reduced_tables": case_reduced_tables,
    "restart_below_first": case_restart_below_first,
    "lagging_session": case_lagging_session,
    "malformed_first": case_malformed_first,
    "replaced_start": case_replaced_start,
    "held_session_resume": case_held_session_resume,
}
CASES.update(RECOVERY_CASES)

LOADS = {
    "load_full": dict(mixed_split=True),
    "load_latency": dict(lag_channel=3),
    "load_held": dict(),
    "load_gap_held": dict(gap_channel=0, warm=True),
    "load_half": dict(gap_ratio=1, gap_channel=0, warm=True),
    "load_offsets": dict(mixed_split=True, warm=True, template=OFFSET),
    "load_abort_release": dict(lag_channel=3, lag_ns=88, lag_window=8000),
}
HOLE_LOADS = {
    "load_release": dict(lag_channels=(1, 4, 6, 9, 11, 14)),
    "load_replay": dict(gap_channels=(2, 5, 10, 13), window=1500),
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
        elif name in HOLE_LOADS:
            case_load_holes(args.out, args.seed, name, args.messages, **HOLE_LOADS[name])
        elif name == "load_start_all":
            case_start_all(args.out, args.seed, name, args.messages)
        elif name == "load_packetized":
            case_load_packetized(args.out, args.seed, name, args.messages)
        elif name == "load_packetized_abort":
            case_load_packetized_abort(args.out, args.seed, name, args.messages)
        elif name == "load_refill":
            case_load_refill(args.out, args.seed, name, args.messages)
        elif name == "load_lockstep":
            case_load_lockstep(args.out, args.seed, name, args.messages)
        else:
            sys.exit(f"unknown case {name}")


if __name__ == "__main__":
    main()
