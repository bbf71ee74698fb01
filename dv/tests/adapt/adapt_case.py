#!/usr/bin/env python3
"""Capture, replay and adaptation cases at the top level: stimulus for kr_adapt_tests.svh and checks."""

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
sys.path.insert(0, str(ROOT / "scripts"))

import kr_model as model  # noqa: E402
import kr_plant_model as plant  # noqa: E402
import kr_read_model as read_model  # noqa: E402
import kr_signal_model as signal  # noqa: E402
import model_compare  # noqa: E402
import read_case  # noqa: E402
import write_case  # noqa: E402

write_case.OPS.update({"read_log": 0x23, "apb_log": 0x40, "note": 0x41})

OP_READ = 1
OP_REDECODE = 3
CAPTURE_FLAG = 1 << 4

# Adaptation registers
ADAPT_CTRL = 0x800
ADAPT_STATUS = 0x804
CTRL_CAPTURE_ARM = 1 << 0
CTRL_CAPTURE_CLEAR = 1 << 1
STATUS_HELD = 1 << 0
STATUS_CAPTURING = 1 << 1
STATUS_ARMED = 1 << 2
STATUS_REPLAYING = 1 << 3
STATUS_REPLAY_EMPTY = 1 << 4
STATUS_FLAGS = 0x1F
LENGTH_LSB = 16
LENGTH_MASK = 0x1FFF << LENGTH_LSB

# Profile fields
TARGET = 0x40
TARGET4 = 0x44

# Completion fields
STATUS_LSB = 20
MARK_LSB = 30
LBA_MASK = (1 << 48) - 1

CPL_TIMEOUT = model_compare.READ_CPL_TIMEOUT
SNR_DB = 30.0

# A replay of L words keeps the receiver busy for L + 3 cycles, and an empty
# capture replays FULL_RATE_CYCLES words of zeros
REPLAY_EXTRA = 3

# Target with its polarity reversed. The slicer decides against sign(t0), so
# timing recovery sees the same ideal samples and holds lock, while the
# detector decides every bit inverted and finds neither sync mark.
REVERSED_TARGET = tuple(-tap for tap in signal.DEFAULT_TARGET)


class AdaptCase(model_compare.CompareCase):
    def __init__(self, name, seed, fir_taps):
        super().__init__(name, seed, fir_taps)
        self.expected = []
        self.reads = []
        self.notes = []

    def setup(self):
        super().setup()
        self.target = signal.DEFAULT_TARGET

    def set_target(self, zone, target):
        codes = [int(value) & 0xFF for value in target]
        base = write_case.PROFILE_BASE + write_case.PROFILE_STRIDE * zone
        self.apb_write(base + TARGET, codes[0] | codes[1] << 8 | codes[2] << 16 | codes[3] << 24)
        self.apb_write(base + TARGET4, codes[4])

    def new_sector(self):
        """A sector written by the codec model into a capture the plant can play."""
        lba = int(self.rng.integers(0, 1 << 48))
        user = self.rng.integers(0, 256, model.USER_BYTES, dtype=np.uint8).tobytes()
        bits, codes = self.writer.write_sector(user, lba, self.key, [0] * 16)
        self.captures.append((bits, codes))
        return {"capture": len(self.captures) - 1, "lba": lba, "user": user.hex()}

    def push(self, opcode, lba, capture=False, zone=0):
        cmd_id = self.new_id()
        flag = CAPTURE_FLAG if capture else 0
        self.beats.append((opcode | flag | zone << 8 | cmd_id << 16 | lba << 32, 1))
        self.op("push", 0, 1)
        return cmd_id

    def expect(self, what, cmd_id, opcode, lba, status=None, user=None, fails=False, model_target=None):
        """One logged completion. status None with fails set means any status but OK."""
        self.expected.append({"what": what, "id": cmd_id, "opcode": opcode, "lba": lba, "status": status,
                              "user": user, "fails": fails, "model_target": model_target})
        self.op("read_log", 0, CPL_TIMEOUT)

    def read(self, sector, what, snr_db=SNR_DB, capture=False, **expected):
        """A live read of a sector; its ADC words land in rcap_N.hex for the check."""
        self.plant_load(sector["capture"], snr_db, int(self.rng.integers(1, 1 << 31)))
        cmd_id = self.push(OP_READ, sector["lba"], capture)
        self.cmd_idle()
        self.wait_ch(100)
        self.read_sector()
        self.reads.append({"what": what, "lba": sector["lba"], "user": sector["user"], "snr_db": snr_db,
                           "target": list(self.target)})
        self.expect(what, cmd_id, OP_READ, sector["lba"], **expected)

    def redecode(self, lba, what, **expected):
        cmd_id = self.push(OP_REDECODE, lba)
        self.cmd_idle()
        self.wait_ch(100)
        self.pulse()
        self.expect(what, cmd_id, OP_REDECODE, lba, **expected)

    def adapt_status(self, flags, length=None):
        mask = STATUS_FLAGS
        value = flags
        if length is not None:
            mask |= LENGTH_MASK
            value |= length << LENGTH_LSB
        self.apb_expect(ADAPT_STATUS, value, mask)

    def write(self, case_dir):
        super().write(case_dir)
        for stale in os.listdir(case_dir):
            if stale == "adapt_log.txt":
                os.remove(os.path.join(case_dir, stale))
        with open(os.path.join(case_dir, "adapt.json"), "w") as out:
            json.dump({"name": self.name, "key": self.key, "fir_tap": list(self.taps), "fir_taps": self.fir_taps,
                       "expected": self.expected, "reads": self.reads}, out, indent=1)


# A live read stores one word per edge of the read gate, up to FULL_RATE_CYCLES
CAPTURE_WORDS = min(read_case.READ_GATE, model.FULL_RATE_CYCLES)


def case_adapt_target_redecode(case):
    """A read under a reversed target fails; software corrects the target and a REDECODE recovers it."""
    sector = case.new_sector()
    case.target = REVERSED_TARGET
    case.set_target(0, case.target)
    case.read(sector, "read under the reversed target", capture=True, fails=True,
              model_target=list(signal.DEFAULT_TARGET))
    case.adapt_status(STATUS_HELD, CAPTURE_WORDS)

    case.target = signal.DEFAULT_TARGET
    case.set_target(0, case.target)
    case.redecode(sector["lba"], "redecode under the corrected target", status=read_model.OK,
                  user=sector["user"])
    case.adapt_status(STATUS_HELD, CAPTURE_WORDS)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)


def case_adapt_capture_held(case):
    """A second capture replaces a held one; a READ without the flag leaves it alone."""
    first = case.new_sector()
    second = case.new_sector()
    third = case.new_sector()
    case.read(first, "first captured read", capture=True, status=read_model.OK, user=first["user"])
    case.adapt_status(STATUS_HELD, CAPTURE_WORDS)

    # Capture requested while the first one is held
    case.read(second, "second captured read", capture=True, status=read_model.OK, user=second["user"])
    case.adapt_status(STATUS_HELD, CAPTURE_WORDS)
    case.read(third, "read without the capture flag", status=read_model.OK, user=third["user"])
    case.adapt_status(STATUS_HELD, CAPTURE_WORDS)

    # The replay holds the second sector: its own LBA decodes, the first LBA's
    # seed and tag fail as the sector format predicts
    case.redecode(second["lba"], "redecode of the second capture", status=read_model.OK, user=second["user"])
    status = read_case.wrong_seed_status(bytes.fromhex(second["user"]), second["lba"], first["lba"], case.key)
    print(f"second capture replayed at the first LBA: expect status {status}")
    case.redecode(first["lba"], "redecode at the first LBA", status=status)
    case.adapt_status(STATUS_HELD, CAPTURE_WORDS)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)


def case_adapt_redecode_empty(case):
    """A REDECODE with nothing captured replays zeros and ends SYNC_LOST."""
    sector = case.new_sector()
    case.adapt_status(0, 0)
    case.redecode(sector["lba"], "redecode with nothing captured", status=read_model.SYNC_LOST)
    case.adapt_status(STATUS_REPLAY_EMPTY, 0)

    # A capture then replays as usual and clears REPLAY_EMPTY
    case.read(sector, "captured read", capture=True, status=read_model.OK, user=sector["user"])
    case.redecode(sector["lba"], "redecode of the capture", status=read_model.OK, user=sector["user"])
    case.adapt_status(STATUS_HELD, CAPTURE_WORDS)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)


def case_adapt_reset_replay(case):
    """A channel reset in the middle of a replay drops the REDECODE and the capture."""
    sector = case.new_sector()
    case.read(sector, "captured read", capture=True, status=read_model.OK, user=sector["user"])

    case.push(OP_REDECODE, sector["lba"])
    case.cmd_idle()
    case.wait_ch(100)
    case.pulse()
    cut_after = int(case.rng.integers(500, CAPTURE_WORDS - 500))
    print(f"channel reset {cut_after} cycles after the sector pulse of the replay")
    case.wait_ch(cut_after)
    case.apb_expect(ADAPT_STATUS, STATUS_HELD | STATUS_REPLAYING, STATUS_HELD | STATUS_REPLAYING)
    case.op("reset_channel", 0, int(case.rng.integers(4, 40)))

    # Nothing completes for the dropped command, and the unit is back at reset
    case.apb_poll(write_case.HOST_STATUS, 0, 1)
    case.apb_expect(ADAPT_STATUS, 0)
    case.cpl_none(3 * model.FULL_RATE_CYCLES)

    # The profiles and the key are reset too, so both are programmed again
    read_case.program_read(case, case.key)
    case.target = signal.DEFAULT_TARGET
    case.redecode(sector["lba"], "redecode after the reset", status=read_model.SYNC_LOST)
    case.adapt_status(STATUS_REPLAY_EMPTY, 0)
    case.read(sector, "read after the reset", capture=True, status=read_model.OK, user=sector["user"])
    case.redecode(sector["lba"], "redecode of the new capture", status=read_model.OK, user=sector["user"])
    case.adapt_status(STATUS_HELD, CAPTURE_WORDS)
    case.apb_expect(write_case.ERR_STATUS, 0, write_case.ERR_ALL)


CASES = {
    "adapt_target_redecode": case_adapt_target_redecode,
    "adapt_capture_held": case_adapt_capture_held,
    "adapt_redecode_empty": case_adapt_redecode_empty,
    "adapt_reset_replay": case_adapt_reset_replay,
}


def generate(name, case_dir, fir_taps):
    case = AdaptCase(name, zlib.crc32(name.encode()), fir_taps)
    case.setup()
    CASES[name](case)
    case.cpl_none()
    case.end()
    case.write(case_dir)
    print(f"{name}: {len(case.expected)} completions, {len(case.ops)} operations in {case_dir}")


def check_completions(case_dir, spec):
    """Every logged completion against its expectation; no OK without the written data."""
    problems = []
    path = case_dir / "read_log.txt"
    completions = model_compare.read_log(path) if path.exists() else []
    if len(completions) != len(spec["expected"]):
        problems.append(f"{len(completions)} completions logged, {len(spec['expected'])} expected")
    for index, (want, seen) in enumerate(zip(spec["expected"], completions)):
        beat = seen["status_beat"]
        status = (beat >> STATUS_LSB) & 0xF
        name = read_model.STATUS_NAMES.get(status, str(status))
        print(f"{index}: {want['what']}: status {name}, mark {(beat >> MARK_LSB) & 3}, {seen['beats']} beats")
        where = f"completion {index} ({want['what']})"
        if beat & 0xFFFF != want["id"] or (beat >> 16) & 0xF != want["opcode"] or (beat >> 64) & LBA_MASK != want["lba"]:
            problems.append(f"{where}: status beat {beat:032x} is not command {want['id']:04x}")
            continue
        if status == read_model.OK:
            data_ok = seen["beats"] == 1 + model.USER_BEATS and want["user"] is not None and \
                model.beats_to_bytes(seen["data"]) == bytes.fromhex(want["user"])
            if not data_ok:
                problems.append(f"{where}: status OK without the written data")
        elif seen["beats"] != 1:
            problems.append(f"{where}: status {name} with {seen['beats']} beats")
        if want["status"] is not None and status != want["status"]:
            problems.append(f"{where}: status {name}, expected "
                            f"{read_model.STATUS_NAMES.get(want['status'], want['status'])}")
        if want["fails"] and status == read_model.OK:
            problems.append(f"{where}: the read was expected to fail")
    return problems


def check_models(case_dir, spec):
    """Reads that must fail are run through the read model with their own and the corrected target."""
    problems = []
    reads = iter(enumerate(spec["reads"]))
    for want in spec["expected"]:
        if want["opcode"] != OP_READ:
            continue
        index, read = next(reads)
        if want["model_target"] is None:
            continue
        path = case_dir / f"rcap_{index}.hex"
        if not path.exists():
            problems.append(f"read {index}: no sample file {path.name}")
            continue
        words = plant.read_samples(path)
        for target, must_decode in ((read["target"], False), (want["model_target"], True)):
            profile = read_model.ReadProfile(signal=signal.Profile(fir_tap=tuple(spec["fir_tap"]), target=tuple(target)),
                                             fir_taps=spec["fir_taps"])
            result = read_model.read_sector(words, profile, read["lba"], spec["key"])
            print(f"read {index}: the model with target {tuple(target)} gives {result.name}")
            decoded = result.status == read_model.OK and result.data == bytes.fromhex(read["user"])
            if decoded != must_decode:
                problems.append(f"read {index}: the model {'fails' if must_decode else 'decodes'} the captured "
                                f"words with target {tuple(target)}")
    return problems


def check(case_dir):
    case_dir = Path(case_dir)
    spec = json.loads((case_dir / "adapt.json").read_text())
    problems = check_completions(case_dir, spec) + check_models(case_dir, spec)
    for problem in problems:
        print(f"FAIL: {problem}")
    print(f"{spec['name']}: {len(spec['expected'])} completions checked, {len(problems)} problems")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="step", required=True)
    make = sub.add_parser("generate")
    make.add_argument("name", choices=sorted(CASES))
    make.add_argument("case_dir")
    make.add_argument("--taps", type=int, default=signal.FIR_TAPS, help="FIR_TAPS of the build")
    test = sub.add_parser("check")
    test.add_argument("case_dir")
    args = parser.parse_args()
    if args.step == "generate":
        generate(args.name, args.case_dir, args.taps)
        return 0
    return 1 if check(args.case_dir) else 0


if __name__ == "__main__":
    sys.exit(main())
