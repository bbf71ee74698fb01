#!/usr/bin/env python3
"""System cases: reads at full rate, hard sectors, deadlines, asperities, lost marks and tracking."""

import argparse
import json
import os
import sys
import zlib
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests" / "read"))
sys.path.insert(0, str(ROOT / "dv" / "tests" / "write"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import kr_model as model  # noqa: E402
import kr_plant_model as plant_model  # noqa: E402
import kr_read_model as read_model  # noqa: E402
import kr_signal_model as signal  # noqa: E402
import model_compare  # noqa: E402
import read_case  # noqa: E402
import write_case  # noqa: E402

write_case.OPS.update({"plant_set": 0x40, "log_start": 0x41, "log_wait": 0x42, "phase_log": 0x43, "reg_log": 0x44,
                       "trailing": 0x45})
write_case.OPS.update({"servo_plan": 0x46, "servo_start": 0x47, "servo_fall_wait": 0x48})

KNOBS = {"jitter": 1, "freq": 2, "phase": 3, "asperity_start": 4, "asperity_length": 5, "asperity_amp": 6}
KNOBS.update({"gate_offset": 7})

# Operating points in dB SNR where the read model, with the decoder's check
# scale of 7/8 and through its own timing loop, fails about 30%, 10% and 1% of
# sectors (make operating-points: 30 and 12 of 100, 1 of 200)
SNR_30 = 17.75
SNR_10 = 17.81
SNR_1 = 17.92
SNR_EASY = 30.0

# READs queued ahead of the gates in the full-rate runs
FULL_RATE_AHEAD = 8

# A drive's sector pulses go on after the last read, so the full-rate runs
# send up to four more, and every read meets its deadline pulse (at most the
# fourth). The testbench stops them once every completion is in, because the
# scheduler then has no job for a pulse to act on.
TRAILING_PULSES = 4

# Descriptor queue entries
QUEUE_ENTRIES = 16

# Registers
IRQ_STATUS = 0x008
CH_STATUS = 0x104
CNT_GATE_IGNORED = 0x114
CNT_FLUSHED = 0x118
DECODE = 0x68
LOGGED_REGISTERS = (write_case.ERR_STATUS, CNT_GATE_IGNORED, CNT_FLUSHED, IRQ_STATUS, CH_STATUS)

# Error bits, the CH_ERROR interrupt and the status codes that mean a gate or
# a command was refused
ERR_OVERFLOW = 1 << 3
ERR_GATE_BITS = 0x87
IRQ_CH_ERROR = 1 << 1
FLUSHED = 9
BAD_COMMAND = 8

# Host clock and channel clock in MHz, for the host's share of ready cycles
# that takes one read's 257 beats per sector period on average
HOST_MHZ = 240
CHANNEL_MHZ = 480

# A sector pulse takes 2 edges, and with a full read gate 3 + READ_GATE edges
# of each period
PULSE_EDGES = 2
FULL_RATE_GAP_EDGES = 3 + read_case.READ_GATE
CPL_TIMEOUT = 60000

# Written data bits inverted to make a sector that no round decodes, so that it
# needs every global iteration whatever the timing loop does
HARD_FLIPS = 300

# A sector that converges only in its third global iteration, found among at
# most LATE_TRIES draws, as the third read of the run. The draws are taken
# below the 30% point, because the decoder's fixed point converges sooner than
# the floating-point model, and at the point itself the block decodes in its
# second round the sectors that the model finishes in its third.
LATE_TRIES = 16
LATE_INDEX = 2
LATE_SNR = 17.62

# Deadline of the zone used for the overrun, in sector pulses
SHORT_DEADLINE = 2

# The smallest build (six cores in each detector bank, one circulant a cycle
# in each decoder) needs about 29,000 cycles from a gate to the load of round
# 3 with its engines free, so its reads have a sector pulse every 10,000
# cycles, and the fourth pulse, the deadline, comes after round 3. The second
# read is a sector that the model decodes only in round 3.
SPACED_CYCLES = 10000
SPACED_READS = 4
SPACED_LATE_INDEX = 1

# Reads at full rate at 30 dB with the deadline at two sector pulses. A read
# that converges in its first round frees its slot before cycle 7,188 after
# its gate, where even a failed first round ends in the scheduler budget, so
# it is well inside the 9,468 cycles to its second pulse and must decode.
MARGIN_READS = 12

# Asperities: flat, at the full read-back amplitude, 1,000 bits long
ASPERITY_AMP = 1.0
ASPERITY_BITS = 1000
ASPERITY_DATA_START = 5000
ASPERITY_SM1_START = 150

# Clean bits left before SM2 by an asperity over the preamble and SM1, at the
# bound of the timing-recovery specification and at half of it
CLEAN_BEFORE_SM2 = 256

# Tracking with the offset at its limit and 2% RMS jitter, from a start just
# short of half a bit on the side that the drift moves away from, the worst
# case of the acquisition sweep
TRACK_JITTER_PCT = 2.0
TRACK_CASES = {"sys_track_pos": (2000, -0.495), "sys_track_neg": (-2000, 0.495)}
TRACK_RMS_MAX = 0.05

# Zone frequency register of zone 0: the plant runs at 0 ppm unless a case sets it
ZONE_FREQ = 0x140
ZONE_FREQ_KNOWN = 1 << 31
ACQ_RMS_MAX = 0.03

# Use case 3 at the top level: cold reads at 30 dB with 2% RMS jitter from the
# starting phase with the largest acquisition figure at each offset limit on
# the model, which make tr-uc3 writes to the file below. Each read is its own
# playback and so its own jitter draw, and the acquisition figure is taken over
# the reads of the test.
UC3_READS = 3
UC3_CASES = {"sys_uc3_pos": 2000, "sys_uc3_neg": -2000}
UC3_PHASE_FILE = ROOT / "dv" / "tests" / "cases" / "tr_uc3_worst_phase.txt"
UC3_ACQ_BITS = (128, 191)


class SystemCase(model_compare.CompareCase):
    def __init__(self, name, seed, fir_taps):
        super().__init__(name, seed, fir_taps)
        self.queued = []
        self.held_descriptors = 0

    def set_decode(self, zone, global_iters=3, local_iters=4, deadline=4):
        base = write_case.PROFILE_BASE + write_case.PROFILE_STRIDE * zone
        self.apb_write(base + DECODE, global_iters | local_iters << 4 | (deadline & 7) << 8)

    def knobs(self, jitter_pct=0.0, freq_ppm=0, phase=0.0, asperity=None):
        """Every knob of the plant, so that nothing carries over from the last read."""
        start, length = asperity if asperity else (0, 0)
        values = {"jitter": int(round(jitter_pct * 1000)), "freq": int(freq_ppm), "phase": int(round(phase * 10000)),
                  "asperity_start": start, "asperity_length": length,
                  "asperity_amp": int(round(ASPERITY_AMP * 1000)) if asperity else 0}
        for name, value in values.items():
            self.op("plant_set", KNOBS[name], value & 0xFFFFFFFF)

    def draw_sector(self):
        """LBA, user data and plant seed of a new sector."""
        lba = int(self.rng.integers(0, 1 << 48))
        user = self.rng.integers(0, 256, model.USER_BYTES, dtype=np.uint8).tobytes()
        return lba, user, int(self.rng.integers(1, 1 << 31))

    def queue_read(self, snr_db, zone=0, flips=0, sm1_errors=0, rule="compare", draw=None, hold=False, **plant):
        """A sector written by the codec model and its READ descriptor; played later by play().

        With hold the descriptor is not sent yet, and full_rate() sends it
        when the reads ahead of it leave room.
        """
        lba, user, seed = draw if draw else self.draw_sector()
        bits, codes = self.writer.write_sector(user, lba, self.key, [0] * 16)
        bits = bits.copy()
        if flips:
            positions = self.rng.choice(np.arange(model.BLOCK1_START, model.POSTAMBLE_START), flips, replace=False)
            bits[positions] ^= 1
        if sm1_errors:
            corrupt_sm1(self, bits, sm1_errors)
        capture = len(self.captures)
        self.captures.append((bits, codes))
        command = self.push_read(zone, lba)
        if hold:
            assert self.ops.pop()[0] == write_case.OPS["push"]
            self.held_descriptors += 1
        sector = {"id": command["id"], "lba": lba, "snr_db": snr_db, "user": user.hex(), "rule": rule,
                  "zone": zone, "flips": flips, "sm1_errors": sm1_errors, "plant": plant}
        self.sectors.append(sector)
        self.queued.append((capture, sector, seed))
        return sector

    def play(self):
        """Plant settings, pulse and read gate of the oldest queued read, then its phase record."""
        capture, sector, seed = self.queued.pop(0)
        self.knobs(**sector["plant"])
        self.plant_load(capture, sector["snr_db"], seed)
        self.pulse()
        self.op("read_gate", 0, read_case.READ_GATE)
        self.op("phase_log")

    def start(self, reads):
        """Program the key and zone 0, and start the completion logger."""
        self.setup()
        self.op("log_start", 0, reads, CPL_TIMEOUT)

    def finish(self):
        self.op("log_wait")
        for addr in LOGGED_REGISTERS:
            self.op("reg_log", addr)
        self.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
        self.apb_expect(CNT_GATE_IGNORED, 0)
        self.cpl_none()
        self.end()

    def one_by_one(self):
        """Each queued read with its descriptor in the block before its gate."""
        self.cmd_idle()
        self.wait_ch(100)
        while self.queued:
            self.play()
            self.wait_ch(100)

    def full_rate(self, ahead, period=model.FULL_RATE_CYCLES):
        """One sector pulse every period cycles (4,736 at full rate), once the first descriptors are in.

        Held descriptors are sent so that ahead of them stay queued, one more
        after each gate.
        """
        sent = len(self.queued) - self.held_descriptors
        while self.held_descriptors and sent < ahead:
            self.op("push", 0, 1)
            self.held_descriptors -= 1
            sent += 1
        self.op("wait_beats", 0, min(ahead, sent))
        self.wait_ch(100)
        while self.queued:
            self.play()
            if self.held_descriptors:
                self.op("push", 0, 1)
                self.held_descriptors -= 1
            self.wait_ch(period - FULL_RATE_GAP_EDGES)
        for _ in range(TRAILING_PULSES):
            self.op("trailing", 0, period - PULSE_EDGES)

    def write(self, case_dir):
        super().write(case_dir)
        with open(os.path.join(case_dir, "compare.json")) as handle:
            spec = json.load(handle)
        spec["name"] = self.name
        with open(os.path.join(case_dir, "compare.json"), "w") as out:
            json.dump(spec, out, indent=1)


def corrupt_sm1(case, bits, errors):
    """Invert errors bits of SM1 so that the framing rule, on error-free decisions, frames on SM2."""
    tables = model.load_tables()
    for _ in range(1000):
        flipped = bits.copy()
        offsets = case.rng.choice(model.MARK_BITS, errors, replace=False)
        flipped[model.MARK1_START + offsets] ^= 1
        mark, first_bit, _ = read_case.spec_framing(flipped, tables)
        if mark == read_case.MARK_SM2 and first_bit == model.BLOCK0_START:
            bits[:] = flipped
            return
    raise RuntimeError(f"no draw of {errors} SM1 errors frames on SM2")


# Cases
def case_full_rate(case, args, reads=8):
    case.start(reads)
    for _ in range(reads):
        case.queue_read(args.snr, hold=True)
    case.full_rate(ahead=FULL_RATE_AHEAD)
    case.finish()


# Use case 4 from reset, as after power-up: the zone frequency is unknown until
# the block writes it back, the plant runs at the offset limit (+0.2% for an
# even --seed, -0.2% for an odd one) and every read starts from its own random
# phase. The stream ends with a read at a wrong LBA.
UC4_FREQ_PPM = 2000


def queue_wrong_lba_read(case, snr_db, **plant):
    """A queued read of a sector written at one LBA, with its descriptor asking for another."""
    sector = case.queue_read(snr_db, rule="wrong_lba", hold=True, **plant)
    written = sector["lba"]
    read_lba = (written + 1 + int(case.rng.integers(0, 1 << 20))) % (1 << 48)
    beat, count = case.beats[-1]
    case.beats[-1] = ((beat & 0xFFFFFFFF) | read_lba << 32, count)
    sector.update(lba=read_lba, written_lba=written)


def case_full_rate_long(case, args):
    freq_ppm = UC4_FREQ_PPM if args.seed % 2 == 0 else -UC4_FREQ_PPM
    case.phase_dump = True
    case.start(args.sectors + 1)
    for _ in range(args.sectors):
        case.queue_read(args.snr, hold=True, freq_ppm=freq_ppm, phase=float(case.rng.uniform(-0.5, 0.5)))
    queue_wrong_lba_read(case, args.snr, freq_ppm=freq_ppm, phase=float(case.rng.uniform(-0.5, 0.5)))
    print(f"use case 4 from reset at {freq_ppm:+d} ppm, {args.sectors} reads and one at a wrong LBA")
    case.full_rate(ahead=FULL_RATE_AHEAD)
    case.finish()


def uc4_counts(rows, timeline):
    """The counts that use case 4 reports, and the rule that the read at a wrong LBA is rejected."""
    names = read_model.STATUS_NAMES
    counted = [row for row in rows if row["rule"] != "wrong_lba"]
    lost = [row["index"] for row in rows if model_compare.lock_lost(row["phase"])]
    deadline = [row["index"] for row in counted if row["status"] == model_compare.DEADLINE]
    block = [row["index"] for row in counted
             if row["status"] != read_model.OK or model_compare.lock_lost(row["phase"])]
    model = [row["index"] for row in counted if row["model_status"] != read_model.OK]
    regs = timeline["regs"] if timeline else {}
    overflow = "not logged" if write_case.ERR_STATUS not in regs else \
        ("yes" if regs[write_case.ERR_STATUS][0] & ERR_OVERFLOW else "no")
    wrong = [row for row in rows if row["rule"] == "wrong_lba"]
    print(f"\nuse case 4: {len(counted)} reads, block failures {len(block)} (lock lost {len(lost)}, "
          f"DEADLINE {len(deadline)}), model failures {len(model)}, OVERFLOW {overflow}")
    for row in wrong:
        print(f"use case 4: read {row['index']} at a wrong LBA, block {names.get(row['status'], row['status'])}, "
              f"model {names.get(row['model_status'], row['model_status'])}")
    unjudged = [row["index"] for row in rows if row["phase"] is None or "rule" not in row["phase"]]
    verdicts = {"lock rule applied to every read": f"no sample positions for reads {unjudged}" if unjudged else ""}
    if len(wrong) != 1:
        verdicts["read at a wrong LBA rejected"] = f"{len(wrong)} reads at a wrong LBA compared, 1 expected"
        return verdicts
    row = wrong[0]
    rejected = row["status"] != read_model.OK and row["model_status"] != read_model.OK
    verdicts["read at a wrong LBA rejected"] = "" if rejected else \
        f"block {names.get(row['status'], row['status'])}, model {names.get(row['model_status'])}"
    return verdicts


def case_queue_full(case, args):
    """A full descriptor queue of READs at the first gate, then every one read at full rate."""
    case.start(QUEUE_ENTRIES)
    for _ in range(QUEUE_ENTRIES):
        case.queue_read(SNR_EASY, rule="decode")
    case.full_rate(ahead=QUEUE_ENTRIES)
    case.finish()


def case_hard_sector(case, args):
    reads = 6
    case.start(reads)
    for index in range(reads):
        if index == 2:
            case.queue_read(SNR_EASY, flips=HARD_FLIPS, rule="hard")
        else:
            case.queue_read(SNR_EASY, rule="decode")
    case.full_rate(ahead=reads)
    case.finish()


def find_late_sector(case, snr_db, playback, tries=LATE_TRIES):
    """A sector that the read model, on the plant's samples at ideal timing, decodes only in round 3.

    The plant keys its noise by the playback number, so the search plays the
    sector as the playback it will be in the test.
    """
    profile = read_model.ReadProfile(signal=signal.Profile(fir_tap=tuple(case.taps)), fir_taps=case.fir_taps)
    reader = read_model.ReadModel(case.tables)
    for attempt in range(tries):
        draw = case.draw_sector()
        lba, user, seed = draw
        bits, codes = case.writer.write_sector(user, lba, case.key, [0] * 16)
        player = plant_model.Plant(plant_model.PlantConfig(awgn_on=1, snr_db=snr_db, seed=seed))
        player.load(bits, codes)
        words = player.play(read_case.READ_GATE, playback=playback).words
        result = reader.read(words, profile, lba, case.key)
        print(f"late sector search {attempt}: {result.name} after rounds {result.rounds}")
        if result.status == read_model.OK and result.global_iters == 3:
            return draw
    raise RuntimeError(f"no sector in {tries} draws at {snr_db} dB decodes only in round 3")


def case_late_converge(case, args):
    reads = 8
    case.start(reads)
    for index in range(reads):
        if index == LATE_INDEX:
            draw = find_late_sector(case, LATE_SNR, index)
            case.queue_read(LATE_SNR, rule="late", draw=draw)
        else:
            case.queue_read(SNR_EASY, rule="decode")
    case.full_rate(ahead=reads)
    case.finish()


def case_deadline(case, args):
    """A two-pulse deadline behind two hard sectors, so that the next gate needs a slot freed at its pulse.

    Reads 0 and 1 cannot decode and keep their slots to their fourth pulse.
    Read 2 meets its two-pulse deadline at the pulse before read 4's gate,
    where read 0 meets its own, while read 1 still decodes and read 3 is
    being received. Read 4 can only start in a slot that an abort in that
    pulse has freed.
    """
    reads = 6
    case.start(reads)
    case.set_profile(1, case.taps)
    case.set_decode(1, deadline=SHORT_DEADLINE)
    for index in range(reads):
        if index < 2:
            case.queue_read(SNR_EASY, flips=HARD_FLIPS, rule="fail")
        elif index == 2:
            case.queue_read(SNR_EASY, zone=1, flips=HARD_FLIPS, rule="deadline")
        else:
            case.queue_read(SNR_EASY, rule="decode")
    case.full_rate(ahead=reads)
    case.finish()


def case_small_spaced(case, args):
    """A read that needs three global iterations on the smallest build, between easy ones."""
    case.start(SPACED_READS)
    for index in range(SPACED_READS):
        if index == SPACED_LATE_INDEX:
            draw = find_late_sector(case, args.snr_30, index)
            case.queue_read(args.snr_30, rule="late", draw=draw)
        else:
            case.queue_read(SNR_EASY, rule="decode")
    case.full_rate(ahead=SPACED_READS, period=SPACED_CYCLES)
    case.finish()


def case_full_rate_margin(case, args):
    """Easy reads at full rate whose zone has a deadline of two pulses."""
    case.start(MARGIN_READS)
    case.set_decode(0, deadline=SHORT_DEADLINE)
    for _ in range(MARGIN_READS):
        case.queue_read(SNR_EASY, rule="decode")
    case.full_rate(ahead=FULL_RATE_AHEAD)
    case.finish()


def case_asperity_data(case, args):
    case.start(1)
    case.queue_read(args.snr + 1.0, rule="decode", asperity=(ASPERITY_DATA_START, ASPERITY_BITS))
    case.sectors[-1]["mark"] = read_case.MARK_SM1
    case.sectors[-1]["erased"] = read_case.asperity_erased_range(ASPERITY_DATA_START, ASPERITY_BITS)[:2]
    case.one_by_one()
    case.finish()


def case_sm1_lost(case, args):
    case.start(1)
    case.queue_read(args.snr, sm1_errors=3, rule="decode")
    case.sectors[-1]["mark"] = read_case.MARK_SM2
    case.one_by_one()
    case.finish()


def case_asperity_sm1_long(case, args):
    """An asperity from preamble bit 150 over SM1. The zone frequency is known, as software writes it
    for a zone before its first read, except in the cold twin."""
    case.start(1)
    if case.name == "sys_asperity_sm1_long":
        case.apb_write(ZONE_FREQ, ZONE_FREQ_KNOWN)
    case.queue_read(args.snr + 1.0, rule="decode", asperity=(ASPERITY_SM1_START, ASPERITY_BITS))
    case.sectors[-1]["mark"] = read_case.MARK_SM2
    case.sectors[-1]["erased"] = read_case.asperity_erased_range(ASPERITY_SM1_START, ASPERITY_BITS)[:2]
    case.one_by_one()
    case.finish()


def asperity_preamble(case, args, clean, rule):
    """A clean read of the zone at the offset limit, then one whose preamble and SM1 are lost.

    The asperity starts before the gate and leaves clean bits before SM2.
    """
    case.start(2)
    case.queue_read(args.snr + 1.0, freq_ppm=2000)
    first = -read_case.GATE_OFFSET
    length = model.MARK2_START - clean - first
    case.queue_read(args.snr + 1.0, rule=rule, freq_ppm=2000, asperity=(first, length))
    if rule == "decode":
        case.sectors[-1]["mark"] = read_case.MARK_SM2
    print(f"asperity over record bits {first} to {first + length - 1}, {clean} clean bits before SM2")
    case.one_by_one()
    case.finish()


def case_asperity_preamble(case, args):
    asperity_preamble(case, args, args.clean, "decode")


def case_asperity_preamble_short(case, args):
    asperity_preamble(case, args, args.clean // 2, "no_data")


def case_track(case, args):
    freq_ppm, phase = TRACK_CASES[case.name]
    case.start(1)
    case.queue_read(args.snr, rule="track", jitter_pct=TRACK_JITTER_PCT, freq_ppm=freq_ppm, phase=phase)
    case.one_by_one()
    case.finish()


def uc3_worst_phases(path=UC3_PHASE_FILE):
    """The model's worst starting phase at each offset, from the file of make tr-uc3."""
    if not path.is_file():
        raise SystemExit(f"{path} is missing; make tr-uc3 writes it")
    phases = {}
    ppm = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        try:
            if len(fields) != 2:
                raise ValueError
            if fields[0] == "freq_ppm":
                ppm = round(float(fields[1]))
            elif fields[0] == "start_phase" and ppm is not None:
                phases[ppm] = float(fields[1])
            elif fields[0] != "window_rms_pct":
                raise ValueError
        except ValueError:
            raise SystemExit(f"{path}:{number}: cannot parse {line!r}") from None
    missing = sorted(set(UC3_CASES.values()) - set(phases))
    if missing:
        raise SystemExit(f"{path}: no starting phase for {missing} ppm")
    return phases


def case_uc3(case, args):
    """Cold reads from one starting phase. Software clears the zone's frequency word before every
    read after the first, so that each acquisition starts without it, as the unit sweep does."""
    freq_ppm = UC3_CASES[case.name]
    phase = uc3_worst_phases()[freq_ppm]
    case.phase_dump = True
    case.start(UC3_READS)
    for _ in range(UC3_READS):
        case.queue_read(SNR_EASY, rule="uc3", jitter_pct=TRACK_JITTER_PCT, freq_ppm=freq_ppm, phase=phase)
    case.cmd_idle()
    case.wait_ch(100)
    for index in range(UC3_READS):
        if index:
            case.apb_write(ZONE_FREQ, 0)
            case.op("reg_log", ZONE_FREQ)
        case.play()
        case.wait_ch(100)
    case.finish()


def uc3_figures(case_dir, rows):
    """Acquisition and tracking figures of a use case 3 case from the plant's sample positions.

    The acquisition figure is the RMS over preamble bits 128 to 191 of the
    error taken over every read of the case, with each read's own figure
    beside it.
    """
    first, last = UC3_ACQ_BITS
    squares, count, problems = 0.0, 0, []
    print(f"\n{'read':>4} {'128-191 %T':>10} {'192-end %T':>10} {'worst 1,024 %T':>14}")
    for row in rows:
        path = Path(case_dir) / f"phase_{row['index']}.txt"
        if not path.exists():
            problems.append(f"read {row['index']}: no sample positions in {path.name}")
            continue
        offset = np.loadtxt(path, ndmin=1)
        position = offset + np.arange(offset.size)
        chosen = (position >= first) & (position < last + 1)
        error = position[chosen] - np.floor(position[chosen]) - 0.5
        if not error.size:
            problems.append(f"read {row['index']}: no sample in bits {first} to {last}")
            continue
        squares += float(np.sum(error ** 2))
        count += error.size
        phase = row["phase"] or {}
        print(f"{row['index']:>4} {100 * np.sqrt(np.mean(error ** 2)):>10.2f} "
              f"{100 * phase.get('track_rms', -0.01):>10.2f} {100 * phase.get('worst_window_rms', -0.01):>14.2f}")
    verdicts = {}
    if problems or len(rows) != UC3_READS:
        problems.append(f"{len(rows)} of {UC3_READS} reads compared")
        verdicts["acquisition below 3% T over bits 128 to 191"] = "; ".join(problems)
        return verdicts
    rms = np.sqrt(squares / count)
    print(f"over the {len(rows)} reads: {100 * rms:.2f}% T over bits {first} to {last}")
    verdicts["acquisition below 3% T over bits 128 to 191"] = "" if rms < ACQ_RMS_MAX else \
        f"{100 * rms:.2f}% T over the {len(rows)} reads"
    return verdicts


def case_zero_seed_read(case, args):
    """The LBA whose seed would be zero, written by the block and read back through the plant."""
    case.setup()
    case.set_precomp(0, [0] * 16)
    lba_high = int(case.rng.integers(0, 1 << 16))
    lba = lba_high << 32 | write_case.zero_seed_low_lba(lba_high, case.key)
    written = case.push_write(0, lba)
    write_case.encoded_wait(case)
    case.sector(written)
    case.expect_cpl(written, write_case.ST_OK)
    case.wait_ch(2 * write_case.CAPTURE_TAIL)
    case.op("log_start", 0, 1, CPL_TIMEOUT)
    command = case.push_read(0, lba)
    case.sectors.append({"id": command["id"], "lba": lba, "snr_db": SNR_EASY, "user": written["user"],
                         "rule": "decode", "plant": {}})
    case.knobs()
    case.plant_load(0, SNR_EASY, int(case.rng.integers(1, 1 << 31)))
    case.cmd_idle()
    case.wait_ch(100)
    case.pulse()
    case.op("read_gate", 0, read_case.READ_GATE)
    case.op("phase_log")
    case.finish()


# Back-to-back reads whose read gate falls 1 to 12 cycles before the next one
# rises, which the interface specification allows at full rate, because a
# gate need only stay high for the 4,724 words of its read record. The reads
# alternate between zone 1, whose target is mis-set to (16, 24, 0, -24, -8),
# and zone 0 at the reset target, so every read after the first starts right
# after a read of the other zone, and each read uses its own profile from its
# gate on. Every read's gate rises 3 cycles after its sector pulse and leads
# its preamble by 0, 16 or 64 bits. A schedule entry is (zone, low cycles
# before the gate, lead in bits).
GAP_ZONE_RESET = 0
GAP_ZONE_MISSET = 1
GAP_TARGET_MISSET = (16, 24, 0, -24, -8)
GAP_LEADS = (0, 16, 64)
GAP_LOW_MAX = 12
GAP_PULSE_TO_GATE = 3
# Servo edge that drives the first pulse, and the low time after the last gate
# up to the pulse that would start the next sector
GAP_FIRST_PULSE = 8
GAP_LAST_LOW = GAP_LOW_MAX


def gap_schedule_short():
    """Each low time once after a read of each zone, with the leads in turn."""
    reads = [(GAP_ZONE_MISSET, None, 16)]
    for index in range(GAP_LOW_MAX):
        reads.append((GAP_ZONE_RESET, index + 1, GAP_LEADS[index % len(GAP_LEADS)]))
        reads.append((GAP_ZONE_MISSET, GAP_LOW_MAX - index, GAP_LEADS[(index + 1) % len(GAP_LEADS)]))
    return reads


def gap_schedule_sweep():
    """Every low time at every lead, after a read of each zone."""
    reads = [(GAP_ZONE_MISSET, None, 16)]
    for lead in GAP_LEADS:
        for low in range(1, GAP_LOW_MAX + 1):
            reads.append((GAP_ZONE_RESET, low, lead))
            reads.append((GAP_ZONE_MISSET, low, lead))
    return reads


# The smallest build cannot decode at full rate, so its pulses are spaced as
# the architecture asks and each gate stays high up to its short low time
# before the next gate, which the specification allows (it sets no longest
# gate)
GAP_SMALL_SCHEDULE = [(GAP_ZONE_MISSET, None, 64), (GAP_ZONE_RESET, 1, 16), (GAP_ZONE_MISSET, 12, 0),
                      (GAP_ZONE_RESET, 6, 64), (GAP_ZONE_MISSET, 3, 16), (GAP_ZONE_RESET, 9, 0),
                      (GAP_ZONE_MISSET, 5, 64)]

# A gate held far past its record lets the timing loop run on the media after
# the sector until the gate falls, and the zone frequency that it writes back
# then throws the zone's next read out of lock. The spaced run therefore has
# software clear the word of the zone read next but one while each read is in
# progress, so that every read starts cold, as a first read does. The long-gate
# run keeps the write-back: reads of the reset-target zone only, one every
# 10,000 cycles, each gate held 9,000 cycles.
GAP_FREQ_LOG_DELAY = 64
GAP_LONG_SCHEDULE = [(GAP_ZONE_RESET, None, 16), (GAP_ZONE_RESET, 1000, 16), (GAP_ZONE_RESET, 1000, 0),
                     (GAP_ZONE_RESET, 1000, 64)]

# Name: schedule, sector period in cycles, whether every low time and lead
# must occur after a read of the other zone, and whether every read starts
# cold
GAP_CASES = {
    "sys_gate_gap": (gap_schedule_short, model.FULL_RATE_CYCLES, True, False),
    "sys_gate_gap_sweep": (gap_schedule_sweep, model.FULL_RATE_CYCLES, True, False),
    "sys_gate_gap_small": (lambda: GAP_SMALL_SCHEDULE, SPACED_CYCLES, False, True),
    "sys_gate_long": (lambda: GAP_LONG_SCHEDULE, SPACED_CYCLES, False, False),
}


def case_gate_gap(case, args):
    """Reads alternating between the two zones, with the gates planned ahead by the servo process."""
    make_schedule, period, _, cold = GAP_CASES[case.name]
    schedule = make_schedule()
    case.start(len(schedule))
    case.set_profile(GAP_ZONE_MISSET, case.taps, GAP_TARGET_MISSET)
    for zone, low, lead in schedule:
        sector = case.queue_read(SNR_EASY, zone=zone, rule="gap", hold=True,
                                 phase=float(case.rng.uniform(-0.5, 0.5)))
        sector.update(low=low, lead=lead)

    # Descriptors ahead of the gates, one more after each gate
    sent = 0
    while case.held_descriptors and sent < FULL_RATE_AHEAD:
        case.op("push", 0, 1)
        case.held_descriptors -= 1
        sent += 1
    case.op("wait_beats", 0, sent)
    case.wait_ch(100)

    # Every gate stays high until its successor's low time before that one rises
    gate_edges = [GAP_FIRST_PULSE + index * period + GAP_PULSE_TO_GATE for index in range(len(schedule))]
    lows = [low for _, low, _ in schedule[1:]] + [GAP_LAST_LOW]
    for index, gate_edge in enumerate(gate_edges):
        case.op("servo_plan", gate_edge - GAP_PULSE_TO_GATE, gate_edge, period - lows[index])

    def prepare(index):
        capture, sector, seed = case.queued.pop(0)
        case.knobs(**sector["plant"])
        case.op("plant_set", KNOBS["gate_offset"], sector["lead"])
        case.plant_load(capture, sector["snr_db"], seed)

    prepare(0)
    case.op("servo_start")
    for index in range(len(schedule)):
        case.op("servo_fall_wait", 0, index + 1)
        case.op("phase_log")
        if case.held_descriptors:
            case.op("push", 0, 1)
            case.held_descriptors -= 1
        if index + 1 < len(schedule):
            prepare(index + 1)
            # The word that this read wrote back, read during the next one
            case.wait_ch(GAP_FREQ_LOG_DELAY)
            case.op("reg_log", ZONE_FREQ + 4 * schedule[index][0])
            if cold and index + 2 < len(schedule):
                case.apb_write(ZONE_FREQ + 4 * schedule[index + 2][0], 0)

    # Later pulses keep the period of the plan until every completion is in
    case.wait_ch(GAP_LAST_LOW - GAP_PULSE_TO_GATE - 1)
    for _ in range(TRAILING_PULSES):
        case.op("trailing", 0, period - PULSE_EDGES)
    for zone in (GAP_ZONE_RESET, GAP_ZONE_MISSET):
        case.op("reg_log", ZONE_FREQ + 4 * zone)
    case.finish()


CASES = {
    "sys_full_rate": case_full_rate,
    "sys_full_rate_long": case_full_rate_long,
    "sys_full_rate_margin": case_full_rate_margin,
    "sys_queue_full": case_queue_full,
    "sys_hard_sector": case_hard_sector,
    "sys_late_converge": case_late_converge,
    "sys_deadline": case_deadline,
    "sys_small_spaced": case_small_spaced,
    "sys_asperity_data": case_asperity_data,
    "sys_sm1_lost": case_sm1_lost,
    "sys_asperity_sm1_long": case_asperity_sm1_long,
    "sys_asperity_sm1_cold": case_asperity_sm1_long,
    "sys_asperity_preamble": case_asperity_preamble,
    "sys_asperity_preamble_short": case_asperity_preamble_short,
    "sys_track_pos": case_track,
    "sys_track_neg": case_track,
    "sys_uc3_pos": case_uc3,
    "sys_uc3_neg": case_uc3,
    "sys_zero_seed_read": case_zero_seed_read,
    "sys_gate_gap": case_gate_gap,
    "sys_gate_gap_sweep": case_gate_gap,
    "sys_gate_gap_small": case_gate_gap,
    "sys_gate_long": case_gate_gap,
}


# Checks
FULL_RATE_CASES = ("sys_full_rate", "sys_full_rate_long", "sys_full_rate_margin", "sys_queue_full",
                   "sys_hard_sector", "sys_late_converge", "sys_deadline")
# Runs like those, with their sector pulses spaced wider, in cycles
SPACED_CASES = {"sys_small_spaced": SPACED_CYCLES}


def check_rules(rows, spec):
    """The rule of each read: decode, hard, fail, deadline, no_data, track, uc3 or compare."""
    problems = []
    names = read_model.STATUS_NAMES
    for row, sector in zip(rows, spec["sectors"]):
        index, status, rule = row["index"], row["status"], sector.get("rule", "compare")
        label = f"read {index} ({rule})"
        if rule != "no_data" and model_compare.lock_lost(row["phase"]):
            problems.append(f"{label}: timing lock lost (worst 1,024-bit window {100 * row['phase']['worst_window_rms']:.1f}% T "
                            f"from bit {row['phase']['worst_window_bit']}, {row['phase']['slip_bits']} bits slipped)")
        if rule in ("decode", "uc3") and status != read_model.OK:
            problems.append(f"{label}: status {names.get(status, status)}, the sector must decode")
        if "mark" in sector and row["mark"] != sector["mark"]:
            problems.append(f"{label}: framed on mark {row['mark']}, expected {sector['mark']}")
        if "erased" in sector and not sector["erased"][0] <= row["erased"] <= sector["erased"][1]:
            problems.append(f"{label}: {row['erased']} erased samples, expected {sector['erased'][0]} "
                            f"to {sector['erased'][1]}")
        if rule == "hard":
            if status == read_model.DECODE_FAIL and row["local_iters"] != 4 * row["global_iters"]:
                problems.append(f"{label}: {row['local_iters']} local iterations reported over "
                                f"{row['global_iters']} failed rounds of four")
            if row["model_global_iters"] != 3:
                problems.append(f"{label}: the model used {row['model_global_iters']} global iterations, "
                                "so the case does not test a sector that needs all three")
            if row["global_iters"] != row["model_global_iters"] or status != row["model_status"]:
                problems.append(f"{label}: block {names.get(status, status)} after {row['global_iters']} "
                                f"global iterations, model {names.get(row['model_status'])} after "
                                f"{row['model_global_iters']}")
        # The floating-point model scales check messages by 7/8 without the
        # decoder's rounding and fails sectors near the 30% point that the
        # block decodes, so a late sector only has to need every global
        # iteration in the model, and the block must converge in its third
        if rule == "late":
            if row["model_global_iters"] != 3:
                problems.append(f"{label}: the model gave {names.get(row['model_status'])} after "
                                f"{row['model_global_iters']} global iterations on the block's samples, so the "
                                "case does not test a sector that needs its third")
            if status != read_model.OK or row["global_iters"] != 3:
                problems.append(f"{label}: block {names.get(status, status)} after {row['global_iters']} "
                                f"global iterations, expected OK after 3 (model {names.get(row['model_status'])} "
                                f"after {row['model_global_iters']})")
        if rule == "deadline":
            if row["model_status"] == read_model.OK and row["model_global_iters"] == 1:
                problems.append(f"{label}: the model decodes in its first round, so no deadline is tested")
            if status != model_compare.DEADLINE:
                problems.append(f"{label}: status {names.get(status, status)}, expected DEADLINE")
            elif row["global_iters"] >= 3:
                problems.append(f"{label}: DEADLINE after {row['global_iters']} global iterations, "
                                "so the deadline did not cut the decode short")
        if rule == "fail" and (status not in (read_model.DECODE_FAIL, model_compare.DEADLINE)
                               or row["model_status"] != read_model.DECODE_FAIL):
            problems.append(f"{label}: block {names.get(status, status)}, model "
                            f"{names.get(row['model_status'])}, both must fail to decode")
        if rule == "no_data" and status not in (read_model.SYNC_LOST, read_model.DECODE_FAIL):
            problems.append(f"{label}: status {names.get(status, status)}, expected SYNC_LOST or DECODE_FAIL")
        if rule == "uc3":
            phase = row["phase"]
            if phase is None or "rule" not in phase:
                problems.append(f"{label}: no sample positions, so the lock rule was not applied")
            elif not 0.0 <= phase["track_rms"] < TRACK_RMS_MAX:
                problems.append(f"{label}: RMS timing error {100 * phase['track_rms']:.2f}% T through the "
                                f"sector, limit {100 * TRACK_RMS_MAX:.0f}% T")
        if rule == "track":
            phase = row["phase"]
            if phase is None:
                problems.append(f"{label}: no phase record")
            elif not 0.0 <= phase["track_rms"] < TRACK_RMS_MAX:
                problems.append(f"{label}: RMS timing error {100 * phase['track_rms']:.2f}% T through the "
                                f"sector, limit {100 * TRACK_RMS_MAX:.0f}% T")
            if phase is not None and not 0.0 <= phase["acq_rms"] < ACQ_RMS_MAX:
                problems.append(f"{label}: RMS timing error {100 * phase['acq_rms']:.2f}% T over preamble bits "
                                f"128 to 191, limit {100 * ACQ_RMS_MAX:.0f}% T")
    return problems


def read_timeline(case_dir):
    """Gates, completions and register values of timeline.txt, or None without the file."""
    path = Path(case_dir) / "timeline.txt"
    if not path.exists():
        return None
    timeline = {"ready_pct": None, "gates": [], "cpls": [], "regs": {}, "loads": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "ready_pct" and len(words) == 2:
            timeline["ready_pct"] = int(words[1])
        elif words[0] == "gate" and len(words) == 2:
            timeline["gates"].append(int(words[1]))
        elif words[0] == "cpl" and len(words) == 4:
            timeline["cpls"].append({"cycle": int(words[1]), "beat": int(words[2], 16), "beats": int(words[3])})
        elif words[0] == "reg" and len(words) == 4:
            timeline["regs"][int(words[1], 16)] = (int(words[2], 16), int(words[3]))
        elif words[0] == "load" and len(words) == 4:
            timeline["loads"][words[1]] = (int(words[2]), int(words[3]))
        else:
            raise ValueError(f"{path}:{number}: cannot parse {line!r}")
    return timeline


def check_registers(timeline):
    """Error bits, ignored gates and the error interrupt at the end of the run."""
    if timeline is None:
        return {"no OVERFLOW": "no timeline.txt, the end-of-run registers were not read",
                "no gate ignored": "no timeline.txt, the end-of-run registers were not read"}
    regs = timeline["regs"]
    missing = [f"0x{addr:03x}" for addr in LOGGED_REGISTERS if addr not in regs or regs[addr][1]]
    if missing:
        text = f"registers {', '.join(missing)} not read or answered with an error"
        return {"no OVERFLOW": text, "no gate ignored": text}
    err, ignored, irq = regs[write_case.ERR_STATUS][0], regs[CNT_GATE_IGNORED][0], regs[IRQ_STATUS][0]
    verdicts = {"no OVERFLOW": "" if not err & ERR_OVERFLOW else f"ERR_STATUS 0x{err:02x} has OVERFLOW"}
    gate_faults = []
    if ignored:
        gate_faults.append(f"CNT_GATE_IGNORED {ignored}")
    if err & ERR_GATE_BITS:
        gate_faults.append(f"ERR_STATUS 0x{err:02x}")
    if irq & IRQ_CH_ERROR:
        gate_faults.append(f"IRQ_STATUS 0x{irq:02x} has CH_ERROR")
    verdicts["no gate ignored"] = ", ".join(gate_faults)
    return verdicts


def full_rate_verdicts(rows, spec, timeline, compare_problems, period=model.FULL_RATE_CYCLES):
    """The rules of a run at full rate, or at a wider period, one verdict each: empty when the rule held."""
    reads = len(spec["sectors"])
    verdicts = {}
    rate = "full rate" if period == model.FULL_RATE_CYCLES else f"a gate every {period} cycles"
    if timeline is None:
        verdicts[rate] = "no timeline.txt, gate times unknown"
        verdicts["host keeps up"] = "no timeline.txt, completion ready share unknown"
    else:
        gates = timeline["gates"]
        spacing = sorted(set(np.diff(gates).tolist())) if len(gates) > 1 else []
        if len(gates) != reads:
            verdicts[rate] = f"{len(gates)} read gates for {reads} reads"
        elif spacing and spacing != [period]:
            verdicts[rate] = f"gate spacing {spacing} cycles, not {period}"
        else:
            verdicts[rate] = ""
        pct = timeline["ready_pct"]
        needed = 100.0 * (1 + model.USER_BEATS) * CHANNEL_MHZ / (model.FULL_RATE_CYCLES * HOST_MHZ)
        if pct is None:
            verdicts["host keeps up"] = "completion ready share not recorded"
        else:
            verdicts["host keeps up"] = "" if pct >= needed else \
                f"tready {pct}% of host cycles, {needed:.1f}% needed"
    verdicts.update(check_registers(timeline))

    order = []
    if len(rows) != reads:
        order.append(f"{len(rows)} completions compared for {reads} reads")
    refused = [row["index"] for row in rows if row["status"] in (FLUSHED, BAD_COMMAND)]
    if refused:
        order.append(f"reads {refused} FLUSHED or refused")
    order += [problem for problem in compare_problems if "another command" in problem]
    verdicts["completions in order"] = "; ".join(order)
    misses = [row["index"] for row in rows
              if row["status"] == model_compare.DEADLINE and row["model_status"] == read_model.OK]
    verdicts["DEADLINE only where the model fails"] = f"reads {misses} decode in the model" if misses else ""
    data = [problem for problem in compare_problems if "data" in problem or "beats" in problem]
    verdicts["data only when correct"] = "; ".join(data)
    unlocked = [row["index"] for row in rows if model_compare.lock_lost(row["phase"])]
    verdicts["timing lock held (test plan)"] = f"reads {unlocked} lost lock" if unlocked else ""
    if len(rows) < reads:
        for rule in ("DEADLINE only where the model fails", "data only when correct", "timing lock held (test plan)"):
            verdicts[rule] = verdicts[rule] or f"only {len(rows)} of {reads} reads could be judged"
    return verdicts


def print_full_rate_table(rows, timeline):
    """Per read: times, status, iterations, the model's outcome and the class of a miss."""
    names = read_model.STATUS_NAMES
    cpls = timeline["cpls"] if timeline else []
    gates = timeline["gates"] if timeline else []
    print(f"\n{'read':>4} {'gate':>8} {'cpl':>8} {'latency':>7}  {'block':<12} {'g/l':<5} {'mark':>4} "
          f"{'erased':>6}  {'model':<12} {'g/l':<5} miss")
    for row in rows:
        index = row["index"]
        gate = gates[index] if index < len(gates) else None
        cpl = cpls[index]["cycle"] if index < len(cpls) else None
        latency = cpl - gate if gate is not None and cpl is not None else None
        status = row["status"]
        miss = ""
        if status != read_model.OK:
            also = "model fails too" if row["model_status"] != read_model.OK else "model decodes"
            kind = "FLUSHED" if status == FLUSHED else row["block_class"] or names.get(status, str(status))
            miss = f"{kind}, {also}"
        print(f"{index:>4} {gate if gate is not None else '-':>8} {cpl if cpl is not None else '-':>8} "
              f"{latency if latency is not None else '-':>7}  "
              f"{names.get(status, 'FLUSHED' if status == FLUSHED else str(status)):<12} "
              f"{row['global_iters']}/{row['local_iters']:<3} {row['mark']:>4} {row['erased']:>6}  "
              f"{names.get(row['model_status'], str(row['model_status'])):<12} "
              f"{row['model_global_iters']}/{sum(row['model_rounds']):<3} {miss}")


def print_loads(timeline):
    """Busy cycles of each decoder and of the global bank over the run, as the testbench counted them."""
    loads = timeline["loads"] if timeline else {}
    if not loads:
        print("\nengine loads: not recorded")
        return
    print()
    for name, (busy, window) in sorted(loads.items()):
        print(f"load {name:<9} {busy:>8} busy cycles of {window:>8}  {100.0 * busy / max(window, 1):5.1f}%")


def check_zero_seed(case_dir):
    """The block's write of the zero-seed LBA against the write model, and the seed it used."""
    problems = []
    case = json.loads((Path(case_dir) / "case.json").read_text())
    command = case["commands"][0]
    seed = write_case.spec_seed(command["lba"], command["key"])
    if seed != model.SEED_ZERO_SUBSTITUTE:
        problems.append(f"LBA {command['lba']:012x} has seed {seed:08x}, so it does not test the zero seed")
    if write_case.check(case["name"], case_dir):
        problems.append("the block's write differs from the write model (see the capture check above)")
        return problems
    nrz, _ = write_case.read_capture(str(Path(case_dir) / "wcap_0.hex"))
    lines = nrz[model.WRITE_LATENCY : model.WRITE_LATENCY + model.SECTOR_CYCLES]
    sector = ((lines[:, None] >> np.arange(8)) & 1).reshape(-1).astype(np.uint8)
    codeword = write_case.spec_codeword(sector, model.load_tables().ilv_skew)
    unscrambled = np.packbits(codeword[:171].reshape(-1), bitorder="little").tobytes()[: model.USER_BYTES]
    user = bytes.fromhex(command["user"])
    differ = sum(a != b for a, b in zip(unscrambled, user))
    print(f"zero seed: LBA {command['lba']:012x} would have seed 0 and is written with {seed:08x}; "
          f"taken as a zero seed, {differ} of {model.USER_BYTES} user bytes would differ")
    if differ == 0:
        problems.append("the written payload is not scrambled, so the seed replacement is not visible")
    return problems


def read_servo(case_dir):
    """Sector pulses and the read gate's first high and first low edges as the block sampled them."""
    path = Path(case_dir) / "servo.txt"
    events = {"pulse": [], "high": [], "low": []}
    if not path.exists():
        return None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in events:
            raise ValueError(f"{path}:{number}: cannot parse {line!r}")
        events[words[0]].append(int(words[1]))
    return events


def gap_model_note(case_dir, spec, index, sector):
    """The read model on a failed read's own ADC words, under its zone's target, as a note for the report."""
    path = Path(case_dir) / f"rcap_{index}.hex"
    if not path.exists():
        return "no sample file"
    target = GAP_TARGET_MISSET if sector["zone"] == GAP_ZONE_MISSET else signal.DEFAULT_TARGET
    profile = read_model.ReadProfile(signal=signal.Profile(fir_tap=tuple(spec["fir_tap"]), target=target),
                                     fir_taps=spec["fir_taps"])
    words = plant_model.read_samples(path)[: read_case.READ_GATE]
    result = read_model.ReadModel().read(words, profile, sector["lba"], spec["key"])
    return f"model {result.name} on the same samples"


def check_gate_gap(case_dir, spec):
    """Gate timing as sampled, every read OK with its written data, tracking, lock and end registers."""
    make_schedule, period, full_cover, _ = GAP_CASES[spec["name"]]
    sectors = spec["sectors"]
    reads = len(sectors)
    names = read_model.STATUS_NAMES
    problems = []
    log_path = Path(case_dir) / "read_log.txt"
    completions = model_compare.read_log(log_path) if log_path.exists() else []
    phases = model_compare.read_phase_log(Path(case_dir) / "phase_log.txt")
    servo = read_servo(case_dir)
    if len(completions) != reads:
        problems.append(f"{len(completions)} completions logged for {reads} reads")

    # Timing at the ports
    measured = [{} for _ in sectors]
    if servo is None:
        problems.append("no servo.txt, the gate timing is unknown")
    else:
        pulses, highs, lows = servo["pulse"], servo["high"], servo["low"]
        spacing = sorted(set(np.diff(pulses).tolist()))
        if spacing != [period]:
            problems.append(f"sector pulses {spacing} cycles apart, not {period}")
        if len(highs) != reads or len(lows) != reads:
            problems.append(f"{len(highs)} gate rises and {len(lows)} falls for {reads} reads")
        for index in range(min(reads, len(highs), len(lows))):
            row = measured[index]
            row["high"] = lows[index] - highs[index]
            row["after_pulse"] = highs[index] - pulses[index] if index < len(pulses) else None
            if index:
                row["low"] = highs[index] - lows[index - 1]
            if row["high"] < read_case.READ_GATE:
                problems.append(f"read {index}: gate high {row['high']} cycles, the specification asks "
                                f"{read_case.READ_GATE}")
            if row["after_pulse"] != GAP_PULSE_TO_GATE:
                problems.append(f"read {index}: gate {row['after_pulse']} cycles after its pulse, "
                                f"planned {GAP_PULSE_TO_GATE}")
            if index and row["low"] != sectors[index]["low"]:
                problems.append(f"read {index}: gate low {row['low']} cycles before it, planned "
                                f"{sectors[index]['low']}")

    # Zone frequency word after each read but the last, in the order logged
    written_back = []
    timeline_path = Path(case_dir) / "timeline.txt"
    if timeline_path.exists():
        for line in timeline_path.read_text().splitlines():
            words = line.split()
            if len(words) == 4 and words[0] == "reg" and int(words[1], 16) in (ZONE_FREQ, ZONE_FREQ + 4):
                written_back.append(int(words[2], 16))

    # Every read OK with the data written, and timing in the reset-target zone
    print(f"\n{'read':>4} {'zone':>4} {'after':>5} {'low':>4} {'lead':>4} {'high':>5}  {'status':<12} {'mark':>4} "
          f"{'g/l':<5} {'track %T':>8} {'worst 1,024 %T':>14} {'slip':>4} {'zone freq':>9}  verdict")
    failed = []
    for index, sector in enumerate(sectors):
        completion = completions[index] if index < len(completions) else None
        phase = phases.get(index)
        faults = []
        status = None
        if completion is None:
            faults.append("no completion")
        else:
            beat = completion["status_beat"]
            status = (beat >> model_compare.STATUS_LSB) & 0xF
            if (beat & 0xFFFF) != sector["id"] or ((beat >> 64) & ((1 << 48) - 1)) != sector["lba"]:
                faults.append(f"completion of another command, beat {beat:032x}")
            if status != read_model.OK:
                faults.append(f"status {names.get(status, status)}")
            elif completion["beats"] != 1 + model.USER_BEATS:
                faults.append(f"status OK with {completion['beats']} beats")
            elif model.beats_to_bytes(completion["data"]) != bytes.fromhex(sector["user"]):
                faults.append("status OK with wrong data")
        # A mis-set target also misleads the timing loop's decisions, so the
        # timing of those reads is printed and not judged
        if phase is None:
            faults.append("no phase record")
        elif sector["zone"] == GAP_ZONE_RESET:
            if model_compare.lock_lost(phase):
                faults.append(f"timing lock lost ({100 * phase['worst_window_rms']:.1f}% T in the 1,024 bits from "
                              f"bit {phase['worst_window_bit']}, {phase['slip_bits']} bits slipped)")
            if not 0.0 <= phase["track_rms"] < TRACK_RMS_MAX:
                faults.append(f"RMS timing error {100 * phase['track_rms']:.2f}% T through the sector, limit "
                              f"{100 * TRACK_RMS_MAX:.0f}% T")
        if status is not None and status != read_model.OK:
            try:
                faults.append(gap_model_note(case_dir, spec, index, sector))
            except Exception as error:  # noqa: BLE001 - the note only explains a failure already counted
                faults.append(f"model not run on the samples ({type(error).__name__}: {error})")
        if faults:
            failed.append(index)
            problems.append(f"read {index} (zone {sector['zone']}, low {sector['low']}, lead {sector['lead']}): "
                            + "; ".join(faults))
        beat = completion["status_beat"] if completion else 0
        row = measured[index]
        after = f"z{sectors[index - 1]['zone']}" if index else "-"
        print(f"{index:>4} {sector['zone']:>4} {after:>5} {row.get('low', '-'):>4} {sector['lead']:>4} "
              f"{row.get('high', '-'):>5}  {names.get(status, '-') if status is not None else '-':<12} "
              f"{(beat >> model_compare.MARK_LSB) & 3:>4} "
              f"{(beat >> model_compare.GLOBAL_LSB) & 3}/{(beat >> model_compare.LOCAL_LSB) & 0xF:<3} "
              f"{100 * phase['track_rms'] if phase else -1:>8.2f} "
              f"{100 * phase['worst_window_rms'] if phase else -1:>14.2f} "
              f"{phase['slip_bits'] if phase else '-':>4} "
              f"{f'{written_back[index]:08x}' if index < min(len(written_back), reads - 1) else '-':>9}  "
              f"{'; '.join(faults) if faults else 'ok'}")

    # Each low time and lead after a read of the other zone
    if full_cover:
        for zone in (GAP_ZONE_RESET, GAP_ZONE_MISSET):
            after = [sector for index, sector in enumerate(sectors)
                     if index and sector["zone"] == zone and sectors[index - 1]["zone"] != zone]
            missing_lows = sorted(set(range(1, GAP_LOW_MAX + 1)) - {sector["low"] for sector in after})
            missing_leads = sorted(set(GAP_LEADS) - {sector["lead"] for sector in after})
            if missing_lows or missing_leads:
                problems.append(f"zone {zone} after the other zone lacks low times {missing_lows} "
                                f"and leads {missing_leads}")

    timeline = read_timeline(case_dir)
    if timeline is not None:
        print("zone frequency words at the end: " + ", ".join(
            f"zone {zone} 0x{timeline['regs'][ZONE_FREQ + 4 * zone][0]:08x}"
            for zone in (GAP_ZONE_RESET, GAP_ZONE_MISSET) if ZONE_FREQ + 4 * zone in timeline["regs"]))
    verdicts = check_registers(timeline)
    report_verdicts(verdicts, problems)
    print(f"{spec['name']}: {reads} reads, {len(failed)} failed ({failed}), {len(problems)} problems")
    return problems


def report_verdicts(verdicts, problems):
    """Print each rule's verdict, add the faults to problems, and print every problem."""
    for rule, fault in verdicts.items():
        print(f"{'held' if not fault else 'NOT HELD':<8}  {rule}{': ' + fault if fault else ''}")
        if fault:
            problems.append(f"{rule}: {fault}")
    for problem in problems:
        print(f"FAIL: {problem}")


def check(case_dir, jobs):
    spec = json.loads((Path(case_dir) / "compare.json").read_text())
    if spec["name"] in GAP_CASES:
        try:
            return check_gate_gap(case_dir, spec)
        except Exception as error:  # noqa: BLE001 - a check step that cannot run fails the test
            print(f"FAIL: check step failed: {type(error).__name__}: {error}")
            return [f"check step failed: {error}"]
    for name in ("compare.txt", "compare_rows.json"):
        if (Path(case_dir) / name).exists():
            (Path(case_dir) / name).unlink()
    rows, compare_problems = model_compare.compare(case_dir, jobs=jobs)
    problems = list(compare_problems)
    if len(rows) != len(spec["sectors"]):
        problems.append(f"{len(rows)} of {len(spec['sectors'])} reads compared")
    problems += check_rules(rows, spec)
    timeline = read_timeline(case_dir)
    if spec["name"] in FULL_RATE_CASES or spec["name"] in SPACED_CASES:
        print_full_rate_table(rows, timeline)
        print_loads(timeline)
        verdicts = full_rate_verdicts(rows, spec, timeline, compare_problems,
                                      SPACED_CASES.get(spec["name"], model.FULL_RATE_CYCLES))
        if spec["name"] == "sys_full_rate_long":
            verdicts.update(uc4_counts(rows, timeline))
    else:
        verdicts = check_registers(timeline)
    if spec["name"] in UC3_CASES:
        verdicts.update(uc3_figures(case_dir, rows))
    if spec["name"] == "sys_zero_seed_read":
        zero_seed = check_zero_seed(case_dir)
        verdicts["seed replacement seen in the write"] = "; ".join(zero_seed)
    print()
    if timeline is not None:
        names = {write_case.ERR_STATUS: "ERR_STATUS", CNT_GATE_IGNORED: "CNT_GATE_IGNORED",
                 CNT_FLUSHED: "CNT_FLUSHED", IRQ_STATUS: "IRQ_STATUS", CH_STATUS: "CH_STATUS", ZONE_FREQ: "ZONE_FREQ"}
        print("end of run: " + ", ".join(f"{names[addr]} 0x{value:x}"
                                          for addr, (value, _) in sorted(timeline["regs"].items())))
    report_verdicts(verdicts, problems)
    print(f"{spec['name']}: {len(rows)} reads compared, {len(problems)} problems")
    return problems


def generate(args):
    case = SystemCase(args.name, zlib.crc32(args.name.encode()) ^ args.seed, args.taps)
    CASES[args.name](case, args)
    case.write(args.case_dir)
    print(f"{args.name}: {len(case.sectors)} reads, {len(case.ops)} operations in {args.case_dir}")


def run(args):
    """Generate, simulate and check one case outside the test runner, for the long runs."""
    build_dir = Path(args.build).resolve()
    case_dir = build_dir / args.name
    case_dir.mkdir(parents=True, exist_ok=True)
    args.case_dir = str(case_dir)
    generate(args)
    spec = json.loads((case_dir / "compare.json").read_text())
    extra = [f"+cpl_ready_pct={args.cpl_ready_pct}"] + (["+phase_dump"] if spec.get("phase_dump") else [])
    simulated = model_compare.simulate(case_dir, build_dir, args.sim_seed, len(spec["sectors"]), args.params,
                                       test=args.name, extra=extra)
    # The summary is printed even after a failed simulation, from what it logged
    problems = check(case_dir, args.jobs)
    if not simulated:
        print(f"FAIL: the simulation failed, see {case_dir / 'sim.log'}")
    return 1 if problems or not simulated else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="step", required=True)
    make = sub.add_parser("generate")
    make.add_argument("name", choices=sorted(CASES))
    make.add_argument("case_dir")
    make.add_argument("--taps", type=int, default=signal.FIR_TAPS, help="FIR_TAPS of the build")
    make.add_argument("--snr", type=float, default=SNR_1, help="the 1%% operating point in dB")
    make.add_argument("--sectors", type=int, default=64, help="reads of sys_full_rate_long")
    make.add_argument("--snr-30", type=float, default=SNR_30, help="the 30%% operating point in dB")
    make.add_argument("--clean", type=int, default=CLEAN_BEFORE_SM2, help="clean bits before SM2")
    make.add_argument("--seed", type=int, default=0, help="varies the data, LBAs and noise")
    test = sub.add_parser("check")
    test.add_argument("case_dir")
    test.add_argument("--jobs", type=int, default=1, help="model reads in parallel")
    long_run = sub.add_parser("run")
    long_run.add_argument("name", choices=sorted(CASES))
    long_run.add_argument("--build", required=True)
    long_run.add_argument("--taps", type=int, default=signal.FIR_TAPS)
    long_run.add_argument("--snr", type=float, default=SNR_1)
    long_run.add_argument("--sectors", type=int, default=64)
    long_run.add_argument("--snr-30", type=float, default=SNR_30, help="the 30%% operating point in dB")
    long_run.add_argument("--clean", type=int, default=CLEAN_BEFORE_SM2)
    long_run.add_argument("--seed", type=int, default=0)
    long_run.add_argument("--sim-seed", type=int, default=1)
    long_run.add_argument("--cpl-ready-pct", type=int, default=40)
    long_run.add_argument("--params", nargs="*", default=[])
    long_run.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    if args.step == "generate":
        generate(args)
        return 0
    if args.step == "run":
        return run(args)
    return 1 if check(args.case_dir, args.jobs) else 0


if __name__ == "__main__":
    sys.exit(main())
