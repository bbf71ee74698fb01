#!/usr/bin/env python3
"""Reads through the plant, compared with the floating-point read model on the same ADC words."""

import argparse
import concurrent.futures
import json
import os
import shlex
import subprocess
import sys
import time
import zlib
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "scripts"))

import kr_model as model  # noqa: E402
import kr_plant_model as plant  # noqa: E402
import kr_read_model as read_model  # noqa: E402
import kr_signal_model as signal  # noqa: E402
import read_case  # noqa: E402
import write_case  # noqa: E402

# The phase record is an operation of the system tests' interpreter
write_case.OPS.update({"read_log": 0x23, "phase_log": 0x43})

# Status beat fields
STATUS_LSB = 20
GLOBAL_LSB = 24
LOCAL_LSB = 26
MARK_LSB = 30

# Use case 1: the block may fail at most this many sectors more than the model
EXTRA_FAILS_MAX = 2

# A sector that needs all three global iterations ends about 20,000 cycles
# after its gate, so each read gets that much time before its completion
READ_CPL_TIMEOUT = 40000
SECTOR_CYCLES_MAX = 30000

# A read has lost lock when a 1,024-bit window of its tracking span has an RMS
# sampling error above this share of T, or when the sampling slips by a bit
LOCK_WINDOW_RMS_MAX = 0.10

# Failure classes of the run's summary
CLASSES = ("lock lost", "DECODE_FAIL", "DEADLINE", "other")
DEADLINE = 5

# The written sector is found in the inline decisions by the best match over
# this many data bits, at stream offsets up to ALIGN_SEARCH
ALIGN_BITS = 4096
ALIGN_SEARCH = 160

# Use case 1 run: the read that sets the zone frequency, not counted
WARM_UP_SNR = 30.0

# CI comparison: sectors at an SNR where both decode (given to the generate
# step), then one where the model fails
COMPARE_SNR_GOOD = 22.0
COMPARE_SNR_BAD = 12.0
COMPARE_GOOD_SECTORS = 3


class CompareCase(read_case.ReadCase):
    def __init__(self, name, seed, fir_taps):
        super().__init__(name, seed)
        self.fir_taps = fir_taps
        self.sectors = []
        self.captures = []
        self.tables = model.load_tables()
        self.writer = model.WriteModel(self.tables)

    def setup(self):
        self.apb_poll(write_case.HOST_STATUS, 0, 1)
        self.set_key(self.random_key())
        self.taps = read_case.wiener_taps(self.fir_taps)
        self.set_profile(0, self.taps)

    def read_one(self, snr_db, wrong_lba=False, phase_log=False, rule=None):
        """One sector written by the codec model, played at snr_db and read with its completion logged.

        With wrong_lba the read asks for another LBA than the one written. With
        phase_log the testbench records the true sampling phase of the read,
        which only the system tests' interpreter can do. A rule other than
        wrong_lba is kept with the read for the check step.
        """
        lba = int(self.rng.integers(0, 1 << 48))
        user = self.rng.integers(0, 256, model.USER_BYTES, dtype=np.uint8).tobytes()
        bits, codes = self.writer.write_sector(user, lba, self.key, [0] * 16)
        capture = len(self.captures)
        self.captures.append((bits, codes))
        self.plant_load(capture, snr_db, int(self.rng.integers(1, 1 << 31)))
        read_lba = (lba + 1 + int(self.rng.integers(0, 1 << 20))) % (1 << 48) if wrong_lba else lba
        command = self.push_read(0, read_lba)
        self.cmd_idle()
        self.wait_ch(100)
        self.read_sector()
        if phase_log:
            self.op("phase_log")
        self.op("read_log", 0, READ_CPL_TIMEOUT)
        sector = {"id": command["id"], "lba": read_lba, "snr_db": snr_db, "user": user.hex()}
        if phase_log:
            sector["phase_log"] = True
        if wrong_lba:
            sector.update(written_lba=lba, rule="wrong_lba")
        elif rule:
            sector["rule"] = rule
        self.sectors.append(sector)

    def write(self, case_dir):
        super().write(case_dir)
        for stale in os.listdir(case_dir):
            if stale.startswith("rcap_") or stale == "read_log.txt":
                os.remove(os.path.join(case_dir, stale))
        # The plant skips WRITE_LATENCY lines, as it does for a capture of the block's own write
        for index, (bits, codes) in enumerate(self.captures):
            padded_bits = np.concatenate([np.zeros(model.WRITE_LATENCY * model.LANES, np.uint8), bits,
                                          np.zeros(write_case.CAPTURE_TAIL * model.LANES, np.uint8)])
            padded_codes = np.concatenate([np.zeros(model.WRITE_LATENCY * model.LANES, np.uint8), codes,
                                           np.zeros(write_case.CAPTURE_TAIL * model.LANES, np.uint8)])
            plant.write_capture(os.path.join(case_dir, f"wcap_{index}.hex"), padded_bits, padded_codes)
        with open(os.path.join(case_dir, "compare.json"), "w") as out:
            json.dump({"key": self.key, "fir_tap": list(self.taps), "fir_taps": self.fir_taps,
                       "sectors": self.sectors}, out, indent=1)


def generate(name, case_dir, fir_taps, snr_db, sectors):
    case = CompareCase(name, zlib.crc32(name.encode()) ^ int(round(snr_db * 10)), fir_taps)
    case.setup()
    if name == "read_model_compare":
        for _ in range(COMPARE_GOOD_SECTORS):
            case.read_one(snr_db)
        case.read_one(COMPARE_SNR_BAD)
    elif name == "sys_uc1":
        # A drive knows the zone frequency from earlier reads of the track, so
        # one read at a high SNR sets it before the reads that are counted
        case.read_one(WARM_UP_SNR, phase_log=True, rule="warm_up")
        for _ in range(sectors):
            case.read_one(snr_db, phase_log=True)
        case.read_one(snr_db, wrong_lba=True, phase_log=True)
    else:
        for _ in range(sectors):
            case.read_one(snr_db)
    case.cpl_none()
    case.end()
    case.write(case_dir)
    print(f"{name}: {len(case.sectors)} reads, {len(case.ops)} operations in {case_dir}")


def read_log(path):
    """Completions of read_log.txt: status beat, beat count and data beats."""
    completions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            try:
                if words[0] == "cpl":
                    completions.append({"status_beat": int(words[1], 16), "beats": int(words[2]), "data": []})
                elif completions and len(words) == 1:
                    completions[-1]["data"].append(int(words[0], 16))
                else:
                    raise ValueError
            except (ValueError, IndexError):
                raise ValueError(f"{path}, line {number}: cannot parse {line.strip()!r}") from None
    for completion in completions:
        if len(completion["data"]) != completion["beats"] - 1:
            raise ValueError(f"{path}: a completion of {completion['beats']} beats has "
                             f"{len(completion['data'])} data beats")
    return completions


def alignment(hard, bits):
    """Where the written sector sits in the inline decisions.

    Returns the stream bit of sector bit 0, the share of media data bits that
    the inline detector got wrong there, and its errors in SM1 and SM2. This is
    independent of the framer, so it also describes reads that ended SYNC_LOST.
    """
    hard = np.asarray(hard)
    span = np.arange(model.BLOCK1_START, model.BLOCK1_START + ALIGN_BITS)
    errors = [np.count_nonzero(hard[span + offset] != bits[span]) for offset in range(ALIGN_SEARCH)]
    offset = int(np.argmin(errors))
    media = np.concatenate([np.arange(model.BLOCK0_START, model.MARK2_START),
                            np.arange(model.BLOCK1_START, model.POSTAMBLE_START)])
    media = media[media + offset < len(hard)]
    error_rate = float(np.mean(hard[media + offset] != bits[media]))
    marks = [int(np.count_nonzero(hard[start + offset:start + offset + model.MARK_BITS]
                                  != bits[start:start + model.MARK_BITS]))
             for start in (model.MARK1_START, model.MARK2_START)]
    return offset, error_rate, marks


def is_fail(status):
    return status != read_model.OK


def read_phase_log(path):
    """Sampling-phase record of each playback, from the system tests' phase_log.txt."""
    phases = {}
    if not path.exists():
        return phases
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or words[0] != "phase":
            continue
        try:
            playback, samples = int(words[1]), int(words[2])
            phases[playback] = {"samples": samples, "acq_rms": float(words[3]), "track_rms": float(words[4]),
                                "worst_window_rms": float(words[5]), "worst_window_bit": int(words[6]),
                                "slip_bits": int(words[7])}
        except (ValueError, IndexError):
            raise ValueError(f"{path}: cannot parse {line.strip()!r}") from None
    return phases


def lock_lost(phase):
    return phase is not None and (phase["worst_window_rms"] > LOCK_WINDOW_RMS_MAX or phase["slip_bits"] != 0)


def failure_class(status, phase):
    """Class of a failed read for the summary: lock lost first, then by status."""
    if lock_lost(phase):
        return "lock lost"
    if status == read_model.DECODE_FAIL:
        return "DECODE_FAIL"
    if status == DEADLINE:
        return "DEADLINE"
    return "other"


def status_name(status):
    return read_model.STATUS_NAMES.get(status, str(status))


def model_read(work):
    """The read model on one sample file; a separate process per read."""
    path, fir_tap, fir_taps, lba, key = work
    profile = read_model.ReadProfile(signal=signal.Profile(fir_tap=tuple(fir_tap)), fir_taps=fir_taps)
    result = read_model.ReadModel().read(plant.read_samples(path), profile, lba, key)
    return result


def new_point():
    return {"reads": 0, "model": 0, "block": 0, "both": 0,
            "block_classes": dict.fromkeys(CLASSES, 0), "model_classes": dict.fromkeys(CLASSES, 0),
            "block_other": {}, "model_other": {}, "block_delivered": 0, "model_delivered": 0,
            "wrong_data": 0, "wrong_lba": [], "lock_lost": []}


def compare(case_dir, sector_limit=EXTRA_FAILS_MAX, jobs=1):
    """Every read against the model on its own ADC words.

    Prints one line per read and a summary per SNR point, writes the counts to
    compare.txt and the rows to compare_rows.json, and returns the rows and the
    violations of the rules that hold for every read: data only when correct,
    completions in command order, and per SNR point at most sector_limit more
    block failures than model failures.
    """
    case_dir = Path(case_dir)
    spec = json.loads((case_dir / "compare.json").read_text())
    log_path = case_dir / "read_log.txt"
    completions = read_log(log_path) if log_path.exists() else []
    phases = read_phase_log(case_dir / "phase_log.txt")
    problems = []
    if len(completions) != len(spec["sectors"]):
        problems.append(f"{len(completions)} completions logged for {len(spec['sectors'])} reads")

    # The model reads run first, in parallel
    paths = [case_dir / f"rcap_{index}.hex" for index in range(min(len(completions), len(spec["sectors"])))]
    work = [(str(path), spec["fir_tap"], spec["fir_taps"], sector["lba"], spec["key"])
            for path, sector in zip(paths, spec["sectors"]) if path.exists()]
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, jobs)) as pool:
        results = dict(zip([index for index, path in enumerate(paths) if path.exists()],
                           pool.map(model_read, work)))

    counts, rows = {}, []
    tables = model.load_tables()
    writer = model.WriteModel(tables)
    print(f"{'read':>4} {'SNR':>5} {'raw BER':>8} {'marks':>5} {'track %T':>8} {'model':<12} {'rounds':<9} "
          f"{'block':<12} {'rounds':<7} note")
    for index, (sector, completion) in enumerate(zip(spec["sectors"], completions)):
        path = case_dir / f"rcap_{index}.hex"
        if not path.exists():
            problems.append(f"read {index}: no sample file {path.name}")
            continue
        result = results[index]
        beat = completion["status_beat"]
        status = (beat >> STATUS_LSB) & 0xF
        block_global, block_local = (beat >> GLOBAL_LSB) & 3, (beat >> LOCAL_LSB) & 0xF
        phase = phases.get(index)
        rule = sector.get("rule", "")
        notes = []
        if (beat & 0xFFFF) != sector["id"] or ((beat >> 64) & ((1 << 48) - 1)) != sector["lba"]:
            problems.append(f"read {index}: completion of another command, beat {beat:032x}")
        if status not in read_model.STATUS_NAMES:
            problems.append(f"read {index}: status code {status} is not a read status")
        user = bytes.fromhex(sector["user"])
        written_lba = sector.get("written_lba", sector["lba"])
        _, error_rate, mark_errors = alignment(result.inline_hard, writer.sector(user, written_lba, spec["key"]))

        # Data leave only with a zero syndrome, a good CRC and the right tag
        wrong_data = False
        if status == read_model.OK:
            seen = model.beats_to_bytes(completion["data"])
            if completion["beats"] != 1 + model.USER_BEATS or seen != user:
                problems.append(f"read {index}: status OK with wrong data")
                notes.append("WRONG DATA")
                wrong_data = True
        elif completion["beats"] != 1:
            problems.append(f"read {index}: status {status} with {completion['beats']} beats")
            wrong_data = True
        if result.status == read_model.OK and result.data != user:
            problems.append(f"read {index}: the model delivered wrong data")
            notes.append("MODEL WRONG DATA")
            wrong_data = True

        # A converged word that fails its CRC or tag: written word at another LBA, or a miscorrection
        distance = None
        if result.codeword is not None:
            written = np.asarray(writer.codeword(user, written_lba, spec["key"])).reshape(-1)
            distance = int(np.count_nonzero(result.codeword != written))
            if result.status != read_model.OK and distance:
                notes.append(f"model miscorrection, {distance} bits off the written word")
        if rule == "wrong_lba":
            notes.append("wrong LBA" + (", model word as written" if distance == 0 else ""))
        if rule == "warm_up":
            notes.append("sets the zone frequency, not counted")
        if status != result.status:
            if is_fail(status) and not is_fail(result.status):
                notes.append("block fails, model decodes")
            elif not is_fail(status) and is_fail(result.status):
                notes.append("block decodes, model fails")
            else:
                notes.append("different failure")
        if status == DEADLINE and not is_fail(result.status):
            problems.append(f"read {index}: DEADLINE on a sector that the model decodes")
        block_class = failure_class(status, phase) if is_fail(status) else ""
        model_class = failure_class(result.status, phase) if is_fail(result.status) else ""
        if block_class and rule not in ("wrong_lba", "warm_up"):
            notes.append(f"({block_class})")
        rows.append({"index": index, "snr_db": sector["snr_db"], "rule": rule, "status": status,
                     "mark": (beat >> MARK_LSB) & 3, "erased": (beat >> 32) & 0xFFFF, "global_iters": block_global,
                     "local_iters": block_local, "model_status": result.status, "model_mark": result.mark,
                     "model_global_iters": result.global_iters, "model_rounds": result.rounds,
                     "model_erased": result.erasures, "model_distance": distance, "raw_error_rate": error_rate,
                     "mark_errors": mark_errors, "phase": phase, "block_class": block_class,
                     "model_class": model_class})
        model_rounds = f"{result.global_iters}/{result.local_iters}"
        track = f"{100 * phase['track_rms']:.2f}" if phase else "-"
        print(f"{index:>4} {sector['snr_db']:>5.1f} {error_rate:>8.4f} {mark_errors[0]:>2}/{mark_errors[1]:<2} "
              f"{track:>8} {result.name:<12} {model_rounds:<9} {status_name(status):<12} "
              f"{block_global}/{block_local:<5} {', '.join(notes)}")

        # Reads at a wrong LBA and the warm-up read are checked by their rules and stay out of the counts
        if rule == "warm_up":
            continue
        point = counts.setdefault(str(float(sector["snr_db"])), new_point())
        point["wrong_data"] += wrong_data
        if lock_lost(phase):
            point["lock_lost"].append({"read": index, "block": status_name(status),
                                       "model": result.name, "window_rms": phase["worst_window_rms"],
                                       "window_bit": phase["worst_window_bit"], "slip_bits": phase["slip_bits"]})
        if rule == "wrong_lba":
            point["wrong_lba"].append({"read": index, "block": status_name(status), "model": result.name,
                                       "model_distance": distance})
            continue
        point["reads"] += 1
        point["model"] += is_fail(result.status)
        point["block"] += is_fail(status)
        point["both"] += is_fail(result.status) and is_fail(status)
        point["block_delivered"] += status == read_model.OK and not wrong_data
        point["model_delivered"] += result.status == read_model.OK and not wrong_data
        for side, name, value in (("block", block_class, status), ("model", model_class, result.status)):
            if name:
                point[f"{side}_classes"][name] += 1
            if name == "other":
                other = point[f"{side}_other"]
                other[status_name(value)] = other.get(status_name(value), 0) + 1

    print(f"\n{'SNR dB':>6} {'reads':>5} {'model fails':>11} {'block fails':>11} {'both':>5}  "
          f"block: {', '.join(CLASSES)}; model: the same")
    for snr_db, point in sorted(counts.items(), key=lambda item: float(item[0])):
        block_split = " ".join(str(point["block_classes"][name]) for name in CLASSES)
        model_split = " ".join(str(point["model_classes"][name]) for name in CLASSES)
        print(f"{float(snr_db):>6.1f} {point['reads']:>5} {point['model']:>11} {point['block']:>11} "
              f"{point['both']:>5}  block {block_split}; model {model_split}")
        if point["block"] > point["model"] + sector_limit:
            problems.append(f"{snr_db} dB: the block fails {point['block']} reads, the model "
                            f"{point['model']}, more than {sector_limit} apart")
    (case_dir / "compare.txt").write_text(json.dumps(counts, indent=1) + "\n")
    (case_dir / "compare_rows.json").write_text(json.dumps(rows, indent=1) + "\n")
    return rows, problems


def check_rules(rows, spec):
    """Rules that a case sets on single reads in compare.json."""
    problems = []
    if len(rows) != len(spec["sectors"]):
        problems.append(f"{len(rows)} of {len(spec['sectors'])} reads compared")
    sectors = spec["sectors"]
    for row in rows:
        index, status = row["index"], row["status"]
        sector = sectors[index]
        if sector.get("rule") == "warm_up" and (status != read_model.OK or row["model_status"] != read_model.OK
                                                or lock_lost(row["phase"])):
            problems.append(f"read {index} sets the zone frequency at {sector['snr_db']} dB and must decode "
                            f"in lock: block {status_name(status)}, model {status_name(row['model_status'])}, "
                            f"lock {'lost' if lock_lost(row['phase']) else 'held'}")
            continue
        if sector.get("rule") == "wrong_lba":
            if status == read_model.OK or row["model_status"] == read_model.OK:
                problems.append(f"read {index} at a wrong LBA: block status {status_name(status)}, model status "
                                f"{status_name(row['model_status'])}, both must reject it")
            continue
        if sector.get("phase_log") and row["phase"] is None:
            problems.append(f"read {index}: no phase record")
        # A loss of lock must never be why a sector fails at the operating points
        if lock_lost(row["phase"]) and (is_fail(status) or is_fail(row["model_status"])):
            problems.append(f"read {index}: fails with the timing lock lost (worst 1,024-bit window "
                            f"{100 * row['phase']['worst_window_rms']:.1f}% T from bit "
                            f"{row['phase']['worst_window_bit']}, {row['phase']['slip_bits']} bits slipped)")
    return problems


def check(case_dir, jobs=1):
    """Per-sector table, failure counts and the verdict; returns the violations.

    A check step that cannot read its inputs or crashes reports that as a
    violation, so a broken run never passes.
    """
    for name in ("compare.txt", "compare_rows.json"):
        if (Path(case_dir) / name).exists():
            (Path(case_dir) / name).unlink()
    try:
        spec = json.loads((Path(case_dir) / "compare.json").read_text())
        rows, problems = compare(case_dir, jobs=jobs)
        problems += check_rules(rows, spec)
    except Exception as error:  # noqa: BLE001 - any failure of the check step fails the read
        problems = [f"check step failed: {type(error).__name__}: {error}"]
    for problem in problems:
        print(f"FAIL: {problem}")
    return problems


def check_compare(case_dir):
    """The CI case also needs the model to decode its first reads and to fail its last one."""
    problems = check(case_dir)
    counts_path = Path(case_dir) / "compare.txt"
    if not counts_path.exists():
        print(f"FAIL: no counts written, {len(problems)} problems")
        return problems or ["no counts written"]
    counts = json.loads(counts_path.read_text())
    if not counts:
        print("FAIL: no read compared")
        return problems + ["no read compared"]
    snr_good = max(float(snr_db) for snr_db in counts)
    good = counts.get(str(snr_good), {"reads": 0, "model": 0})
    bad = counts.get(str(COMPARE_SNR_BAD), {"reads": 0, "model": 0})
    extra = []
    if good["reads"] != COMPARE_GOOD_SECTORS or good["model"] != 0:
        extra.append(f"the model decoded {good['reads'] - good['model']} of {COMPARE_GOOD_SECTORS} "
                     f"reads at {snr_good} dB, all must decode")
    if bad["reads"] != 1 or bad["model"] != 1:
        extra.append(f"the model did not fail the read at {COMPARE_SNR_BAD} dB")
    for problem in extra:
        print(f"FAIL: {problem}")
    problems += extra
    print(f"{sum(point['reads'] for point in counts.values())} reads compared, {len(problems)} problems")
    return problems


def simulate(case_dir, build_dir, seed, sectors, params, test="sys_uc1", extra=()):
    """One simulation of a generated case through the simulator templates of the make include."""
    import run_tests

    files = build_dir / "files.f"
    files.write_text("".join(f"-f {ROOT / name}\n" for name in run_tests.TOP_FILES))
    param_words = []
    for param in params:
        name, value = param.split("=")
        param_words += run_tests.expand(os.environ["SIM_PARAM"], {"name": name, "value": value}, {})
    fields = {"files": str(files), "top": run_tests.TOP_MODULE, "cache": str(build_dir / "cache"),
              "seed": str(seed), "dir": str(case_dir)}
    args = [f"+test={test}", f"+case_dir={case_dir}",
            f"+max_cycles={100000 + SECTOR_CYCLES_MAX * (sectors + 1)}"] + list(extra)
    command = run_tests.expand(os.environ["SIM_RUN"], fields, {"params": param_words, "args": args})
    log = case_dir / "sim.log"
    with open(log, "w") as out:
        out.write(f"$ {shlex.join(command)}\n")
        out.flush()
        code = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL).returncode
    text = log.read_text()
    if code != 0 or "TEST PASSED" not in text:
        print(f"simulation of {case_dir} failed (exit {code}), see {log}")
        return False
    return True


def point_summary(snr_db, counts, problems, sectors):
    """Verdict lines of one SNR point of the sweep."""
    point = counts.get(str(float(snr_db)))
    if point is None:
        return {"snr_db": snr_db, "verdict": "FAIL", "line": f"{snr_db:>6g}  no read compared"}
    excess = point["block"] - point["model"]
    rejected = [entry for entry in point["wrong_lba"]
                if entry["block"] != "OK" and entry["model"] != "OK"]
    wrong_lba = f"{len(rejected)} of {len(point['wrong_lba'])} rejected" if point["wrong_lba"] else "not run"
    failed = bool(problems) or point["reads"] != sectors or not point["wrong_lba"]
    return {"snr_db": snr_db, "point": point, "excess": excess, "wrong_lba": wrong_lba,
            "verdict": "FAIL" if failed else "pass"}


def classes_text(point, side):
    split = "/".join(str(point[f"{side}_classes"][name]) for name in CLASSES)
    other = ", ".join(f"{name} {count}" for name, count in sorted(point[f"{side}_other"].items()))
    return split + (f" (other: {other})" if other else "")


def sweep(args):
    """N reads at each SNR point, one simulation per point, then the comparison."""
    build_dir = Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    points = []
    for number, snr_db in enumerate(args.snr):
        case_dir = build_dir / f"snr_{snr_db:g}"
        case_dir.mkdir(parents=True, exist_ok=True)
        for stale in ("read_log.txt", "phase_log.txt", "compare.txt", "compare_rows.json"):
            if (case_dir / stale).exists():
                (case_dir / stale).unlink()
        generate("sys_uc1", case_dir, args.taps, snr_db, args.sectors)
        start = time.monotonic()
        if not simulate(case_dir, build_dir, args.seed + number, args.sectors, args.params):
            points.append({"snr_db": snr_db, "verdict": "FAIL", "problems": ["simulation failed"]})
            continue
        simulated = time.monotonic() - start
        problems = check(case_dir, jobs=args.jobs)
        modelled = time.monotonic() - start - simulated
        counts_path = case_dir / "compare.txt"
        counts = json.loads(counts_path.read_text()) if counts_path.exists() else {}
        summary = point_summary(snr_db, counts, problems, args.sectors)
        summary.update(problems=problems, simulated=simulated / max(1, args.sectors),
                       modelled=modelled / max(1, args.sectors))
        points.append(summary)

    print(f"\nUse case 1: block against the floating-point read model on the same ADC words, "
          f"{args.sectors} reads per point, block at most {EXTRA_FAILS_MAX} failures above the model")
    print(f"{'SNR dB':>6} {'reads':>5} {'model fails':>11} {'block fails':>11} {'excess':>6} "
          f"{'wrong LBA':<16} {'data delivered, block/model':<28} {'wrong data':>10} {'sim s/read':>10} "
          f"{'model s/read':>12}  verdict")
    for entry in points:
        if "point" not in entry:
            print(f"{entry['snr_db']:>6g}  {'; '.join(entry['problems']) or 'no read compared'}  FAIL")
            continue
        point = entry["point"]
        delivered = f"{point['block_delivered']}/{point['model_delivered']}" + (
            ", all as written" if point["wrong_data"] == 0 else ", WRONG DATA")
        print(f"{entry['snr_db']:>6g} {point['reads']:>5} {point['model']:>11} {point['block']:>11} "
              f"{entry['excess']:>6} {entry['wrong_lba']:<16} {delivered:<28} {point['wrong_data']:>10} "
              f"{entry['simulated']:>10.1f} {entry['modelled']:>12.1f}  {entry['verdict']}")
    print(f"\nFailures by class ({', '.join(CLASSES)}), model and block")
    for entry in points:
        if "point" in entry:
            print(f"{entry['snr_db']:>6g}  model {classes_text(entry['point'], 'model')};  "
                  f"block {classes_text(entry['point'], 'block')}")
    print("\nTiming lock lost (a 1,024-bit window above "
          f"{100 * LOCK_WINDOW_RMS_MAX:.0f}% T or a slip), with the outcome of each read")
    for entry in points:
        if "point" in entry:
            lost = entry["point"]["lock_lost"]
            text = "; ".join(f"read {item['read']} window {100 * item['window_rms']:.1f}% T from bit "
                             f"{item['window_bit']}, block {item['block']}, model {item['model']}"
                             for item in lost)
            print(f"{entry['snr_db']:>6g}  {len(lost)} reads{': ' + text if lost else ''}")
    failed = [entry for entry in points if entry["verdict"] != "pass"]
    for entry in failed:
        for problem in entry.get("problems", []):
            print(f"FAIL {entry['snr_db']:g} dB: {problem}")
    print(f"\nuse case 1: {len(points) - len(failed)} of {len(points)} points pass")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="step", required=True)
    make = sub.add_parser("generate")
    make.add_argument("name", choices=("read_model_compare", "read_model_sweep", "sys_uc1"))
    make.add_argument("case_dir")
    make.add_argument("--taps", type=int, default=signal.FIR_TAPS, help="FIR_TAPS of the build")
    make.add_argument("--snr", type=float, default=COMPARE_SNR_GOOD)
    make.add_argument("--sectors", type=int, default=1)
    test = sub.add_parser("check")
    test.add_argument("case_dir")
    run = sub.add_parser("sweep")
    run.add_argument("--snr", type=float, nargs="+", required=True, help="SNR points in dB, three for the use case")
    run.add_argument("--sectors", type=int, default=200)
    run.add_argument("--build", required=True)
    run.add_argument("--seed", type=int, default=1)
    run.add_argument("--taps", type=int, default=signal.FIR_TAPS)
    run.add_argument("--params", nargs="*", default=[], help="NAME=VALUE parameters of the build")
    run.add_argument("--jobs", type=int, default=1, help="model reads in parallel")
    args = parser.parse_args()

    if args.step == "generate":
        generate(args.name, args.case_dir, args.taps, args.snr, args.sectors)
        return 0
    if args.step == "check":
        return 1 if check_compare(args.case_dir) else 0
    return sweep(args)


if __name__ == "__main__":
    sys.exit(main())
