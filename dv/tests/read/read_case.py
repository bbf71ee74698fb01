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

import kr_model as model  # noqa: E402
import kr_signal_model as signal  # noqa: E402
import write_case  # noqa: E402

OP_READ = 1
ST_OK = 0
ST_CRC_FAIL = 2
ST_TAG_MISMATCH = 3
MARK_SM1 = 1

FIR_TAP = 0x00
TARGET = 0x40
TARGET4 = 0x44

# Read operations, shared with kr_read_tests.svh
write_case.OPS.update({"plant_load": 0x20, "read_gate": 0x21, "read_cpl": 0x22})

# Plant word 0 is sampled by the edge that first samples the gate high, so a
# gate as long as the write's covers the sector and its gate offset
READ_GATE = write_case.FULL_GATE
READ_TIMEOUT = 60000
SNR_DB = 30.0

# Status, LBA, ID, opcode, mark used and erasure count
READ_MASK = write_case.STATUS_MASK | (0x3 << 30) | (0xFFFF << 32)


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
        self.op("plant_load", capture, int(round(snr_db * 10)), seed)

    def read_sector(self, cycles=READ_GATE):
        self.pulse()
        self.op("read_gate", 0, cycles)

    def expect_read(self, command, status, user=None):
        value = command["id"] | OP_READ << 16 | status << 20 | MARK_SM1 << 30 | command["lba"] << 64
        if status == ST_OK:
            beats = model.bytes_to_beats(user)
            assert len(beats) == model.USER_BEATS
            self.read_data.extend(beats)
        self.cpls.append((value, READ_MASK))
        self.op("read_cpl", 0, READ_TIMEOUT)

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


def write_then_read(case):
    case.set_key(case.random_key())
    case.set_precomp(0, [0] * 16)
    case.set_profile(0, wiener_taps(case.fir_taps))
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


CASES = {
    "read_basic": case_read_basic,
    "read_wrong_lba": case_read_wrong_lba,
}


def generate(name, case_dir, fir_taps):
    case = ReadCase(name, zlib.crc32(name.encode()))
    case.fir_taps = fir_taps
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
    args = parser.parse_args()
    generate(args.name, args.case_dir, args.taps)
    return 0


if __name__ == "__main__":
    sys.exit(main())
