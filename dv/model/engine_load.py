#!/usr/bin/env python3
"""Loads of the global bank and the two decoders on a full-rate read stream, from the iteration counts of
the bit-exact chain."""

import argparse
import heapq
import os
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import codec_study  # noqa: E402

# Job times in channel cycles at the default build (24 global cores, two circulants a cycle)
SECTOR_PERIOD = 4736
INLINE_END = 5030
PASS_CYCLES = 2150
LOAD_CYCLES = 98
ITERATION_CYCLES = 390
EXPORT_CYCLES = 98
RESULT_CYCLES = 86
DEADLINE_PULSES = 3
DECODERS = 2
LOAD_LIMIT = 0.85
LOCAL_ITERS = 4


@dataclass
class Sector:
    number: int
    rounds: int
    final_iters: int
    converges: bool
    deadline: int
    done_round: int = 0
    ready: int = 0
    waiting: str = "decoder"
    missed: bool = False
    finished: bool = False


def deadline_of(number):
    """Cycle of the third sector pulse after reception ends, the read gate taken at the sector's pulse."""
    reception_end = number * SECTOR_PERIOD + INLINE_END
    first_after = reception_end // SECTOR_PERIOD + 1
    return (first_after + DEADLINE_PULSES - 1) * SECTOR_PERIOD


def round_parts(sector):
    """Load cycles and the rest of the sector's next round."""
    last = sector.done_round + 1 == sector.rounds
    if not last:
        return LOAD_CYCLES, LOCAL_ITERS * ITERATION_CYCLES + EXPORT_CYCLES
    tail = RESULT_CYCLES if sector.converges else 0
    return LOAD_CYCLES, sector.final_iters * ITERATION_CYCLES + tail


def simulate(counts):
    """Busy cycles of each engine and the sectors that miss their deadline.

    counts holds (global iterations, final-round iterations, converged) per sector. Engines
    take waiting jobs in deadline order, then oldest first, and are never preempted.
    """
    sectors = [Sector(number, rounds, final, converged, deadline_of(number))
               for number, (rounds, final, converged) in enumerate(counts)]
    for sector in sectors:
        sector.ready = sector.number * SECTOR_PERIOD + INLINE_END
        sector.finished = sector.rounds == 0
    engines = ["bank"] + [f"decoder {index}" for index in range(DECODERS)]
    busy = dict.fromkeys(engines, 0)
    running = dict.fromkeys(engines)
    events = [sector.ready for sector in sectors] + [sector.deadline for sector in sectors]
    heapq.heapify(events)

    while events:
        now = heapq.heappop(events)
        while events and events[0] == now:
            heapq.heappop(events)

        # Jobs that end now
        for engine, job in running.items():
            if job is None or job[1] > now:
                continue
            sector = job[0]
            running[engine] = None
            if engine == "bank":
                sector.waiting, sector.ready = "decoder", now
            else:
                sector.done_round += 1
                if sector.done_round == sector.rounds:
                    sector.finished = True
                else:
                    sector.waiting, sector.ready = "bank", now

        # Deadline pulse: a sector still holding its slot is aborted
        for sector in sectors:
            if sector.finished or sector.missed or sector.deadline != now:
                continue
            job = next(((engine, entry) for engine, entry in running.items()
                        if entry is not None and entry[0] is sector), None)
            if job is not None and job[0] != "bank" and sector.done_round + 1 == sector.rounds \
                    and job[1][2] <= now:
                continue
            sector.missed = True
            if job is not None:
                busy[job[0]] -= job[1][1] - now
                running[job[0]] = None

        # Grants
        for engine in engines:
            if running[engine] is not None:
                continue
            kind = "bank" if engine == "bank" else "decoder"
            waiting = [sector for sector in sectors
                       if not sector.finished and not sector.missed and sector.waiting == kind
                       and sector.ready <= now and not any(entry is not None and entry[0] is sector
                                                           for entry in running.values())]
            if not waiting:
                continue
            sector = min(waiting, key=lambda entry: (entry.deadline, entry.number))
            if kind == "bank":
                length, load_end = PASS_CYCLES, now
            else:
                load, rest = round_parts(sector)
                length, load_end = load + rest, now + load
            running[engine] = (sector, now + length, load_end)
            busy[engine] += length
            heapq.heappush(events, now + length)
    missed = [sector.number for sector in sectors if sector.missed]
    return busy, missed


def report(name, counts):
    busy, missed = simulate(counts)
    span = len(counts) * SECTOR_PERIOD
    finals = [final for _, final, _ in counts]
    rounds = [used for used, _, _ in counts]
    print(f"\n{name}: {len(counts)} sectors, {sum(rounds)} rounds, "
          f"{sum(not converged for _, _, converged in counts)} not converged")
    print(f"  sectors by global iterations 1, 2, 3: {', '.join(str(rounds.count(n)) for n in (1, 2, 3))}")
    print(f"  final-round iterations 1, 2, 3, 4:    {', '.join(str(finals.count(n)) for n in (1, 2, 3, 4))}")
    loads = {engine: cycles / span for engine, cycles in busy.items()}
    for engine, load in loads.items():
        print(f"  {engine:<10} load {100 * load:5.1f}%")
    print(f"  sectors missing their deadline: {' '.join(map(str, missed)) or 'none'}")
    return loads, missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--snr", type=float, default=codec_study.POINTS[-1], help="the 1%% point, in dB")
    parser.add_argument("--sectors", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--widths", type=int, nargs="+", default=[5, 6, 7], help="LLR_W of the bit-exact chain")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cache", default="build/codec_study")
    args = parser.parse_args()

    with ProcessPoolExecutor(args.jobs) as pool:
        outcomes = codec_study.sector_outcomes(pool, args.snr, args.sectors, args.seed, args.widths,
                                               ["model"], args.cache)
    print(f"{args.sectors} sectors at {args.snr:.2f} dB, a sector pulse every {SECTOR_PERIOD} cycles")
    over = []
    for width in args.widths:
        column = (width, "model")
        loads, _ = report(f"bit-exact chain, LLR_W {width}",
                          [(outcome[column][1], outcome[column][2], not outcome[column][0])
                           for outcome in outcomes])
        over += [f"{engine} at LLR_W {width}" for engine, load in loads.items() if load > LOAD_LIMIT]
    report("floating-point model",
           [(outcome["float"][1], outcome["float"][2], not outcome["float"][0]) for outcome in outcomes])
    if over:
        print(f"FAIL load above {100 * LOAD_LIMIT:.0f}% on the bit-exact chain: {', '.join(over)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
