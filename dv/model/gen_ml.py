#!/usr/bin/env python3
# =============================================================================
# gen_ml.py : near-ML, certification and regression cases
# =============================================================================

import argparse
import collections
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    __package__ = "model"

from . import block as blk  # noqa: E402
from . import channel, codes, gen_cases, sizing  # noqa: E402
from . import decoder as dec  # noqa: E402

CASE_DIR = gen_cases.CASE_DIR

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
ML_CODE = "golay24"
ML_EBNO_DB = 3.0
ML_BUDGET = 128
ML_FRAMES = 20000
ML_PARTS = 4
ML_SEED = 7000
ML_LIMIT = 1.05

SIZED_BUDGET = sizing.BUDGETS

# GMD seldom certifies at 1 to 5 dB, because the quantizer puts the largest
# magnitude of most frames at or near full scale, so its cases add quiet
# points that reach the certified count.
CERT_POINT_FRAMES = 600
CERT_MIN_CERTIFIED = 100
CERT_MAG_BITS = (3, 4, 5)
CERT_EBNO = {dec.STOP_BGWG: (1, 3, 5), dec.STOP_GMD: (1, 3, 5, 7, 9, 11, 13)}
CERT_SEED = {
    ("golay24", dec.STOP_BGWG): 7100,
    ("golay24", dec.STOP_GMD): 7200,
    ("bch15", dec.STOP_BGWG): 7300,
    ("bch15", dec.STOP_GMD): 7400,
}
CERT_NAMES = {dec.STOP_BGWG: "bgwg", dec.STOP_GMD: "gmd"}
CERT_SHORT = {"golay24": "golay", "bch15": "bch15"}

REGRESS = {
    "regress_bch15": ("bch15", 300, 7500),
    "regress_qr48": ("qr48", 200, 7600),
}

OUTCOME_NAMES = ("certified", "exhausted", "saturated", "error")


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def sent_frames(code, ebno_db, count, seed):
    """Sent codewords as bit arrays and their received soft values."""
    link = channel.Channel(code.n, code.k, ebno_db, seed)
    rng = np.random.default_rng(seed + 1)
    words = code.encode_array(rng.integers(0, 2, size=(count, code.k)))
    return words, link.transmit(words)


def ml_part(part):
    code = codes.get(ML_CODE)
    count = ML_FRAMES // ML_PARTS
    return sent_frames(code, ML_EBNO_DB, count, ML_SEED + part)


def spread_frames(code, ebnos, count, seed):
    """Frames spread evenly over the given Eb/No points, in turn."""
    per_point = -(-count // len(ebnos))
    batches = [sent_frames(code, float(ebno), per_point, seed + 10 * index)
               for index, ebno in enumerate(ebnos)]
    words = np.stack([batch[0] for batch in batches], axis=1).reshape(-1, code.n)
    soft = np.stack([batch[1] for batch in batches], axis=1).reshape(-1, code.n)
    return words[:count], soft[:count]


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def ml_case(part):
    case = gen_cases.Case(
        f"ml_golay_{part}",
        f"extended Golay at {ML_EBNO_DB:g} dB, budget {ML_BUDGET}, stop off, "
        f"part {part + 1} of {ML_PARTS} of the near-ML run",
        seed=ML_SEED + part,
    )
    gen_cases.setup(case, 0, ML_CODE, 0, ML_BUDGET)
    _, soft = ml_part(part)
    for frame in soft:
        case.send(frame, 0, ML_BUDGET, dec.STOP_OFF)
    case.sync()
    case.read(blk.RESULTS)
    return case


def cert_name(code_name, stop):
    return f"cert_{CERT_SHORT[code_name]}_{CERT_NAMES[stop]}"


def cert_budgets(code_name):
    code = codes.get(code_name)
    return (min(128, 1 << code.k), SIZED_BUDGET[code_name])


def cert_frames(code_name, stop, group):
    """Eb/No, soft values and budget of every frame of one magnitude width.

    Frames take the points in turn, and the budget changes after each turn.
    """
    code = codes.get(code_name)
    ebnos = CERT_EBNO[stop]
    budgets = cert_budgets(code_name)
    seed = CERT_SEED[(code_name, stop)] + 1000 * group
    _, soft = spread_frames(code, ebnos, CERT_POINT_FRAMES * len(ebnos), seed)
    return [(ebnos[index % len(ebnos)], frame, budgets[(index // len(ebnos)) % 2])
            for index, frame in enumerate(soft)]


def cert_case(code_name, stop):
    code = codes.get(code_name)
    budgets = cert_budgets(code_name)
    ebnos = CERT_EBNO[stop]
    case = gen_cases.Case(
        cert_name(code_name, stop),
        f"{code.name}, {gen_cases.STOP_LABELS[stop]}, B = 3, 4 and 5, budgets "
        f"{budgets[0]} and {budgets[1]}, {CERT_POINT_FRAMES} frames at each of "
        + ", ".join(str(ebno) for ebno in ebnos) + " dB",
        seed=CERT_SEED[(code_name, stop)],
    )
    gen_cases.setup(case, 0, code_name, 0, budgets[0])
    for group, mag_bits in enumerate(CERT_MAG_BITS):
        case.sync()
        case.comment(f"magnitude bits {mag_bits}")
        case.set_config(mag_bits, 0xFF)
        for _, frame, budget in cert_frames(code_name, stop, group):
            case.send(frame, 0, budget, stop)
    case.sync()
    return case


def regress_case(name):
    code_name, count, seed = REGRESS[name]
    code = codes.get(code_name)
    budget = SIZED_BUDGET[code_name]
    case = gen_cases.Case(
        name,
        f"{code.name} ({code.n},{code.k},{code.d}), sized budget {budget}, "
        "all stop rules, 1 to 5 dB",
        seed=seed,
    )
    gen_cases.setup(case, 0, code_name, 0, budget)
    stops = (dec.STOP_OFF, dec.STOP_BGWG, dec.STOP_GMD)
    _, soft = spread_frames(code, (1, 2, 3, 4, 5), count, seed)
    for index, frame in enumerate(soft):
        case.send(frame, 0, budget, stops[index % 3])
    case.sync()
    case.read(blk.RESULTS)
    return case


def all_cases():
    found = {f"ml_golay_{part}": (lambda part=part: ml_case(part)) for part in range(ML_PARTS)}
    for code_name, stop in CERT_SEED:
        found[cert_name(code_name, stop)] = (lambda code_name=code_name, stop=stop:
                                             cert_case(code_name, stop))
    for name in REGRESS:
        found[name] = lambda name=name: regress_case(name)
    return found


# -----------------------------------------------------------------------------
# Case reader
# -----------------------------------------------------------------------------
@dataclass
class CaseJob:
    """One start of frame of a case, with the slot as it stood then."""

    tag: int
    slot: int
    budget: int
    stop: int
    mag_bits: int
    n: int
    k: int
    d: int
    rows: list
    soft: list = field(default_factory=list)


@dataclass
class Expected:
    kind: str
    words: list

    @property
    def decoded(self):
        return self.kind in ("R4", "R4A")

    @property
    def status(self):
        return self.words[0]

    @property
    def outcome(self):
        return (self.status >> 9) & 3

    @property
    def stop_fired(self):
        return bool((self.status >> 14) & 1)

    @property
    def message(self):
        return self.words[1]

    @property
    def codeword(self):
        return self.words[2] | (self.words[3] << 64)


def strip(line):
    return line.split("#", 1)[0].split()


def read_expect(folder):
    expected = []
    for line in (Path(folder) / "expect.txt").read_text().splitlines():
        fields = strip(line)
        if fields:
            expected.append(Expected(fields[0], [int(word, 16) for word in fields[1:]]))
    return expected


def read_jobs(folder):
    """Replay the APB writes of stim.txt and return one CaseJob per start of frame.

    Writes that the case expects to fail (WE) are skipped, FLIP changes the
    stored word, and RST resets the registers and keeps the memories.
    Generator rows are taken as the decoder reads them, after correction.
    """
    block = blk.Block()
    jobs = []
    current = None
    for line in (Path(folder) / "stim.txt").read_text().splitlines():
        fields = strip(line)
        if not fields:
            continue
        command = fields[0]
        if command == "W":
            block.write(int(fields[1], 16), int(fields[2], 16))
        elif command == "WS":
            block.write(int(fields[1], 16), int(fields[2], 16), int(fields[3], 16))
        elif command == "FLIP":
            block.memories.flip(*(int(value, 16) for value in fields[1:4]))
        elif command == "RST":
            block.reset()
            current = None
        elif command == "B":
            tdata, tlast, tuser = (int(value, 16) for value in fields[1:4])
            if tuser & 1:
                word = dec.JobWord.from_tuser(tuser)
                params = block.slots[word.slot].params
                rows = [block.memories.read_row(word.slot, row).data & ((1 << params.n) - 1)
                        for row in range(min(params.k, dec.KMAX))]
                current = CaseJob(tag=word.tag, slot=word.slot, budget=word.budget, stop=word.stop,
                                  mag_bits=block.mag_bits, n=params.n, k=params.k, d=params.d,
                                  rows=rows)
                jobs.append(current)
            if current is not None:
                for lane in range(dec.SYMBOLS_PER_BEAT):
                    if len(current.soft) < current.n:
                        current.soft.append(dec.soft_value((tdata >> (8 * lane)) & 0xFF))
                if tlast:
                    current = None
    return jobs


def encode(rows, message):
    word = 0
    for index, row in enumerate(rows):
        if (message >> index) & 1:
            word ^= row
    return word


def case_folders(prefix="", directory=CASE_DIR):
    return sorted(path for path in Path(directory).iterdir()
                  if (path / "stim.txt").exists() and path.name.startswith(prefix))


# -----------------------------------------------------------------------------
# Near-ML report
# -----------------------------------------------------------------------------
def ml_errors(code, sent, soft):
    """Frame errors of exhaustive ML under three readings of a tie.

    first:    the first minimum in message order wins, as dec.ml_decode does
    strict:   ML errs only where a word is strictly nearer than the sent one
    expected: a tie is broken at random, as a mean over the tied words
    """
    book = codes.codebook(code).astype(np.int64)
    soft = np.asarray(soft, dtype=np.int64)
    sent = np.asarray(sent, dtype=np.int64)
    hd = (soft < 0).astype(np.int64)
    mag = np.minimum(np.abs(soft), dec.MAG_MAX)
    metrics = dec.ml_metrics(book, hd, mag)
    sent_metric = ((sent ^ hd) * mag).sum(axis=1)
    minimum = metrics.min(axis=0)
    tied = (metrics == minimum[None, :]).sum(axis=0)
    first = (book[metrics.argmin(axis=0)] != sent).any(axis=1)
    strict = sent_metric > minimum
    expected = np.where(strict, 1.0, (tied - 1) / tied)
    return {"first": first, "strict": strict, "expected": expected, "tied": tied > 1}


def ml_report(directory=CASE_DIR):
    """Decoder and exhaustive-ML frame errors over the near-ML cases."""
    code = codes.get(ML_CODE)
    decoder_errors = 0
    counts = collections.Counter()
    frames = 0
    for part in range(ML_PARTS):
        folder = Path(directory) / f"ml_golay_{part}"
        sent, soft = ml_part(part)
        jobs = read_jobs(folder)
        expected = read_expect(folder)
        if len(jobs) != len(sent) or len(expected) != len(sent):
            raise ValueError(f"{folder.name}: {len(jobs)} frames and {len(expected)} results, "
                             f"{len(sent)} expected")
        for index, (job, frame) in enumerate(zip(jobs, soft)):
            if job.soft != [int(value) for value in frame]:
                raise ValueError(f"{folder.name}: frame {index} differs from its seed")
        for result, word in zip(expected, sent):
            if not result.decoded:
                raise ValueError(f"{folder.name}: a frame did not decode")
            decoder_errors += int(result.codeword != codes.bits_to_int(word))
        for reading, errors in ml_errors(code, sent, soft).items():
            counts[reading] += float(errors.sum())
        frames += len(sent)
    ml_count = int(counts["first"])
    ml_expected = counts["expected"]
    ratio = decoder_errors / ml_count if ml_count else float("inf")
    ratio_expected = decoder_errors / ml_expected if ml_expected else float("inf")
    return {
        "frames": frames,
        "decoder_errors": decoder_errors,
        "ml_errors": ml_count,
        "ml_strict": int(counts["strict"]),
        "ml_expected": ml_expected,
        "ties": int(counts["tied"]),
        "ratio": ratio,
        "ratio_expected": ratio_expected,
        "pass_first": ratio <= ML_LIMIT,
        "pass_expected": ratio_expected <= ML_LIMIT,
        "pass": ratio <= ML_LIMIT and ratio_expected <= ML_LIMIT,
    }


# -----------------------------------------------------------------------------
# Certification and outcome reports
# -----------------------------------------------------------------------------
def cert_report(folder):
    """Certified frames against exhaustive ML, per magnitude width and Eb/No.

    The frames are regenerated from the seeds, which gives each one its Eb/No
    point, and the soft values in stim.txt must be the ones the seeds give.
    """
    folder = Path(folder)
    code_name, stop = next(key for key in CERT_SEED if cert_name(*key) == folder.name)
    code = codes.get(code_name)
    book = codes.codebook(code)
    jobs = read_jobs(folder)
    expected = read_expect(folder)
    if len(jobs) != len(expected):
        raise ValueError(f"{folder.name}: {len(jobs)} frames and {len(expected)} results")

    counts = collections.defaultdict(collections.Counter)
    for group, mag_bits in enumerate(CERT_MAG_BITS):
        frames = cert_frames(code_name, stop, group)
        pairs = [(job, result) for job, result in zip(jobs, expected) if job.mag_bits == mag_bits]
        if len(pairs) != len(frames):
            raise ValueError(f"{folder.name}: {len(pairs)} frames at B = {mag_bits}, "
                             f"{len(frames)} expected")
        soft = np.array([frame for _, frame, _ in frames], dtype=np.int64)
        decoded = [dec.ml_decode(book, soft[first : first + 500])
                   for first in range(0, len(soft), 500)]
        best = np.concatenate([part[0] for part in decoded])
        unique = np.concatenate([part[2] for part in decoded])
        for index, ((ebno, frame, budget), (job, result)) in enumerate(zip(frames, pairs)):
            if job.soft != [int(value) for value in frame] or job.budget != budget or job.stop != stop:
                raise ValueError(f"{folder.name}: frame {index} at B = {mag_bits} differs "
                                 "from its seed")
            if not result.decoded:
                raise ValueError(f"{folder.name}: frame {index} at B = {mag_bits} did not decode")
            ml_word = codes.bits_to_int(book[best[index]])
            tally = counts[(mag_bits, ebno)]
            tally["frames"] += 1
            if result.stop_fired:
                tally["certified"] += 1
                if not unique[index] or result.codeword != ml_word:
                    tally["certified not ML"] += 1
            elif result.codeword != ml_word:
                tally["exhausted not ML"] += 1
    return counts


def cert_totals(counts):
    """Counts of cert_report summed over the Eb/No points of each width."""
    totals = collections.defaultdict(collections.Counter)
    for (mag_bits, _), tally in counts.items():
        totals[mag_bits].update(tally)
    return totals


def outcome_report(directory=CASE_DIR):
    """Outcome counts of the expected results of every case."""
    table = {}
    for folder in case_folders(directory=directory):
        tally = collections.Counter()
        for result in read_expect(folder):
            tally[OUTCOME_NAMES[result.outcome]] += 1
        table[folder.name] = tally
    return table


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def verdict(passed):
    return "PASS" if passed else "FAIL"


def print_reports(directory):
    report = ml_report(directory)
    print(f"near-ML run: {report['frames']} extended Golay frames at {ML_EBNO_DB:g} dB, "
          f"budget {ML_BUDGET}, stop off")
    print(f"  decoder frame errors                       {report['decoder_errors']:8d}")
    print(f"  exhaustive ML, first minimum               {report['ml_errors']:8d}")
    print(f"  exhaustive ML, ties broken at random       {report['ml_expected']:8.1f}")
    print(f"  exhaustive ML, every tie won by sent word  {report['ml_strict']:8d}")
    print(f"  frames with a tied minimum                 {report['ties']:8d}")
    print(f"  ratio to the first-minimum count     {report['ratio']:.4f}, limit {ML_LIMIT}: "
          f"{verdict(report['pass_first'])}")
    print(f"  ratio to the random tie-break count  {report['ratio_expected']:.4f}, limit {ML_LIMIT}: "
          f"{verdict(report['pass_expected'])}")
    failed = not report["pass"]

    print("certification against exhaustive ML")
    print(f"  {'case':<16} {'B':>2} {'Eb/No':>6} {'frames':>7} {'certified':>10} "
          f"{'cert not ML':>12} {'exhausted not ML':>17}")
    for folder in case_folders("cert_", directory):
        counts = cert_report(folder)
        rows = sorted(counts.items())
        for mag_bits, tally in sorted(cert_totals(counts).items()):
            rows.append(((mag_bits, "all"), tally))
        for (mag_bits, ebno), tally in rows:
            print(f"  {folder.name:<16} {mag_bits:>2} {ebno:>6} {tally['frames']:>7} "
                  f"{tally['certified']:>10} {tally['certified not ML']:>12} "
                  f"{tally['exhausted not ML']:>17}")
        for mag_bits, tally in sorted(cert_totals(counts).items()):
            if tally["certified"] < CERT_MIN_CERTIFIED:
                print(f"  {folder.name} B = {mag_bits}: {tally['certified']} certified, "
                      f"fewer than {CERT_MIN_CERTIFIED}")
                failed = True
            failed |= tally["certified not ML"] > 0

    print("outcomes of the expected results")
    print(f"  {'case':<28} " + " ".join(f"{name:>10}" for name in OUTCOME_NAMES))
    totals = collections.Counter()
    for name, tally in outcome_report(directory).items():
        totals.update(tally)
        print(f"  {name:<28} " + " ".join(f"{tally[outcome]:>10}" for outcome in OUTCOME_NAMES))
    print(f"  {'all':<28} " + " ".join(f"{totals[outcome]:>10}" for outcome in OUTCOME_NAMES))
    failed |= any(totals[outcome] == 0 for outcome in OUTCOME_NAMES)
    print("near-ML and certification: " + verdict(not failed))
    return 1 if failed else 0


def main():
    cases = all_cases()
    parser = argparse.ArgumentParser(
        description="Write the near-ML, certification and regression cases.")
    parser.add_argument("cases", nargs="*", default=list(cases))
    parser.add_argument("--out", default=str(CASE_DIR), help="case folder")
    parser.add_argument("--report", action="store_true",
                        help="compare the cases with exhaustive ML instead of writing them")
    args = parser.parse_args()
    if args.report:
        return print_reports(args.out)
    for name in args.cases:
        case = cases[name]()
        folder = case.save(args.out)
        print(f"{folder}: {len(case.block.results)} results")
    return 0


if __name__ == "__main__":
    sys.exit(main())
