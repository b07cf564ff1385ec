#!/usr/bin/env python3
# =============================================================================
# sizing.py : pattern budget against loss of coding gain
# =============================================================================

import argparse
import collections
import math
import multiprocessing
import os
import sys
import time
from pathlib import Path

# One BLAS thread for each worker, so that two workers keep to two cores
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
    __package__ = "model"

from . import channel, codes, patterns  # noqa: E402
from . import decoder as dec  # noqa: E402

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
EBNO_POINTS = (1, 2, 3, 4)
MAG_BITS = 5

# The thesis sized its second implementation for 99 % of the performance of
# ML decoding (Gortan, "Otimização de algoritmos de decodificação de códigos de
# bloco por conjuntos de informação visando sua implementação em hardware",
# UTFPR 2011, chapter 4). Read as coding gain, a band may lose 1 % of the gain
# that the reference has there over uncoded BPSK.
ALLOWED_FRACTION = 0.01

# A band is judged only where the reference has this many frame errors at
# both of its ends, because a loss estimate from fewer is mostly noise.
MIN_REFERENCE_ERRORS = 20

# Exhaustive ML runs up to this dimension, and a larger code is judged against
# its full table, as the thesis does for its longer codes (section 3.2.1).
EXACT_ML_MAX_K = 16

# frames at 1, 2, 3 and 4 dB, seed
SETTINGS = {
    "bch15": ((20000, 20000, 40000, 80000), 301),
    "golay24": ((10000, 10000, 20000, 40000), 302),
    "qr48": ((4000, 4000, 8000, 20000), 303),
    "ebch128": ((1500, 1500, 2000, 3000), 304),
}

# Budgets that the cases are generated with. A run fails where it selects
# another.
BUDGETS = {
    "bch15": 8,
    "golay24": 24,
    "qr48": 208,
    "ebch128": 1024,
}

# Budgets that the cases take from the acceptance runs instead
FIXED_BUDGETS = {
    "golay24": {128: "near-ML acceptance budget"},
}


# -----------------------------------------------------------------------------
# Search over a whole table
# -----------------------------------------------------------------------------
def bit_matrix(values, n):
    raw = b"".join(int(value).to_bytes(dec.NMAX // 8, "little") for value in values)
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")
    return bits.reshape(len(values), dec.NMAX)[:, :n].astype(np.float64)


def budget_grid(length):
    return [1] + list(range(4, length + 1, 4))


class Search:
    """Every candidate of one table for one frame, as the decoder forms them."""

    def __init__(self, code, table):
        self.code = code
        self.rows = code.rows
        self.width = min(dec.WINDOW, code.k)
        masks = np.array(table, dtype=np.int64) & ((1 << self.width) - 1)
        self.mask_bits = ((masks[:, None] >> np.arange(self.width)) & 1).astype(np.float64)

    def candidates(self, soft):
        code = self.code
        symbols = dec.split(soft, code.n)
        order = dec.rank(symbols.mag, MAG_BITS)
        reduction = dec.reduce(self.rows, code.n, code.k, order)
        base = dec.base_codeword(reduction, symbols.hd)
        window = dec.window_rows(reduction, code.k)
        sums = self.mask_bits @ bit_matrix(window, code.n) + bit_matrix([base], code.n)
        words = np.fmod(sums, 2.0)

        # metric as a sum of constant and signed magnitudes over the word
        hd = bit_matrix([symbols.hd], code.n)[0]
        mag = np.asarray(symbols.mag, dtype=np.float64)
        weights = mag * (1.0 - 2.0 * hd)
        metrics = float((hd * mag).sum()) + words @ weights
        return words, metrics, hd, mag


def best_by_budget(metrics, budgets):
    """Index of the best candidate after each budget, ties to the earlier."""
    running = np.minimum.accumulate(metrics)
    new_best = np.ones(len(metrics), dtype=bool)
    new_best[1:] = metrics[1:] < running[:-1]
    last = np.maximum.accumulate(np.where(new_best, np.arange(len(metrics)), 0))
    return last[np.asarray(budgets) - 1]


# -----------------------------------------------------------------------------
# One Eb/No point
# -----------------------------------------------------------------------------
def simulate_point(name, ebno, frames, seed):
    code = codes.get(name)
    table = patterns.read_table(name)
    budgets = budget_grid(len(table))
    search = Search(code, table)
    link = channel.Channel(code.n, code.k, float(ebno), seed)
    rng = np.random.default_rng(seed + 1)
    sent = code.encode_array(rng.integers(0, 2, size=(frames, code.k))).astype(np.float64)
    soft = link.transmit(sent.astype(np.int64))

    bit_errors = np.zeros(len(budgets), dtype=np.int64)
    frame_errors = np.zeros(len(budgets), dtype=np.int64)
    lower_bound = 0
    sent_metrics = np.zeros(frames)
    for index in range(frames):
        words, metrics, hd, mag = search.candidates(soft[index])
        chosen = words[best_by_budget(metrics, budgets)]
        wrong = chosen != sent[index][None, :]
        bit_errors += wrong[:, : code.k].sum(axis=1)
        frame_errors += wrong.any(axis=1)
        sent_metrics[index] = (np.abs(sent[index] - hd) * mag).sum()
        lower_bound += int(metrics.min() < sent_metrics[index])

    point = {
        "frames": frames,
        "bits": frames * code.k,
        "budgets": budgets,
        "bit_errors": bit_errors,
        "frame_errors": frame_errors,
        "ml_lower_bound": lower_bound,
    }
    if code.k <= EXACT_ML_MAX_K:
        point.update(exact_ml(code, sent, soft, sent_metrics))
    return name, ebno, point


def exact_ml(code, sent, soft, sent_metrics, chunk=2000):
    """Exhaustive ML, the first minimum in message order winning a tie."""
    book = codes.codebook(code).astype(np.float64)
    bit_errors = 0
    frame_errors = 0
    ties = 0
    for start in range(0, len(soft), chunk):
        block = np.asarray(soft[start : start + chunk], dtype=np.int64)
        hd = (block < 0).astype(np.float64)
        mag = np.minimum(np.abs(block), dec.MAG_MAX).astype(np.float64)
        metrics = (hd * mag).sum(axis=1)[None, :] + book @ (mag * (1.0 - 2.0 * hd)).T
        minimum = metrics.min(axis=0)
        ties += int(((metrics == minimum[None, :]).sum(axis=0) > 1).sum())
        wrong = book[metrics.argmin(axis=0)] != sent[start : start + chunk]
        bit_errors += int(wrong[:, : code.k].sum())
        frame_errors += int(wrong.any(axis=1).sum())
    return {"ml_bit_errors": bit_errors, "ml_frame_errors": frame_errors, "ml_ties": ties}


# -----------------------------------------------------------------------------
# Loss of coding gain
# -----------------------------------------------------------------------------
def delta_db(ref_low, ref_high, test_low, test_high):
    """Mean horizontal distance in dB between two error-rate curves over one
    1 dB band, from their rates at both ends (thesis section 3.2.2)."""
    rates = (ref_low, ref_high, test_low, test_high)
    if min(rates) <= 0.0 or test_low <= test_high:
        return None
    a, b, c, d = (math.log10(rate) for rate in rates)
    return 0.5 * ((c - a) + (d - b)) / (c - d)


def uncoded_ber(ebno_db):
    return 0.5 * math.erfc(math.sqrt(10.0 ** (ebno_db / 10.0)))


def uncoded_ebno(ber):
    low, high = -20.0, 30.0
    for _ in range(100):
        middle = 0.5 * (low + high)
        if uncoded_ber(middle) > ber:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def analyse(name, points):
    code = codes.get(name)
    ebnos = sorted(points)
    budgets = points[ebnos[0]]["budgets"]
    exact = "ml_bit_errors" in points[ebnos[0]]
    full = len(budgets) - 1

    def ber(ebno, column):
        point = points[ebno]
        errors = point["ml_bit_errors"] if column is None else point["bit_errors"][column]
        return errors / point["bits"]

    def ref_frames(ebno):
        point = points[ebno]
        return point["ml_frame_errors"] if exact else point["frame_errors"][full]

    reference = None if exact else full
    bands = list(zip(ebnos[:-1], ebnos[1:]))
    gains = []
    for low, high in bands:
        ends = [uncoded_ebno(ber(ebno, reference)) - ebno if ber(ebno, reference) > 0 else None
                for ebno in (low, high)]
        gains.append(None if None in ends else 0.5 * sum(ends))
    allowed = [None if gain is None else ALLOWED_FRACTION * gain for gain in gains]

    # a band without coding gain has none to lose
    judged = [min(ref_frames(low), ref_frames(high)) >= MIN_REFERENCE_ERRORS
                and gain is not None and gain > 0 for (low, high), gain in zip(bands, gains)]

    losses = []
    for column in range(len(budgets)):
        losses.append([delta_db(ber(low, reference), ber(high, reference),
                                ber(low, column), ber(high, column)) for low, high in bands])

    def meets(column):
        for band, ok in enumerate(judged):
            if not ok:
                continue
            loss = losses[column][band]
            if loss is None or allowed[band] is None or loss > allowed[band]:
                return False
        return True

    selected = None
    if any(judged):
        for column in range(len(budgets)):
            if all(meets(later) for later in range(column, len(budgets))):
                selected = budgets[column]
                break

    # A full table that still gains on its own half cannot stand for ML, so
    # nothing short of the whole table can be shown to meet the allowed loss.
    half = budgets.index(budgets[-1] // 2) if budgets[-1] // 2 in budgets else None
    converged = exact or (half is not None and meets(half))
    if not converged:
        selected = budgets[-1]

    return {
        "name": name,
        "code": code,
        "exact": exact,
        "ebnos": ebnos,
        "bands": bands,
        "budgets": budgets,
        "judged": judged,
        "gains": gains,
        "allowed": allowed,
        "losses": losses,
        "selected": selected,
        "converged": converged,
        "points": points,
    }


# -----------------------------------------------------------------------------
# Checks against the project
# -----------------------------------------------------------------------------
def table_matches(name):
    length, frames, seed = patterns.SETTINGS[name]
    built = [mask for mask, _ in patterns.build_table(codes.get(name), length, frames, seed)]
    return built == patterns.read_table(name)


def case_budgets():
    """Budgets used by the top-level cases, per code and case."""
    from . import gen_ml

    found = collections.defaultdict(lambda: collections.defaultdict(set))
    by_shape = {(code.n, code.k, code.d): name for name, code in
                ((name, codes.get(name)) for name in SETTINGS)}
    for folder in gen_ml.case_folders():
        for job in gen_ml.read_jobs(folder):
            name = by_shape.get((job.n, job.k, job.d))
            if name:
                found[name][job.budget].add(folder.name)
    return found


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def format_number(value, width=9, digits=4):
    if value is None:
        return f"{'-':>{width}}"
    return f"{value:>{width}.{digits}f}"


def report_code(result, lines):
    code = result["code"]
    points = result["points"]
    ebnos = result["ebnos"]
    budgets = result["budgets"]
    lines.append(f"{code.name} ({code.n},{code.k},{code.d}), table of {budgets[-1]} entries")
    reference = "exhaustive ML" if result["exact"] else f"the full table of {budgets[-1]} entries"
    lines.append(f"  reference: {reference}")

    lines.append("  point   frames  ref bit err  ref frame err  ML lower bound  ML ties")
    for ebno in ebnos:
        point = points[ebno]
        if result["exact"]:
            bit_ref = point["ml_bit_errors"]
            frame_ref = point["ml_frame_errors"]
            ties = point["ml_ties"]
        else:
            bit_ref, frame_ref, ties = point["bit_errors"][-1], point["frame_errors"][-1], "-"
        lines.append(f"  {ebno:>2} dB  {point['frames']:>7}  {bit_ref:>11}  {frame_ref:>13}  "
                     f"{point['ml_lower_bound']:>14}  {ties:>7}")

    band_names = [f"{low}-{high} dB" for low, high in result["bands"]]
    lines.append("  band       judged  coding gain of the reference  allowed loss")
    for band, name in enumerate(band_names):
        lines.append(f"  {name:<10} {'yes' if result['judged'][band] else 'no':>6}  "
                     f"{format_number(result['gains'][band], 28, 3)}  "
                     f"{format_number(result['allowed'][band], 12, 4)}")

    shown = [budget for budget in (1, 4, 8, 12, 16, 24, 32, 48, 64, 96, 128, 192, 256, 384, 512,
                                   768, 1024) if budget in budgets]
    if result["selected"] and result["selected"] not in shown:
        shown = sorted(shown + [result["selected"]])
    header = "  budget  " + "  ".join(f"{name:>9}" for name in band_names)
    header += "  " + "  ".join(f"FER {ebno} dB".rjust(10) for ebno in ebnos)
    lines.append("  loss of coding gain in dB, and frame error rate")
    lines.append(header)
    for budget in shown:
        column = budgets.index(budget)
        rates = [points[ebno]["frame_errors"][column] / points[ebno]["frames"] for ebno in ebnos]
        losses = result["losses"][column]
        row = f"  {budget:>6}  " + "  ".join(format_number(loss) for loss in losses)
        row += "  " + "  ".join(f"{rate:>10.2e}" for rate in rates)
        lines.append(row)
    if result["exact"]:
        row = "      ML  " + "  ".join(f"{'0':>9}" for _ in band_names)
        row += "  " + "  ".join(f"{points[ebno]['ml_frame_errors'] / points[ebno]['frames']:>10.2e}"
                                for ebno in ebnos)
        lines.append(row)
    else:
        if result["converged"]:
            lines.append("  halving the table stays within the allowed loss, so the full table "
                         "stands for ML")
        else:
            lines.append("  halving the table exceeds the allowed loss, so the full table does not "
                         "stand for ML, the losses above are lower bounds and the whole table "
                         "is selected")
        lower = [delta_db(points[low]["ml_lower_bound"] / points[low]["frames"],
                          points[high]["ml_lower_bound"] / points[high]["frames"],
                          points[low]["frame_errors"][-1] / points[low]["frames"],
                          points[high]["frame_errors"][-1] / points[high]["frames"])
                 for low, high in result["bands"]]
        lines.append("  full table against the ML lower bound (frame errors, an upper bound "
                     "on the loss): " + ", ".join(f"{name} {format_number(loss, 0, 3).strip()}"
                                                  for name, loss in zip(band_names, lower)))
    selected = result["selected"]
    lines.append(f"  selected budget: {selected if selected else 'none meets the allowed loss'}")
    lines.append("")


def run(names, processes):
    jobs = []
    for name in names:
        counts, seed = SETTINGS[name]
        for ebno, frames in zip(EBNO_POINTS, counts):
            jobs.append((name, ebno, frames, seed + 10 * ebno))
    # longest first, so the two workers finish together
    jobs.sort(key=lambda job: -job[2] * codes.get(job[0]).n ** 2)
    with multiprocessing.Pool(processes) as pool:
        found = pool.starmap(simulate_point, jobs)
    points = collections.defaultdict(dict)
    for name, ebno, point in found:
        points[name][ebno] = point
    return {name: analyse(name, points[name]) for name in names}


def main():
    parser = argparse.ArgumentParser(description="Size the pattern budget of each code.")
    parser.add_argument("codes", nargs="*", default=list(SETTINGS))
    parser.add_argument("--out", required=True, help="report file")
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--skip-tables", action="store_true",
                        help="do not regenerate the committed tables")
    args = parser.parse_args()

    start = time.time()
    results = run(args.codes, args.processes)
    lines = [
        "Pattern budget against loss of coding gain",
        f"points {', '.join(f'{ebno} dB' for ebno in EBNO_POINTS)}, B = {MAG_BITS}, "
        f"allowed loss {ALLOWED_FRACTION:.0%} of the ML coding gain in each band, "
        f"bands judged with at least {MIN_REFERENCE_ERRORS} reference frame errors at both ends "
        "and a positive coding gain of the reference",
        "",
    ]
    failed = False
    for name in args.codes:
        report_code(results[name], lines)

    lines.append("Agreement with the project")
    used = case_budgets()
    for name in args.codes:
        selected = results[name]["selected"]
        state = "matches" if selected == BUDGETS[name] else "DIFFERS"
        failed |= selected != BUDGETS[name]
        lines.append(f"  {name}: selected {selected}, budget of the cases {BUDGETS[name]}: {state}")
        if not args.skip_tables:
            same = table_matches(name)
            failed |= not same
            state = "regenerates exactly" if same else "DIFFERS from a regeneration"
            lines.append(f"  {name}: committed table {state}")
        for budget, folders in sorted(used[name].items()):
            if budget == BUDGETS[name]:
                note = "sized budget"
            elif budget in FIXED_BUDGETS.get(name, {}):
                note = FIXED_BUDGETS[name][budget]
            else:
                note = "other than the sized budget"
            lines.append(f"    budget {budget:>4}: {note}; {', '.join(sorted(folders))}")
    lines.append("")
    lines.append(f"run time {time.time() - start:.0f} s")
    lines.append("sizing: " + ("FAIL" if failed else "PASS"))

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
