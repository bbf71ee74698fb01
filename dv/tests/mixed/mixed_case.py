#!/usr/bin/env python3
"""Mixed traffic and reset cases: stimulus and expected completions for kr_mixed_tests.svh."""

import argparse
import os
import sys
import zlib

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "read"))
sys.path.insert(0, os.path.join(HERE, "..", "write"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import kr_model as model  # noqa: E402
import read_case  # noqa: E402
import write_case  # noqa: E402

# Mixed operations, shared with kr_mixed_tests.svh
write_case.OPS.update(
    {"read_gate_start": 0x40, "read_gate_wait": 0x41, "reset_access": 0x42, "access_expect": 0x43,
     "cpl_ready": 0x44, "cmd_gap": 0x45, "pi_quiet": 0x46, "freq_expect": 0x47,
     "cut_or_whole": 0x48}
)

OP_READ = read_case.OP_READ
OP_REDECODE = 3
CAPTURE_FLAG = 1 << 4

RESET_CHANNEL = 0
RESET_HOST = 1
RESET_PULSE = 2
# Host reset that also drops the rest of the packet that the command master
# was sending, as a controller reset with the block would
RESET_HOST_CUT = 3

ID = 0x000
ID_VALUE = 0x4B520100
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C
CNT_CMD = 0x010
CNT_CPL = 0x014
CH_CTRL = 0x100
CH_STATUS = 0x104
CNT_GATE_IGNORED = 0x114
CNT_FLUSHED = 0x118
CNT_EPOCH_DROP = 0x11C
CNT_SECTORS = 0x120
ADAPT_STATUS = 0x804
REPLAY_EMPTY = 1 << 4

QUEUE_RESTART = 1 << 0
CH_HALTED = 1 << 0
CH_REPLAYING = 1 << 14
ERR_GATE_EMPTY = 1 << 0
ERR_GATE_CONFLICT = 1 << 2
ERR_HALTED = 1 << 7
IRQ_CPL = 1 << 0
IRQ_CH_ERROR = 1 << 1
IRQ_CH_DOWN = 1 << 2
IRQ_ALL = 0x1F
ST_FLUSHED = 9
ACCESS_TRIES = 400

# The channel logic stays in reset for the PI latency plus two cycles after
# the raw reset is released
PI_LATENCY = 6
PI_HOLD = PI_LATENCY + 2

# Per-zone frequency registers: integrator in 1/4096 code per cycle, signed,
# and a flag for a value that a read or software has set
ZONE_FREQ = 0x140
FREQ_VALUE_BITS = 18
FREQ_KNOWN = 1 << 31
SMALL_FREQ = 37
FREQ_MARGIN_PPM = 100
CODES_PER_BIT = 128
FREQ_UNITS = 4096

# The read gate may rise up to this many bits before the first preamble bit
READ_LEAD_MAX_BITS = 64

# A write gate that outlasts a short channel reset and the refused accesses
# after it
WRITE_GATE_THROUGH_RESET = 2000

# A replay of zeros frames nothing; its erasure count is not specified
ERASED_ANY = (0, model.SECTOR_BITS)


class MixedCase(read_case.ReadCase):
    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.taps = None
        self.written = []
        self.capture = None
        self.pulses = 0
        self.drops = 0

    def pulse(self):
        self.pulses += 1
        super().pulse()

    # Programming
    def program(self, key=None):
        """Drive key, and zone 0 with no precompensation and the Wiener taps."""
        if self.taps is None:
            self.taps = read_case.wiener_taps(self.fir_taps)
        self.set_key(self.random_key() if key is None else key)
        self.set_precomp(0, [0] * 16)
        self.set_profile(0, self.taps)

    def channel_cleared(self):
        """Model of a channel reset: registers at reset values, no capture held."""
        self.key = 0
        self.drops = 0
        self.precomp = [[0] * 16 for _ in range(write_case.ZONES)]
        self.capture = None

    # Commands
    def push_read(self, zone, lba, cmd_id=None, capture=False):
        cmd_id = self.new_id() if cmd_id is None else cmd_id
        flag = CAPTURE_FLAG if capture else 0
        self.beats.append((OP_READ | flag | zone << 8 | cmd_id << 16 | lba << 32, 1))
        self.op("push", 0, 1)
        return {"id": cmd_id, "zone": zone, "lba": lba, "key": self.key, "opcode": OP_READ}

    def push_redecode(self, zone, lba, cmd_id=None):
        cmd_id = self.new_id() if cmd_id is None else cmd_id
        self.beats.append((OP_REDECODE | zone << 8 | cmd_id << 16 | lba << 32, 1))
        self.op("push", 0, 1)
        return {"id": cmd_id, "zone": zone, "lba": lba, "key": self.key, "opcode": OP_REDECODE}

    def expect_result(self, command, status, user=None, mark=read_case.MARK_SM1, erased=0):
        """Status beat of a READ or REDECODE, with the data beats for status OK."""
        value = command["id"] | command["opcode"] << 16 | status << 20 | mark << 30 | command["lba"] << 64
        mask = read_case.READ_MASK
        if isinstance(erased, tuple):
            mask &= ~read_case.ERASED_MASK
        else:
            value |= erased << 32
        if status == read_case.ST_OK:
            self.read_data.extend(model.bytes_to_beats(user))
        self.cpls.append((value, mask))
        self.op("read_cpl", 0, read_case.READ_TIMEOUT)
        if isinstance(erased, tuple):
            self.op("read_erased", 0, erased[0], erased[1])

    def read_outcome(self, sector, lba):
        """Status and data of a read at lba of a written sector, from the sector format."""
        user = bytes.fromhex(sector["user"])
        if lba == sector["lba"]:
            return read_case.ST_OK, user
        return read_case.wrong_seed_status(user, sector["lba"], lba, sector["key"]), None

    # Sequences
    def write_sector(self, zone=0):
        command = self.push_write(zone)
        write_case.encoded_wait(self)
        self.sector(command)
        self.expect_cpl(command, write_case.ST_OK)
        self.wait_ch(2 * write_case.CAPTURE_TAIL)
        command["capture"] = len(self.gates) - 1
        self.written.append(command)
        return command

    def load(self, sector):
        self.plant_load(sector["capture"], read_case.SNR_DB, int(self.rng.integers(1, 1 << 31)))

    def read_gate_start(self, cycles=read_case.READ_GATE, pulse=True):
        if pulse:
            self.pulse()
        self.op("read_gate_start", 0, cycles)

    def reset_access(self, kind, host_cycles, addr):
        self.op("reset_access", kind, host_cycles, addr)

    def access_expect(self, value, mask, refused_low, refused_high):
        self.op("access_expect", refused_low | refused_high << 12, value, mask)

    def redecode_outcome(self, command):
        """A REDECODE decodes the held capture at its own LBA, or replays zeros."""
        if self.capture is None:
            return read_case.ST_SYNC_LOST, None, read_case.MARK_NONE, ERASED_ANY
        status, user = self.read_outcome(self.capture, command["lba"])
        return status, user, read_case.MARK_SM1, 0


def start_of_read(case, sector):
    """A READ with capture under its gate, and a WRITE and a REDECODE queued behind it."""
    case.load(sector)
    read = case.push_read(0, sector["lba"], capture=True)
    queued_write = case.push_write(0)
    queued_redecode = case.push_redecode(0, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.read_gate_start()
    cut_after = int(case.rng.integers(300, 4000))
    case.wait_ch(cut_after)
    return read, queued_write, queued_redecode, cut_after


def read_back_after_reset(case, after):
    """The WRITE taken after a channel reset is written, then read back with the reset key."""
    write_case.encoded_wait(case)
    case.sector(after)
    case.expect_cpl(after, write_case.ST_OK)
    case.wait_ch(2 * write_case.CAPTURE_TAIL)
    after["capture"] = len(case.gates) - 1
    case.program(key=0)
    case.load(after)
    read = case.push_read(0, after["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_result(read, read_case.ST_OK, bytes.fromhex(after["user"]))


def case_mixed_reset_channel(case):
    case.program()
    sector = case.write_sector()
    start_of_read(case, sector)

    # Every queued command and the read in flight are lost. The next WRITE waits
    # at the port and is offered from the first host cycle after the release, so
    # the drive key at its acceptance is the reset value.
    case.op("cmd_pause", 0, 1)
    case.channel_cleared()
    after = case.push_write(0)
    case.op("pi_quiet", 0, PI_HOLD)
    case.reset_access(RESET_CHANNEL, read_case.READ_GATE // 2 + 20, write_case.DRIVE_KEY_LO)
    case.access_expect(0, 0xFFFFFFFF, 1, ACCESS_TRIES - 1)
    case.op("read_gate_wait")
    case.apb_poll(write_case.HOST_STATUS, 0, 1)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()

    # The sector written after the reset reads back, and a REDECODE finds no capture
    read_back_after_reset(case, after)
    redecode = case.push_redecode(0, after["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.pulse()
    status, user, mark, erased = case.redecode_outcome(redecode)
    case.expect_result(redecode, status, user, mark, erased)
    case.apb_expect(ADAPT_STATUS, REPLAY_EMPTY, REPLAY_EMPTY)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


def case_mixed_reset_host(case):
    case.program()
    sector = case.write_sector()
    start_of_read(case, sector)

    # The started read runs to its end with its completion dropped, and its
    # capture stays held. The queued WRITE and REDECODE vanish. A REDECODE
    # offered from the first cycle after the release decodes the capture.
    case.op("cmd_pause", 0, 1)
    redecode = case.push_redecode(0, sector["lba"])
    case.reset_access(RESET_HOST, int(case.rng.integers(4, 40)), write_case.DRIVE_KEY_LO)
    case.access_expect(case.key & 0xFFFFFFFF, 0xFFFFFFFF, 0, 0)
    case.op("read_gate_wait")
    case.capture = sector
    case.apb_poll(CNT_EPOCH_DROP, 1)
    case.pulse()
    status, user, mark, erased = case.redecode_outcome(redecode)
    case.expect_result(redecode, status, user, mark, erased)
    case.apb_expect(CNT_EPOCH_DROP, 1)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()

    # A new READ reusing the dropped READ's ID completes
    case.load(sector)
    read = case.push_read(0, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_result(read, read_case.ST_OK, bytes.fromhex(sector["user"]))
    case.cpl_none()


def case_mixed_reset_pulse(case):
    case.program()
    sector = case.write_sector()
    start_of_read(case, sector)

    # One clk_ch cycle of channel reset with the read gate falling. The
    # channel stays in reset past the PI latency, so the first access is refused.
    case.op("cmd_pause", 0, 1)
    case.channel_cleared()
    after = case.push_write(0)
    case.op("pi_quiet", 0, PI_HOLD)
    case.reset_access(RESET_PULSE, 0, write_case.DRIVE_KEY_LO)
    case.access_expect(0, 0xFFFFFFFF, 1, ACCESS_TRIES - 1)
    case.op("read_gate_wait")
    case.apb_poll(write_case.HOST_STATUS, 0, 1)
    case.op("cut_or_whole", after["first_beat"], model.USER_BEATS + 1)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()

    read_back_after_reset(case, after)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


# Timing recovery: zone frequencies and the read-gate lead
def freq_value(ppm):
    """FREQ for a media rate offset: minus the code's drift, in 1/4096 code per cycle."""
    return -ppm * 1e-6 * model.LANES * CODES_PER_BIT * FREQ_UNITS


def expect_freq_known(case, zone, ppm, tolerance=0.4):
    """Known flag set, and FREQ within 40% or 100 ppm of the plant's offset, whichever is more."""
    case.apb_expect(ZONE_FREQ + 4 * zone, FREQ_KNOWN, FREQ_KNOWN)
    value = freq_value(ppm)
    margin = max(abs(value) * tolerance, abs(freq_value(FREQ_MARGIN_PPM)))
    low, high = value - margin, value + margin
    case.op("freq_expect", ZONE_FREQ + 4 * zone, int(low) & 0xFFFFFFFF, int(high) & 0xFFFFFFFF)


def read_zone(case, sector, zone, capture=False):
    case.load(sector)
    read = case.push_read(zone, sector["lba"], capture=capture)
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_result(read, read_case.ST_OK, bytes.fromhex(sector["user"]))
    if capture:
        case.capture = sector


def case_mixed_zone_change(case):
    case.program()
    case.set_precomp(1, [0] * 16)
    case.set_profile(1, case.taps)
    first = case.write_sector()
    second = case.write_sector(zone=1)
    for zone in range(write_case.ZONES):
        case.apb_expect(ZONE_FREQ + 4 * zone, 0)

    # Each read writes back its own zone only
    read_zone(case, first, 0)
    expect_freq_known(case, 0, case.freq_ppm)
    case.apb_expect(ZONE_FREQ + 4, 0)
    read_zone(case, second, 1)
    expect_freq_known(case, 1, case.freq_ppm)

    # Back to zone 0, whose word the read of zone 1 left alone
    read_zone(case, first, 0)
    expect_freq_known(case, 0, case.freq_ppm)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


def case_mixed_freq_write(case):
    case.program()
    sector = case.write_sector()

    # A software write during a read of the zone stands over the write-back.
    # The value, about 9 ppm, is one that the read would not write back.
    written = FREQ_KNOWN | SMALL_FREQ
    case.load(sector)
    read = case.push_read(0, sector["lba"], capture=True)
    case.cmd_idle()
    case.wait_ch(100)
    case.read_gate_start()
    case.wait_ch(int(case.rng.integers(500, 4000)))
    case.apb_write(ZONE_FREQ, written)
    case.op("read_gate_wait")
    case.expect_result(read, read_case.ST_OK, bytes.fromhex(sector["user"]))
    case.capture = sector
    case.apb_expect(ZONE_FREQ, written)

    # A REDECODE neither reads nor writes it
    redecode = case.push_redecode(0, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.pulse()
    status, user, mark, erased = case.redecode_outcome(redecode)
    case.expect_result(redecode, status, user, mark, erased)
    case.apb_expect(ZONE_FREQ, written)

    # The next read writes back its own
    read_zone(case, sector, 0)
    expect_freq_known(case, 0, case.freq_ppm)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


def case_mixed_lead_max(case):
    """A read and a REDECODE with the read gate at its largest lead (plant gate offset)."""
    case.program()
    sector = case.write_sector()
    lead_words = (READ_LEAD_MAX_BITS - read_case.GATE_OFFSET) // model.LANES
    case.load(sector)
    read = case.push_read(0, sector["lba"], capture=True)
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector(read_case.READ_GATE + lead_words)
    case.expect_result(read, read_case.ST_OK, bytes.fromhex(sector["user"]))
    case.capture = sector
    redecode = case.push_redecode(0, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.pulse()
    status, user, mark, erased = case.redecode_outcome(redecode)
    case.expect_result(redecode, status, user, mark, erased)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


# Resets after reception and during a replay
def reset_in_decode(case, sector, kind, host_cycles):
    """A READ with capture, cut by a reset while it decodes, a REDECODE offered from the first cycle after."""
    case.load(sector)
    read = case.push_read(0, sector["lba"], capture=True)
    case.push_write(0)
    case.cmd_idle()
    case.wait_ch(100)
    case.read_gate_start()
    case.op("read_gate_wait")
    case.wait_ch(int(case.rng.integers(0, 200)))
    case.op("cmd_pause", 0, 1)
    redecode = case.push_redecode(0, sector["lba"])
    if kind == RESET_CHANNEL:
        case.channel_cleared()
        case.reset_access(RESET_CHANNEL, host_cycles, write_case.DRIVE_KEY_LO)
        case.access_expect(0, 0xFFFFFFFF, 1, ACCESS_TRIES - 1)
        case.apb_poll(write_case.HOST_STATUS, 0, 1)
    else:
        case.reset_access(RESET_HOST, host_cycles, write_case.DRIVE_KEY_LO)
        case.access_expect(case.key & 0xFFFFFFFF, 0xFFFFFFFF, 0, 0)
        case.capture = sector
    return read, redecode


def case_mixed_reset_decode(case):
    case.program()
    sector = case.write_sector()
    drops = 0

    # Host reset in the middle of a WRITE packet: the channel's parser starts
    # again, so a READ offered from the first cycle after the release is a
    # command and not write data
    cut = case.push_write(0)
    taken = int(case.rng.integers(20, model.USER_BEATS - 20))
    print(f"host reset after {taken} beats of a WRITE packet")
    case.op("wait_beats", 0, cut["first_beat"] + taken)
    case.op("cmd_pause", 0, 1)
    case.load(sector)
    read = case.push_read(0, sector["lba"])
    case.reset_access(RESET_HOST_CUT, int(case.rng.integers(4, 40)), write_case.DRIVE_KEY_LO)
    case.access_expect(case.key & 0xFFFFFFFF, 0xFFFFFFFF, 0, 0)
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_result(read, read_case.ST_OK, bytes.fromhex(sector["user"]))
    case.apb_expect(CNT_EPOCH_DROP, drops)

    # Host reset while a READ decodes: its completion is dropped and counted,
    # the queued WRITE vanishes and the capture stays held
    _, redecode = reset_in_decode(case, sector, RESET_HOST, int(case.rng.integers(4, 40)))
    drops += 1
    case.apb_poll(CNT_EPOCH_DROP, drops)
    case.pulse()
    status, user, mark, erased = case.redecode_outcome(redecode)
    case.expect_result(redecode, status, user, mark, erased)

    # Host reset during a replay: the REDECODE runs on, and its completion is
    # dropped and counted
    replayed = case.push_redecode(0, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.pulse()
    case.wait_ch(int(case.rng.integers(300, 3500)))
    case.apb_expect(CH_STATUS, CH_REPLAYING, CH_REPLAYING)
    case.op("cmd_pause", 0, 1)
    after = case.push_redecode(0, sector["lba"])
    case.reset_access(RESET_HOST, int(case.rng.integers(4, 40)), ID)
    case.access_expect(ID_VALUE, 0xFFFFFFFF, 0, 0)
    drops += 1
    case.apb_poll(CNT_EPOCH_DROP, drops)
    print(f"REDECODE {replayed['id']:04x} dropped by a host reset during its replay")
    case.pulse()
    status, user, mark, erased = case.redecode_outcome(after)
    case.expect_result(after, status, user, mark, erased)

    # Channel reset while a READ decodes: nothing completes and the capture is
    # gone, so the REDECODE offered after it replays zeros
    key = case.key
    _, redecode = reset_in_decode(case, sector, RESET_CHANNEL, int(case.rng.integers(4, 40)))
    case.pulse()
    status, user, mark, erased = case.redecode_outcome(redecode)
    case.expect_result(redecode, status, user, mark, erased)
    case.apb_expect(ADAPT_STATUS, REPLAY_EMPTY, REPLAY_EMPTY)
    case.apb_expect(CNT_EPOCH_DROP, 0)

    # The same sector reads back with the key and profile written again
    case.program(key=key)
    case.load(sector)
    read = case.push_read(0, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_result(read, read_case.ST_OK, bytes.fromhex(sector["user"]))
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


# Gates that cannot start a command (interface, gates and errors)
def case_mixed_gate_errors(case):
    case.program()
    case.apb_write(IRQ_ENABLE, IRQ_ALL)
    sector = case.write_sector()
    read_zone(case, sector, 0, capture=True)

    # The gate is ignored with GATE_CONFLICT and halts the queue. The REDECODE
    # has started and completes, the READ queued behind it is flushed.
    redecode = case.push_redecode(0, sector["lba"])
    queued = case.push_read(0, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.pulse()
    case.wait_ch(int(case.rng.integers(300, 3500)))
    case.apb_expect(CH_STATUS, CH_REPLAYING, CH_REPLAYING)
    case.read_gate_start(int(case.rng.integers(50, 400)), pulse=False)
    case.op("read_gate_wait")
    case.apb_expect(write_case.ERR_STATUS, ERR_GATE_CONFLICT | ERR_HALTED, write_case.ERR_ALL)
    case.apb_expect(CH_STATUS, CH_HALTED | CH_REPLAYING, CH_HALTED | CH_REPLAYING)
    case.apb_expect(IRQ_STATUS, IRQ_CH_ERROR, IRQ_CH_ERROR)
    status, user, mark, erased = case.redecode_outcome(redecode)
    case.expect_result(redecode, status, user, mark, erased)
    case.expect_result(queued, ST_FLUSHED, None, read_case.MARK_NONE, 0)
    case.apb_expect(CNT_GATE_IGNORED, 1)
    case.apb_expect(CNT_FLUSHED, 1)

    # Clearing the error and interrupt bits and restarting the queue
    case.apb_write(write_case.ERR_STATUS, write_case.ERR_ALL)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.apb_write(IRQ_STATUS, IRQ_ALL)
    case.apb_expect(IRQ_STATUS, 0, IRQ_ALL)
    case.apb_expect(CH_STATUS, CH_HALTED, CH_HALTED)
    case.apb_write(CH_CTRL, QUEUE_RESTART)
    case.apb_expect(CH_STATUS, 0, CH_HALTED)
    case.wait_ch(100)
    read_zone(case, sector, 0)
    case.apb_expect(IRQ_STATUS, IRQ_CPL, IRQ_ALL)

    # Counters: every pulse, every packet and every completion
    case.apb_expect(CNT_SECTORS, case.pulses)
    case.apb_expect(CNT_CMD, len(case.used_ids))
    case.apb_expect(CNT_CPL, len(case.cpls))
    case.apb_expect(CNT_GATE_IGNORED, 1)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()

    # A write gate still high when the channel leaves reset is taken as
    # rising then, finds the cleared queue empty and halts it again. The READ
    # offered from the first cycle after the release is flushed.
    key = case.key
    case.gate_start(None, WRITE_GATE_THROUGH_RESET, kind="zero")
    case.wait_ch(200)
    case.apb_expect(write_case.ERR_STATUS, ERR_GATE_EMPTY | ERR_HALTED, write_case.ERR_ALL)
    case.op("cmd_pause", 0, 1)
    case.channel_cleared()
    flushed = case.push_read(0, sector["lba"])
    case.reset_access(RESET_CHANNEL, int(case.rng.integers(4, 40)), write_case.DRIVE_KEY_LO)
    case.access_expect(0, 0xFFFFFFFF, 1, ACCESS_TRIES - 1)
    case.apb_expect(write_case.ERR_STATUS, ERR_GATE_EMPTY | ERR_HALTED, write_case.ERR_ALL)
    case.op("gate_wait")
    case.expect_result(flushed, ST_FLUSHED, None, read_case.MARK_NONE, 0)
    case.apb_expect(CNT_GATE_IGNORED, 1)
    case.apb_expect(CNT_FLUSHED, 1)
    case.apb_expect(IRQ_STATUS, IRQ_CH_DOWN | IRQ_CH_ERROR, IRQ_CH_DOWN | IRQ_CH_ERROR)

    case.apb_write(write_case.ERR_STATUS, write_case.ERR_ALL)
    case.apb_write(CH_CTRL, QUEUE_RESTART)
    case.apb_expect(CH_STATUS, 0, CH_HALTED)
    case.program(key=key)
    read_zone(case, sector, 0)
    case.apb_expect(CNT_SECTORS, 1)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


# Random traffic
def random_read(case, capture):
    sector = case.written[int(case.rng.integers(0, len(case.written)))]
    lba = sector["lba"]
    if case.rng.random() < 0.25:
        lba = (lba + 1 + int(case.rng.integers(0, 1 << 20))) % (1 << 48)
    case.load(sector)
    read = case.push_read(0, lba, capture=capture)
    redecode = None
    if capture and case.rng.random() < 0.5:
        redecode = case.push_redecode(0, int(sector["lba"]))
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    status, user = case.read_outcome(sector, lba)
    case.expect_result(read, status, user)
    if capture:
        case.capture = sector
    if redecode is not None:
        case.wait_ch(int(case.rng.integers(0, 3000)))
        case.pulse()
        status, user, mark, erased = case.redecode_outcome(redecode)
        case.expect_result(redecode, status, user, mark, erased)


def random_redecode(case):
    lba = case.capture["lba"] if case.capture is not None else int(case.rng.integers(0, 1 << 48))
    redecode = case.push_redecode(0, lba)
    case.cmd_idle()
    case.wait_ch(100)
    case.pulse()
    status, user, mark, erased = case.redecode_outcome(redecode)
    case.expect_result(redecode, status, user, mark, erased)


def random_reset_channel(case):
    key = case.key
    sector = case.written[int(case.rng.integers(0, len(case.written)))]
    _, _, _, cut_after = start_of_read(case, sector)
    case.op("cmd_pause", 0, 1)
    case.channel_cleared()
    case.reset_access(RESET_CHANNEL, (read_case.READ_GATE - cut_after) // 2 + 20, write_case.DRIVE_KEY_LO)
    case.access_expect(0, 0xFFFFFFFF, 1, ACCESS_TRIES - 1)
    case.op("read_gate_wait")
    case.apb_poll(write_case.HOST_STATUS, 0, 1)
    case.cpl_none()

    # The same key again, so that every written sector still reads back
    case.program(key=key)


def random_reset_host(case):
    sector = case.written[int(case.rng.integers(0, len(case.written)))]
    start_of_read(case, sector)
    # A host register answers from the first cycle after the release
    case.op("cmd_pause", 0, 1)
    case.reset_access(RESET_HOST, int(case.rng.integers(4, 40)), ID)
    case.access_expect(ID_VALUE, 0xFFFFFFFF, 0, 0)
    case.op("read_gate_wait")
    case.capture = sector
    case.drops += 1
    case.apb_poll(CNT_EPOCH_DROP, case.drops)
    case.cpl_none()


def case_mixed_random(case, steps=6):
    case.op("cpl_ready", 0, 40)
    case.op("cmd_gap", 0, 40)
    case.program()
    case.write_sector()
    # Every kind once in a random order, then random draws
    kinds = ["write", "read", "read_capture", "redecode", "reset_channel", "reset_host"]
    weights = [0.25, 0.2, 0.2, 0.1, 0.125, 0.125]
    plan = [str(kind) for kind in case.rng.permutation(kinds)]
    plan += [str(case.rng.choice(kinds, p=weights)) for _ in range(steps - len(plan))]
    for step, kind in enumerate(plan[:steps]):
        print(f"step {step}: {kind}")
        if kind == "write":
            case.write_sector()
        elif kind == "read":
            random_read(case, capture=False)
        elif kind == "read_capture":
            random_read(case, capture=True)
        elif kind == "redecode":
            random_redecode(case)
        elif kind == "reset_channel":
            random_reset_channel(case)
        else:
            random_reset_host(case)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


CASES = {
    "mixed_reset_channel": case_mixed_reset_channel,
    "mixed_reset_host": case_mixed_reset_host,
    "mixed_reset_pulse": case_mixed_reset_pulse,
    "mixed_random": case_mixed_random,
    "mixed_zone_change": case_mixed_zone_change,
    "mixed_freq_write": case_mixed_freq_write,
    "mixed_lead_max": case_mixed_lead_max,
    "mixed_reset_decode": case_mixed_reset_decode,
    "mixed_gate_errors": case_mixed_gate_errors,
}


def generate(name, case_dir, seed, steps, freq_ppm):
    case = MixedCase(name, zlib.crc32(name.encode()) + seed)
    case.freq_ppm = freq_ppm
    case.apb_poll(write_case.HOST_STATUS, 0, 1)
    if name == "mixed_random":
        case_mixed_random(case, steps)
    else:
        CASES[name](case)
    case.end()
    case.write(case_dir)
    print(f"{name}: {len(case.ops)} operations, {len(case.cpls)} completions in {case_dir}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("generate", "check"))
    parser.add_argument("name", choices=sorted(CASES))
    parser.add_argument("case_dir")
    parser.add_argument("--seed", type=int, default=0, help="added to the case's own seed")
    parser.add_argument("--steps", type=int, default=6, help="random steps of mixed_random")
    parser.add_argument("--freq-ppm", type=float, default=0.0, help="the plant's +plant_freq_ppm")
    args = parser.parse_args()
    if args.step == "generate":
        generate(args.name, args.case_dir, args.seed, args.steps, args.freq_ppm)
        return 0

    # Every write capture against the write model, bit for bit
    return write_case.check(args.name, args.case_dir)


if __name__ == "__main__":
    sys.exit(main())
