#!/usr/bin/env python3
"""Error, deadline, reset and zone-frequency cases: stimulus and expected completions for kr_error_tests.svh."""

import argparse
import os
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "mixed"))
sys.path.insert(0, os.path.join(HERE, "..", "read"))
sys.path.insert(0, os.path.join(HERE, "..", "write"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import kr_model as model  # noqa: E402
import kr_plant_model as plant  # noqa: E402
import mixed_case  # noqa: E402
import read_case  # noqa: E402
import write_case  # noqa: E402

# Error operations, shared with kr_error_tests.svh
write_case.OPS.update(
    {"calibrate": 0x60, "aim_start": 0x61, "aim_writeback": 0x63, "seen": 0x64,
     "seen_clear": 0x65, "pulse_gate": 0x66, "replay_timing": 0x67}
)

# Events counted by the testbench's probes
SEEN_DEADLINE_RECEIVING = 0
SEEN_DEADLINE_ROUND = 1
SEEN_DEADLINE_PASS = 2
SEEN_DEADLINE_WAITING = 3
SEEN_DEADLINE_AFTER_LAST = 4
SEEN_FREE_DEADLINE = 5
SEEN_CH_RESET_DECODING = 6
SEEN_HOST_RESET_DECODING = 7
SEEN_HOST_RESET_IN_PACKET = 8
SEEN_FREQ_AT_START = 9
SEEN_FREQ_AT_WRITEBACK = 10
SEEN_FREQ_OTHER_ZONE = 11

ST_DECODE_FAIL = 1
ST_DEADLINE = 5
ST_FLUSHED = mixed_case.ST_FLUSHED

# Status beat fields beyond those that the read tests check
GLOBAL_LSB = 24
LOCAL_LSB = 26
ITERS_MASK = 0x3F << GLOBAL_LSB

# Registers and bits
DECODE = 0x68
CNT_GATE_IGNORED = mixed_case.CNT_GATE_IGNORED
CNT_FLUSHED = mixed_case.CNT_FLUSHED
CNT_EPOCH_DROP = mixed_case.CNT_EPOCH_DROP
ERR_GATE_EMPTY = mixed_case.ERR_GATE_EMPTY
ERR_GATE_CONFLICT = mixed_case.ERR_GATE_CONFLICT
ERR_OVERFLOW = 1 << 3
ERR_HALTED = mixed_case.ERR_HALTED
IRQ_CH_ERROR = mixed_case.IRQ_CH_ERROR
CH_HALTED = mixed_case.CH_HALTED
CH_RECEIVING = 1 << 12
CH_REPLAYING = mixed_case.CH_REPLAYING
ZONE_FREQ = mixed_case.ZONE_FREQ
FREQ_KNOWN = mixed_case.FREQ_KNOWN

# Written data bits inverted so that no round decodes the sector
HARD_FLIPS = 300

# Edges of a sector pulse, and of a pulse and a full read gate
PULSE_EDGES = 2
GATE_EDGES = 3 + read_case.READ_GATE

# Replay timing in edges after the edge that samples the sector pulse that
# starts a REDECODE. The pulse is judged in the next cycle and the start is
# sampled at edge 2, and a capture of N words reaches the front end from edge
# 6 to edge N + 5 (adaptation and statistics, section Replay). A read gate
# first sampled high from edge 1 to edge N + 6 is ignored with GATE_CONFLICT
# (interface specification, section Gates and the sector pulse).
REPLAY_START_EDGE = 2
REPLAY_FIRST_WORD = REPLAY_START_EDGE + 4
CAPTURE_LENGTH_LSB = 16
CAPTURE_LENGTH_MASK = 0x1FFF << CAPTURE_LENGTH_LSB


def replay_last_word(words):
    return REPLAY_FIRST_WORD + words - 1


def conflict_last_edge(words):
    return replay_last_word(words) + 1


# Result buffers. With the completion stream held, every read that decodes
# keeps its buffer, and a read is admitted only while the free buffers
# outnumber the reads in flight. At full rate the read before a gate is still
# in flight, so the gate of read RESULT_BUFFERS finds one free buffer for one
# read in flight.
RESULT_BUFFERS = 6

# Pulse spacing after a read whose deadline is its next pulse, chosen so that
# the pulse finds the job in the state named. A sector's reception ends about
# 5,030 cycles after its gate, a failing round of four iterations about 2,100
# cycles later, and a global pass about 2,400 cycles after that.
DEADLINE_SPACING = {"receiving": model.FULL_RATE_CYCLES, "round": 6000, "pass": 8500, "last": 6500}

# Cycles from the gate's end to a reset that finds a failing first round
# running
DECODING_AFTER_GATE = 1300


class ErrorCase(mixed_case.MixedCase):
    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.tables = model.load_tables()
        self.writer = model.WriteModel(self.tables)
        self.captures = []

    def set_decode(self, zone, global_iters=3, local_iters=4, deadline=4):
        base = write_case.PROFILE_BASE + write_case.PROFILE_STRIDE * zone
        self.apb_write(base + DECODE, global_iters | local_iters << 4 | (deadline & 7) << 8)

    def model_sector(self, flips=0, lba=None, tag=None):
        """A sector written by the codec model, not by the block; tag replaces LBA[31:0] in the payload."""
        lba = int(self.rng.integers(0, 1 << 48)) if lba is None else lba
        user = self.rng.integers(0, 256, model.USER_BYTES, dtype=np.uint8).tobytes()
        if tag is None:
            bits = self.writer.sector(user, lba, self.key)
        else:
            payload = user + model.crc32(user).to_bytes(4, "little") + tag.to_bytes(4, "little")
            scrambled = model.scramble(model.bytes_to_bits(payload), model.seed_of(lba, self.key))
            info = np.concatenate([scrambled, np.zeros(model.CIRC, dtype=np.uint8)])
            codeword = self.writer.encoder.encode(info)
            bits = model.sector_bits(model.interleave(codeword, self.tables.ilv_skew), self.tables)
        bits = bits.copy()
        if flips:
            positions = self.rng.choice(np.arange(model.BLOCK1_START, model.POSTAMBLE_START), flips, replace=False)
            bits[positions] ^= 1
        self.captures.append((bits, model.precomp_codes(bits, [0] * 16)))
        return {"capture": len(self.captures) - 1, "lba": lba, "user": user.hex(), "key": self.key, "bits": bits}

    def expect(self, command, status, sector=None, mark=read_case.MARK_SM1, iters=None):
        """Status beat, with the iteration fields when iters=(global, local) is given."""
        user = bytes.fromhex(sector["user"]) if status == read_case.ST_OK else None
        self.expect_result(command, status, user, mark, 0)
        if iters is not None:
            value, mask = self.cpls[-1]
            self.cpls[-1] = (value | iters[0] << GLOBAL_LSB | iters[1] << LOCAL_LSB, mask | ITERS_MASK)

    def seen(self, kind, low, high=None):
        self.op("seen", kind, low, low if high is None else high)

    def write(self, case_dir):
        super().write(case_dir)
        # The plant skips WRITE_LATENCY lines, as it does for a capture of the block's own write
        for index, (bits, codes) in enumerate(self.captures):
            head = np.zeros(model.WRITE_LATENCY * model.LANES, np.uint8)
            tail = np.zeros(write_case.CAPTURE_TAIL * model.LANES, np.uint8)
            plant.write_capture(os.path.join(case_dir, f"wcap_{index}.hex"), np.concatenate([head, bits, tail]),
                                np.concatenate([head, codes, tail]))


def tag_mismatch_status(sector, lba):
    """Status that the sector format gives for the sector read at lba: descrambled, CRC, then tag."""
    codeword = model.deinterleave(model.media_from_sector(sector["bits"]), model.load_tables().ilv_skew)
    payload = model.bits_to_bytes(model.descramble(codeword[: model.PAYLOAD_CIRCS].reshape(-1),
                                                   model.seed_of(lba, sector["key"])))
    if zlib.crc32(payload[: model.USER_BYTES]) != int.from_bytes(payload[4096:4100], "little"):
        return read_case.ST_CRC_FAIL
    if int.from_bytes(payload[4100:4104], "little") != lba & 0xFFFFFFFF:
        return read_case.ST_TAG_MISMATCH
    return read_case.ST_OK


def play(case, sector, spacing=None):
    """Pulse and full read gate of a READ already queued, then the wait to the next pulse."""
    case.load(sector)
    case.read_sector()
    if spacing is not None:
        case.wait_ch(spacing - GATE_EDGES)


# Deadlines: each deadline pulse comes as the next sector's pulse
def case_err_deadline(case):
    case.program()
    zones = {"receiving": (1, 3), "round": (2, 3), "pass": (2, 3), "last": (3, 1)}
    for zone, global_iters in sorted(set(zones.values())):
        case.set_profile(zone, case.taps)
        case.set_decode(zone, global_iters=global_iters, deadline=1)
    plan = [("receiving", False), ("round", True), ("next", False), ("pass", True), ("next", False),
            ("last", True), ("next", False)]
    reads = []
    for kind, hard in plan:
        sector = case.model_sector(flips=HARD_FLIPS if hard else 0)
        zone = zones[kind][0] if kind in zones else 0
        reads.append((kind, sector, case.push_read(zone, sector["lba"])))
    case.cmd_idle()
    case.wait_ch(100)
    for index, (kind, sector, _) in enumerate(reads):
        spacing = DEADLINE_SPACING.get(kind, model.FULL_RATE_CYCLES) if index + 1 < len(reads) else None
        play(case, sector, spacing=spacing)

    # A job still receiving ends DEADLINE with the mark it has. An aborted
    # round or pass adds nothing to the counts, and a job in its last round
    # ends as the round does.
    outcomes = {"receiving": (ST_DEADLINE, (0, 0)), "round": (ST_DEADLINE, (0, 0)),
                "pass": (ST_DEADLINE, (1, 4)), "last": (ST_DECODE_FAIL, (1, 4)), "next": (read_case.ST_OK, None)}
    for kind, sector, command in reads:
        status, iters = outcomes[kind]
        case.expect(command, status, sector, iters=iters)
    case.seen(SEEN_DEADLINE_RECEIVING, 1)
    case.seen(SEEN_DEADLINE_ROUND, 1)
    case.seen(SEEN_DEADLINE_PASS, 1)
    case.seen(SEEN_DEADLINE_AFTER_LAST, 1)
    case.seen(SEEN_DEADLINE_WAITING, 0)
    # Receiving, round and pass each held a slot
    case.seen(SEEN_FREE_DEADLINE, 3)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.apb_expect(CNT_GATE_IGNORED, 0)
    case.cpl_none()


def case_err_overflow(case):
    case.program()
    case.apb_write(mixed_case.IRQ_ENABLE, mixed_case.IRQ_ALL)
    case.op("cpl_hold", 1)
    sectors = [case.model_sector() for _ in range(RESULT_BUFFERS + 1)]
    reads = [case.push_read(0, sector["lba"]) for sector in sectors]
    case.cmd_idle()
    case.wait_ch(100)
    for index, sector in enumerate(sectors):
        play(case, sector, spacing=model.FULL_RATE_CYCLES if index < RESULT_BUFFERS else None)

    # The last gate is ignored: OVERFLOW, the halt and the error interrupt,
    # and the READ at the head completes FLUSHED behind the others
    case.wait_ch(100)
    case.apb_expect(write_case.ERR_STATUS, ERR_OVERFLOW | ERR_HALTED, write_case.ERR_ALL)
    case.apb_expect(mixed_case.CH_STATUS, mixed_case.CH_HALTED, mixed_case.CH_HALTED)
    case.apb_expect(mixed_case.IRQ_STATUS, IRQ_CH_ERROR, IRQ_CH_ERROR)
    case.apb_expect(CNT_GATE_IGNORED, 1)
    case.op("cpl_ready", 0, 100)
    case.op("cpl_hold", 0)
    for sector, command in zip(sectors, reads):
        if command is reads[-1]:
            case.expect(command, ST_FLUSHED, mark=read_case.MARK_NONE)
        else:
            case.expect(command, read_case.ST_OK, sector)
    case.apb_expect(CNT_FLUSHED, 1)

    # After the restart the next READ runs on the next gate
    case.apb_write(write_case.ERR_STATUS, write_case.ERR_ALL)
    case.apb_write(mixed_case.CH_CTRL, mixed_case.QUEUE_RESTART)
    case.apb_expect(mixed_case.CH_STATUS, 0, mixed_case.CH_HALTED)
    again = case.push_read(0, sectors[-1]["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    play(case, sectors[-1])
    case.expect(again, read_case.ST_OK, sectors[-1])
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.apb_expect(CNT_GATE_IGNORED, 1)
    case.cpl_none()


def case_err_freq_write(case):
    case.program()

    # A sector whose CRC is good under the command's seed and whose tag is not
    # the command's LBA. During its read software writes zone 1: both stored.
    lba = int(case.rng.integers(0, 1 << 48))
    tag = (lba + 1 + int(case.rng.integers(0, 1 << 20))) & 0xFFFFFFFF
    sector = case.model_sector(lba=lba, tag=tag)
    status = tag_mismatch_status(sector, sector["lba"])
    assert status == read_case.ST_TAG_MISMATCH, f"the built sector reads as status {status}"
    print(f"sector at LBA {sector['lba']:012x} with tag {tag:08x}: status {status} from the sector format")
    other_zone = FREQ_KNOWN | 0x123
    read = case.push_read(0, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.load(sector)
    case.read_gate_start()
    case.wait_ch(int(case.rng.integers(500, 4000)))
    case.apb_write(ZONE_FREQ + 4, other_zone)
    case.op("read_gate_wait")
    case.expect(read, read_case.ST_TAG_MISMATCH)
    mixed_case.expect_freq_known(case, 0, 0.0)
    case.apb_expect(ZONE_FREQ + 4, other_zone)
    case.seen(SEEN_FREQ_OTHER_ZONE, 1)

    # A write of zone 0 in the start cycle of its read: the software value
    # stands, the write-back is dropped. The values have KNOWN clear, which a
    # write-back always sets.
    calibration = ZONE_FREQ + 4 * (write_case.ZONES - 1)
    at_start = 0x25
    plain = case.model_sector()
    read = case.push_read(0, plain["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.load(plain)
    case.pulse()
    case.op("calibrate", calibration, 0)
    case.op("aim_start", ZONE_FREQ, at_start, read_case.READ_GATE)
    case.op("read_gate_wait")
    case.expect(read, read_case.ST_OK, plain)
    case.apb_expect(ZONE_FREQ, at_start)
    case.seen(SEEN_FREQ_AT_START, 1)

    # A write of zone 0 in the cycle of its read's write-back: the same
    at_writeback = 0x4A
    read = case.push_read(0, plain["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.load(plain)
    case.pulse()
    case.op("calibrate", calibration, 0)
    case.op("aim_writeback", ZONE_FREQ, at_writeback, read_case.READ_GATE)
    case.expect(read, read_case.ST_OK, plain)
    case.apb_expect(ZONE_FREQ, at_writeback)
    case.seen(SEEN_FREQ_AT_WRITEBACK, 1)
    case.apb_expect(ZONE_FREQ + 4, other_zone)
    case.apb_expect(calibration, 0)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


def case_err_reset_decode(case):
    case.program()
    case.set_profile(1, case.taps)
    case.set_decode(1, global_iters=1)

    # Host reset while a failing round runs: the read runs on and its
    # completion is dropped and counted, and a READ offered from the first
    # cycle after the release completes
    hard = case.model_sector(flips=HARD_FLIPS)
    easy = case.model_sector()
    case.push_read(1, hard["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    play(case, hard)
    case.wait_ch(DECODING_AFTER_GATE)
    case.op("cmd_pause", 0, 1)
    after = case.push_read(0, easy["lba"])
    case.reset_access(mixed_case.RESET_HOST, int(case.rng.integers(4, 40)), write_case.DRIVE_KEY_LO)
    case.access_expect(case.key & 0xFFFFFFFF, 0xFFFFFFFF, 0, 0)
    case.seen(SEEN_HOST_RESET_DECODING, 1)
    case.apb_poll(CNT_EPOCH_DROP, 1)
    case.cmd_idle()
    case.wait_ch(100)

    # Host reset with that READ's completion part-way through the port: the
    # next READ's completion is the first packet after it, whole
    case.op("cpl_hold", 1)
    play(case, easy)
    taken = 1 + int(case.rng.integers(40, 200))
    case.op("cpl_take", 0, taken, read_case.READ_TIMEOUT)
    case.op("cmd_pause", 0, 1)
    again = case.push_read(0, easy["lba"])
    case.reset_access(mixed_case.RESET_HOST, int(case.rng.integers(4, 40)), write_case.DRIVE_KEY_LO)
    case.access_expect(case.key & 0xFFFFFFFF, 0xFFFFFFFF, 0, 0)
    case.seen(SEEN_HOST_RESET_IN_PACKET, 1)
    case.op("cpl_hold", 0)
    case.cmd_idle()
    case.wait_ch(100)
    play(case, easy)
    case.expect(again, read_case.ST_OK, easy)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()

    # Channel reset while a failing round runs: nothing completes, and the
    # channel registers come back at their reset values
    case.push_read(1, hard["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    play(case, hard)
    case.wait_ch(DECODING_AFTER_GATE)
    case.op("cmd_pause", 0, 1)
    case.channel_cleared()
    case.reset_access(mixed_case.RESET_CHANNEL, int(case.rng.integers(4, 40)), write_case.DRIVE_KEY_LO)
    case.access_expect(0, 0xFFFFFFFF, 1, mixed_case.ACCESS_TRIES - 1)
    case.seen(SEEN_CH_RESET_DECODING, 1)
    case.apb_poll(write_case.HOST_STATUS, 0, 1)
    case.apb_expect(CNT_EPOCH_DROP, 0)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none(3000)


def pulse_gate(case, pulse_delay, gate_delay, cycles=read_case.READ_GATE):
    """Sector pulse and read gate; the gate is first sampled gate_delay - pulse_delay edges after the pulse."""
    case.pulses += 1
    case.op("pulse_gate", pulse_delay, gate_delay, cycles)


def case_err_redecode_gate(case):
    case.program()
    case.apb_write(mixed_case.IRQ_ENABLE, mixed_case.IRQ_ALL)
    sector = case.model_sector()
    case.load(sector)
    read = case.push_read(0, sector["lba"], capture=True)
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect(read, read_case.ST_OK, sector)
    case.capture = sector

    # A REDECODE at the head and a READ behind it, with the read gate judged
    # in the cycle of the sector pulse, one cycle later and two cycles later.
    # In the pulse's cycle the gate is judged first: the REDECODE has not
    # started, so the gate finds it at the head (GATE_EMPTY) and the halt
    # flushes both. Later the REDECODE has started, the gate is ignored with
    # GATE_CONFLICT and only the READ is flushed.
    ignored = 0
    flushed = 0
    for lag in (0, 1, 2):
        print(f"read gate judged {lag} cycles after the sector pulse")
        redecode = case.push_redecode(0, sector["lba"])
        queued = case.push_read(0, sector["lba"])
        case.cmd_idle()
        case.wait_ch(100)
        pulse_gate(case, 0, lag)
        case.op("read_gate_wait")
        ignored += 1
        if lag == 0:
            error = ERR_GATE_EMPTY | ERR_HALTED
            case.expect_result(redecode, ST_FLUSHED, None, read_case.MARK_NONE, 0)
            flushed += 2
        else:
            error = ERR_GATE_CONFLICT | ERR_HALTED
            status, user, mark, erased = case.redecode_outcome(redecode)
            case.expect_result(redecode, status, user, mark, erased)
            flushed += 1
        case.expect_result(queued, ST_FLUSHED, None, read_case.MARK_NONE, 0)
        case.apb_expect(write_case.ERR_STATUS, error, write_case.ERR_ALL)
        case.apb_expect(mixed_case.CH_STATUS, CH_HALTED, CH_HALTED | CH_REPLAYING)
        case.apb_expect(mixed_case.IRQ_STATUS, IRQ_CH_ERROR, IRQ_CH_ERROR)
        case.apb_expect(CNT_GATE_IGNORED, ignored)
        case.apb_expect(CNT_FLUSHED, flushed)
        case.apb_write(write_case.ERR_STATUS, write_case.ERR_ALL)
        case.apb_write(mixed_case.IRQ_STATUS, mixed_case.IRQ_ALL)
        case.apb_write(mixed_case.CH_CTRL, mixed_case.QUEUE_RESTART)
        case.apb_expect(mixed_case.CH_STATUS, 0, CH_HALTED)
        case.wait_ch(100)

    # A REDECODE at the head and a READ behind it, with the read gate first
    # sampled high at the replay's last word, one edge after it and two edges
    # after it. The first two fall inside the replay's GATE_CONFLICT window and
    # halt the queue. The third is the first edge after the window, so its
    # READ starts and its first word follows the last replayed word with one
    # empty cycle.
    words = min(read_case.READ_GATE, model.FULL_RATE_CYCLES)
    case.apb_expect(mixed_case.ADAPT_STATUS, words << CAPTURE_LENGTH_LSB, CAPTURE_LENGTH_MASK)
    last_word = replay_last_word(words)
    for lag in (last_word, last_word + 1, last_word + 2):
        conflict = lag <= conflict_last_edge(words)
        print(f"read gate first sampled {lag} edges after the sector pulse, replay of {words} words "
              f"ending at edge {last_word}: {'GATE_CONFLICT' if conflict else 'READ'}")
        case.load(sector)
        redecode = case.push_redecode(0, sector["lba"])
        queued = case.push_read(0, sector["lba"])
        case.cmd_idle()
        case.wait_ch(100)
        pulse_gate(case, 0, lag)
        case.op("read_gate_wait")
        case.op("replay_timing", last_word, lag - last_word)
        status, user, mark, erased = case.redecode_outcome(redecode)
        case.expect_result(redecode, status, user, mark, erased)
        if conflict:
            ignored += 1
            flushed += 1
            case.expect_result(queued, ST_FLUSHED, None, read_case.MARK_NONE, 0)
            case.apb_expect(write_case.ERR_STATUS, ERR_GATE_CONFLICT | ERR_HALTED, write_case.ERR_ALL)
            case.apb_expect(mixed_case.CH_STATUS, CH_HALTED, CH_HALTED | CH_REPLAYING)
            case.apb_expect(mixed_case.IRQ_STATUS, IRQ_CH_ERROR, IRQ_CH_ERROR)
            case.apb_write(write_case.ERR_STATUS, write_case.ERR_ALL)
            case.apb_write(mixed_case.IRQ_STATUS, mixed_case.IRQ_ALL)
            case.apb_write(mixed_case.CH_CTRL, mixed_case.QUEUE_RESTART)
        else:
            case.expect(queued, read_case.ST_OK, sector)
            case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
        case.apb_expect(mixed_case.CH_STATUS, 0, CH_HALTED)
        case.apb_expect(CNT_GATE_IGNORED, ignored)
        case.apb_expect(CNT_FLUSHED, flushed)
        case.wait_ch(100)

    # A READ at the head and a REDECODE behind it, with the sector pulse one
    # cycle after the gate that starts the READ. The receiver is not idle, so
    # the REDECODE waits for the first pulse after the reception.
    case.load(sector)
    read = case.push_read(0, sector["lba"])
    redecode = case.push_redecode(0, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    pulse_gate(case, 1, 0)
    case.wait_ch(1000)
    case.apb_expect(mixed_case.CH_STATUS, CH_RECEIVING, CH_RECEIVING | CH_REPLAYING)
    case.op("read_gate_wait")
    case.expect(read, read_case.ST_OK, sector)
    case.apb_expect(mixed_case.CH_STATUS, 0, CH_RECEIVING | CH_REPLAYING)
    case.pulse()
    status, user, mark, erased = case.redecode_outcome(redecode)
    case.expect_result(redecode, status, user, mark, erased)

    case.apb_expect(mixed_case.CNT_SECTORS, case.pulses)
    case.apb_expect(CNT_GATE_IGNORED, ignored)
    case.apb_expect(CNT_FLUSHED, flushed)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


CASES = {
    "err_deadline": case_err_deadline,
    "err_overflow": case_err_overflow,
    "err_freq_write": case_err_freq_write,
    "err_reset_decode": case_err_reset_decode,
    "err_redecode_gate": case_err_redecode_gate,
}


def generate(name, case_dir):
    case = ErrorCase(name, zlib.crc32(name.encode()))
    case.freq_ppm = 0.0
    case.apb_poll(write_case.HOST_STATUS, 0, 1)
    CASES[name](case)
    case.end()
    case.write(case_dir)
    print(f"{name}: {len(case.ops)} operations, {len(case.cpls)} completions in {case_dir}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("generate",))
    parser.add_argument("name", choices=sorted(CASES))
    parser.add_argument("case_dir")
    args = parser.parse_args()
    generate(args.name, args.case_dir)
    return 0


if __name__ == "__main__":
    sys.exit(main())
