#!/usr/bin/env python3
"""Read-path top-level cases: stimulus and expected results for kr_read_tests.svh."""

import argparse
import os
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "write"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import kr_det_model as det  # noqa: E402
import kr_model as model  # noqa: E402
import kr_signal_model as signal  # noqa: E402
import write_case  # noqa: E402

OP_READ = 1
ST_OK = 0
ST_CRC_FAIL = 2
ST_TAG_MISMATCH = 3
ST_SYNC_LOST = 4
MARK_NONE = 0
MARK_SM1 = 1
MARK_SM2 = 2

FIR_TAP = 0x00
TARGET = 0x40
TARGET4 = 0x44

# Read operations, shared with kr_read_tests.svh
write_case.OPS.update(
    {"plant_load": 0x20, "read_gate": 0x21, "read_cpl": 0x22, "plant_flip": 0x28, "read_erased": 0x29,
     "cpl_hold": 0x2A, "cpl_take": 0x2B, "cut_reset": 0x2C, "read_cut": 0x2D}
)

# Plant word 0 is sampled by the edge that first samples the gate high. A READ
# takes its read record from that word, so the gate is held for the record.
READ_GATE = det.RECORD_BITS // model.LANES
READ_TIMEOUT = 60000
SNR_DB = 30.0

# Status, LBA, ID, opcode, mark used and erasure count
ERASED_MASK = 0xFFFF << 32
READ_MASK = write_case.STATUS_MASK | (0x3 << 30) | ERASED_MASK

# Framer defaults: each mark window is centred where the mark ends at a gate
# lead of PREAMBLE_OFFSET bits. The plant's lead is GATE_OFFSET, so in sector
# bits the windows sit WINDOW_SHIFT bits after the marks.
PREAMBLE_OFFSET = 32
SYNC_WINDOW = 48
MARK_MATCH = 2
SM1_END = model.BLOCK0_START - 1
SM2_END = SM1_END + model.BLOCK0_BITS + model.MARK_BITS

# Plant gate offset in bits, and the asperity detector's guard words before
# and after at the profile's reset value
GATE_OFFSET = 16
WINDOW_SHIFT = PREAMBLE_OFFSET - GATE_OFFSET

# Host registers for the cut completion
IRQ_STATUS = 0x008
CNT_OUT_CUT = 0x01C
IRQ_CH_DOWN = 1 << 2
IRQ_OUT_CUT = 1 << 3
TA_GUARD_BEFORE = 8
TA_GUARD_AFTER = 8


class ReadCase(write_case.Case):
    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.read_data = []
        self.fir_taps = signal.FIR_TAPS

    def set_profile(self, zone, taps, target=signal.DEFAULT_TARGET):
        base = write_case.PROFILE_BASE + write_case.PROFILE_STRIDE * zone
        for index, tap in enumerate(taps):
            self.apb_write(base + FIR_TAP + 4 * index, int(tap) & 0x3FF)
        codes = [int(value) & 0xFF for value in target]
        self.apb_write(base + TARGET, codes[0] | codes[1] << 8 | codes[2] << 16 | codes[3] << 24)
        self.apb_write(base + TARGET4, codes[4])

    def push_read(self, zone, lba, cmd_id=None):
        cmd_id = self.new_id() if cmd_id is None else cmd_id
        self.beats.append((OP_READ | zone << 8 | cmd_id << 16 | lba << 32, 1))
        self.op("push", 0, 1)
        return {"id": cmd_id, "zone": zone, "lba": lba, "key": self.key}

    def plant_load(self, capture, snr_db, seed):
        self.op("plant_load", capture, int(round(snr_db * 100)), seed)

    def read_sector(self, cycles=READ_GATE):
        self.pulse()
        self.op("read_gate", 0, cycles)

    def plant_flip(self, first_bit, mask):
        self.op("plant_flip", first_bit, mask)

    def expect_read(self, command, status, user=None, mark=MARK_SM1, erased=0):
        """Status beat and data; erased=(low, high) checks the erasure count against a range."""
        value = command["id"] | OP_READ << 16 | status << 20 | mark << 30 | command["lba"] << 64
        mask = READ_MASK
        if isinstance(erased, tuple):
            mask &= ~ERASED_MASK
        else:
            value |= erased << 32
        if status == ST_OK:
            beats = model.bytes_to_beats(user)
            assert len(beats) == model.USER_BEATS
            self.read_data.extend(beats)
        self.cpls.append((value, mask))
        self.op("read_cpl", 0, READ_TIMEOUT)
        if isinstance(erased, tuple):
            self.op("read_erased", 0, erased[0], erased[1])

    def write(self, case_dir):
        super().write(case_dir)
        with open(os.path.join(case_dir, "read_data.hex"), "w") as out:
            for beat in self.read_data:
                out.write(f"{beat:032x}\n")
            if not self.read_data:
                out.write("0" * 32 + "\n")


def wiener_taps(count):
    """Quantized Wiener taps for the default plant and the reset target."""
    profile, solution = signal.profile_with_equalizer(taps=count)
    print(f"Wiener taps {profile.fir_tap}, delay {solution.delay}, error {solution.error_db:.1f} dB")
    return profile.fir_tap


def wrong_seed_status(user, lba_written, lba_read, key):
    """Status that the sector format predicts for descrambling with another LBA's seed."""
    payload = user + zlib.crc32(user).to_bytes(4, "little") + (lba_written & 0xFFFFFFFF).to_bytes(4, "little")
    bits = np.unpackbits(np.frombuffer(payload, dtype=np.uint8), bitorder="little")
    written = write_case.spec_scrambler(write_case.spec_seed(lba_written, key), bits.size)
    read = write_case.spec_scrambler(write_case.spec_seed(lba_read, key), bits.size)
    seen = np.packbits(bits ^ written ^ read, bitorder="little").tobytes()
    if zlib.crc32(seen[:4096]) != int.from_bytes(seen[4096:4100], "little"):
        return ST_CRC_FAIL
    if int.from_bytes(seen[4100:4104], "little") != lba_read & 0xFFFFFFFF:
        return ST_TAG_MISMATCH
    return ST_OK


def mark_distances(bits, mark, last_bit):
    """Hamming distance to a mark of the 24 bits ending at each sector bit of its window."""
    pattern = model.mark_bits(mark)
    ends = range(last_bit + WINDOW_SHIFT - SYNC_WINDOW, last_bit + WINDOW_SHIFT + SYNC_WINDOW + 1)
    return {end: int(np.count_nonzero(bits[end - model.MARK_BITS + 1 : end + 1] != pattern)) for end in ends}


def spec_framing(bits, tables):
    """Mark and first data bit that the framing rule gives on error-free hard decisions."""
    windows = (
        (MARK_SM1, tables.sync_mark1, SM1_END, 0),
        (MARK_SM2, tables.sync_mark2, SM2_END, model.BLOCK0_BITS + model.MARK_BITS),
    )
    closest = []
    for mark, pattern, last_bit, back in windows:
        distances = mark_distances(bits, pattern, last_bit)
        end = min(distances, key=lambda position: (distances[position], position))
        closest.append((distances[last_bit], min(d for position, d in distances.items() if position != last_bit)))
        if distances[end] <= MARK_MATCH:
            return mark, end + 1 - back, closest
    return MARK_NONE, None, closest


def corrupt_marks(case, written, errors, mark):
    """Flip errors[0] bits of SM1 and errors[1] of SM2 in the played record.

    The record holds NRZ, and the detector decides NRZ bits, so a flipped bit is
    one wrong hard decision at 30 dB even though it moves two transitions. The
    draw is repeated until the framing rule, applied to the corrupted sector,
    gives the intended mark with data block 0 in its own place.
    """
    assert not any(case.precomp[written["zone"]]), "a flipped bit would keep a stale precompensation code"
    tables = model.load_tables()
    bits = model.WriteModel(tables).sector(bytes.fromhex(written["user"]), written["lba"], case.key)
    starts = (model.MARK1_START, model.MARK2_START)
    for _ in range(1000):
        flipped = bits.copy()
        masks = []
        for start, count in zip(starts, errors):
            offsets = np.sort(case.rng.choice(model.MARK_BITS, count, replace=False))
            flipped[start + offsets] ^= 1
            masks.append(sum(1 << int(offset) for offset in offsets))
        framed, first_bit, closest = spec_framing(flipped, tables)
        if framed == mark and (mark == MARK_NONE or first_bit == model.BLOCK0_START):
            break
    else:
        raise RuntimeError(f"no draw of {errors} mark errors frames on mark {mark}")
    for start, mask in zip(starts, masks):
        if mask:
            case.plant_flip(start, mask)
    for name, mask, (own, other) in zip(("SM1", "SM2"), masks, closest):
        print(f"{name}: flip mask {mask:06x}, distance {own} at its place, {other} elsewhere in its window")
    print(f"framing rule on the corrupted sector: mark {framed}, first data bit {first_bit}")


def asperity_erased_range(start, length):
    """Erased samples that the asperity detector gives for a strong flat asperity.

    Sample j is taken at record position j + 0.5 - gate_offset, so the asperity
    covers samples start + 16 to start + length + 15. A 16-sample sum is over
    the threshold when both of its words lie inside, under it when neither
    touches the asperity, and either way for the words at the edges.
    """
    first_sample = start + GATE_OFFSET
    last_sample = start + length + GATE_OFFSET - 1
    first_full = -(-first_sample // 8)
    last_full = (last_sample + 1) // 8 - 1
    first_touched = first_sample // 8
    last_touched = last_sample // 8
    guards = TA_GUARD_BEFORE + TA_GUARD_AFTER
    fewest = last_full - first_full + guards
    most = last_touched + 1 - first_touched + 1 + guards
    return 8 * fewest, 8 * most, 8 * (last_touched + 1 + TA_GUARD_AFTER) + 7


def program_read(case, key):
    case.set_key(key)
    case.set_precomp(0, [0] * 16)
    case.set_profile(0, wiener_taps(case.fir_taps))


def write_then_read(case):
    program_read(case, case.random_key())
    written = case.push_write(0)
    write_case.encoded_wait(case)
    case.sector(written)
    case.expect_cpl(written, write_case.ST_OK)
    case.wait_ch(2 * write_case.CAPTURE_TAIL)
    case.plant_load(0, SNR_DB, int(case.rng.integers(1, 1 << 31)))
    return written


def case_read_basic(case):
    written = write_then_read(case)
    command = case.push_read(0, written["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_read(command, ST_OK, bytes.fromhex(written["user"]))
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


def case_read_wrong_lba(case):
    written = write_then_read(case)
    lba = (written["lba"] + 1 + int(case.rng.integers(0, 1 << 20))) % (1 << 48)
    status = wrong_seed_status(bytes.fromhex(written["user"]), written["lba"], lba, case.key)
    print(f"read at LBA {lba:012x} of a sector written at {written['lba']:012x}: expect status {status}")
    command = case.push_read(0, lba)
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_read(command, status)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


def read_with_marks(case, errors, mark, status):
    written = write_then_read(case)
    corrupt_marks(case, written, errors, mark)
    command = case.push_read(0, written["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_read(command, status, bytes.fromhex(written["user"]), mark)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


def case_read_sm1_err1(case):
    read_with_marks(case, (1, 0), MARK_SM1, ST_OK)


def case_read_sm1_err2(case):
    read_with_marks(case, (2, 0), MARK_SM1, ST_OK)


def case_read_sm2_frames(case):
    read_with_marks(case, (3, 0), MARK_SM2, ST_OK)


def case_read_sync_lost(case):
    read_with_marks(case, (3, 3), MARK_NONE, ST_SYNC_LOST)


def case_read_asperity_sm1(case):
    start, length = case.asperity
    assert start <= model.MARK1_START and start + length >= model.BLOCK0_START, "the asperity must cover SM1"
    fewest, most, last_sample = asperity_erased_range(start, length)
    # The flagged span must end well before the SM2 window
    assert last_sample - GATE_OFFSET < SM2_END + WINDOW_SHIFT - SYNC_WINDOW - model.MARK_BITS
    print(f"asperity over record bits {start} to {start + length - 1}: expect {fewest} to {most} erased samples")
    written = write_then_read(case)
    command = case.push_read(0, written["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_read(command, ST_OK, bytes.fromhex(written["user"]), MARK_SM2, (fewest, most))
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


def case_read_cut_output(case):
    written = write_then_read(case)
    user = bytes.fromhex(written["user"])

    # Status beat and part of the data taken, then the stream held
    case.op("cpl_hold", 1)
    command = case.push_read(0, written["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    taken = 1 + int(case.rng.integers(90, 110))
    print(f"completion held after {taken} beats")
    case.op("cpl_take", 0, taken, READ_TIMEOUT)
    case.wait_ch(500)

    # Channel reset alone, then the cut packet
    case.op("cut_reset", 0, int(case.rng.integers(20, 60)))
    case.cpls.append((command["id"] | OP_READ << 16 | ST_OK << 20 | MARK_SM1 << 30 | command["lba"] << 64,
                      READ_MASK))
    case.read_data.extend(model.bytes_to_beats(user))
    case.op("read_cut", 0, READ_TIMEOUT)
    case.apb_expect(CNT_OUT_CUT, 1)
    case.apb_expect(IRQ_STATUS, IRQ_OUT_CUT, IRQ_OUT_CUT)
    case.apb_expect(IRQ_STATUS, IRQ_CH_DOWN, IRQ_CH_DOWN)
    case.cpl_none()

    # The same capture read again once the ports reopen
    case.apb_poll(write_case.HOST_STATUS, 0, 1)
    program_read(case, case.key)
    case.plant_load(0, SNR_DB, int(case.rng.integers(1, 1 << 31)))
    again = case.push_read(0, written["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.read_sector()
    case.expect_read(again, ST_OK, user)
    case.apb_expect(CNT_OUT_CUT, 1)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)
    case.cpl_none()


CASES = {
    "read_basic": case_read_basic,
    "read_wrong_lba": case_read_wrong_lba,
    "read_sm1_err1": case_read_sm1_err1,
    "read_sm1_err2": case_read_sm1_err2,
    "read_sm2_frames": case_read_sm2_frames,
    "read_sync_lost": case_read_sync_lost,
    "read_asperity_sm1": case_read_asperity_sm1,
    "read_cut_output": case_read_cut_output,
}


def generate(name, case_dir, fir_taps, asperity):
    case = ReadCase(name, zlib.crc32(name.encode()))
    case.fir_taps = fir_taps
    case.asperity = asperity
    case.apb_poll(write_case.HOST_STATUS, 0, 1)
    CASES[name](case)
    case.end()
    case.write(case_dir)
    print(f"{name}: {len(case.ops)} operations in {case_dir}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("generate",))
    parser.add_argument("name", choices=sorted(CASES))
    parser.add_argument("case_dir")
    parser.add_argument("--taps", type=int, default=signal.FIR_TAPS, help="FIR_TAPS of the build")
    parser.add_argument("--asperity", type=int, nargs=2, metavar=("START", "LENGTH"),
                        help="the plant's flat asperity, as in +plant_asperity_start and _length")
    args = parser.parse_args()
    generate(args.name, args.case_dir, args.taps, args.asperity)
    return 0


if __name__ == "__main__":
    sys.exit(main())
