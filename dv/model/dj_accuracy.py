import argparse
import os
import sys
import time

# one BLAS thread per worker, the pool supplies the parallelism
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
os.environ.setdefault("MKL_NUM_THREADS", "1")

import multiprocessing  # noqa: E402

import numpy as np  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import dj_model  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")
PARTS = 4
MSG_W = 5
LIMIT = 8
BATCH = 400

# demodulator output: 8-bit LLR in steps of 1/DEMOD_SCALE
DEMOD_SCALE = 8

_codes = {}


def code_for(name):
    if name not in _codes:
        _codes[name] = dj_model.code_from_case(dj_model.load_case(CASES, name))
    return _codes[name]


def simulate(task):
    """Frame errors of one chunk: (name, full, fixed, k, shift, ebn0, seed, frames, offset).

    An offset of None runs the exact check node, a number the approximate one with that d.
    """
    name, full, fixed, k, shift, ebn0, seed, frames, offset = task
    code = code_for(name)
    rate = code.kout / code.t
    sigma = np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0 / 10.0)))
    rng = np.random.default_rng(seed)
    errors = 0
    iters = 0
    done = 0
    while done < frames:
        count = min(BATCH, frames - done)
        info = rng.integers(0, 2, (count, code.kout), dtype=np.uint8)
        words = code.encode(info)
        y = (1.0 - 2.0 * words) + sigma * rng.standard_normal(words.shape)
        llr = 2.0 * y / sigma**2
        if fixed:
            llr8 = np.clip(np.rint(llr * DEMOD_SCALE), -127, 127).astype(np.int32)
            lam = dj_model.requantize(llr8, shift, MSG_W)
        else:
            lam = llr
        hd, used, _ = dj_model.decode(code, lam, PARTS, MSG_W, k, full, LIMIT, True, fixed=fixed,
                                      approx=offset is not None, offset=offset or 0)
        errors += int(np.count_nonzero((hd[:, code.info_positions] != info).any(1)))
        iters += int(used.sum())
        done += count
    return errors, frames, iters


def run_point(pool, name, full, fixed, k, shift, ebn0, seed, min_errors, max_frames, chunk, offset=None):
    errors = frames = iters = 0
    round_index = 0
    while errors < min_errors and frames < max_frames:
        tasks = [(name, full, fixed, k, shift, ebn0, seed * 100003 + round_index * 64 + i, chunk, offset)
                 for i in range(pool._processes)]
        round_index += 1
        for e, f, it in pool.map(simulate, tasks):
            errors += e
            frames += f
            iters += it
    return errors, frames, iters


def crossing(points, target):
    """Eb/N0 where log10(FER) crosses the target, by linear interpolation."""
    points = sorted(points)
    for (x0, f0), (x1, f1) in zip(points, points[1:]):
        if f0 >= target > f1:
            if f1 == 0:
                return None
            l0, l1, lt = np.log10(f0), np.log10(f1), np.log10(target)
            return x0 + (x1 - x0) * (l0 - lt) / (l0 - l1)
    return None


def curve(pool, name, full, fixed, k, shift, start, step, seed, target, min_errors, max_frames, log, offset=None):
    """FER points around the target, stepping up or down from start until the target is bracketed."""
    points = []
    ebn0 = start
    for _ in range(16):
        low = bool(points) and min(f for _, f in points) < 30 * target
        errors, frames, iters = run_point(pool, name, full, fixed, k, shift, ebn0, seed, min_errors, max_frames,
                                          chunk=200 if low else 100, offset=offset)
        fer = errors / frames
        points.append((ebn0, fer))
        kind = "float" if not fixed else "fixed" if offset is None else "approx d=%d" % offset
        log("  %-6s %-5s %-5s k=%d Eb/N0=%5.2f dB  frames=%6d errors=%4d FER=%.2e avg iters=%.2f"
            % (name, "full" if full else "split", kind, k, ebn0, frames, errors, fer, iters / frames))
        above = [x for x, f in points if f >= target]
        below = [x for x, f in points if f < target]
        if above and below:
            # a point without errors gives no log-scale interpolation, so the bracket is halved
            nearest = min(below)
            if dict(points)[nearest] > 0 or nearest - max(above) < 0.05:
                break
            ebn0 = round((nearest + max(above)) / 2, 3)
            continue
        ebn0 = round(max(above) + step if above else min(below) - step, 3)
    return points, crossing(points, target)


def db_text(value):
    return "n/a" if value is None else "%.2f dB" % value


def gap_verdict(reference, value):
    """Gap text, verdict and whether the 0.25 dB limit was missed or could not be judged."""
    if reference is None or value is None:
        return "n/a", "no crossing", True
    gap = value - reference
    return "%.2f dB" % gap, "yes" if gap <= 0.25 else "no", gap > 0.25


def k_sweep(pool, name, full, fixed, shift, ebn0, ks, frames, jobs, log):
    """Best k at an Eb/N0 that gives enough frame errors to tell the values apart."""
    label = "float" if not fixed else "fixed llr_shift=%d" % shift
    for _ in range(6):
        scores = []
        for k in ks:
            errors, count, iters = run_point(pool, name, full, fixed, k, shift, ebn0, 7 + k, 10**9, frames,
                                             -(-frames // jobs))
            scores.append((errors / count, iters / count, k))
        log("  %s at %.2f dB: FER by k %s" % (label, ebn0, " ".join("%d:%.3f" % (k, f) for f, _, k in scores)))
        best = min(scores)
        if best[0] * frames < 6:
            ebn0 -= 0.25
        elif best[0] > 0.3:
            ebn0 += 0.25
        else:
            return best, ebn0
    return best, ebn0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--codes", default="c2048,c5256")
    parser.add_argument("--target", type=float, default=1e-3)
    parser.add_argument("--min-errors", type=int, default=30)
    parser.add_argument("--sweep-frames", type=int, default=600)
    parser.add_argument("--modes", default="split,full")
    parser.add_argument("--exact-only", action="store_true", help="skip the approximate second minimum")
    parser.add_argument("--quick", action="store_true", help="fewer frames, for a smoke run")
    args = parser.parse_args()
    if args.quick:
        args.min_errors, args.sweep_frames, args.target = 10, 300, 1e-2
    max_frames = int(60 / args.target)
    pool = multiprocessing.Pool(args.jobs)
    started = time.time()

    def log(text):
        print("[%6.0f s] %s" % (time.time() - started, text), flush=True)

    # first guess of an Eb/N0 near FER 1e-2 with the best k
    sweep_point = {("c2048", False): 4.75, ("c2048", True): 4.0, ("c5256", False): 5.25, ("c5256", True): 4.75}
    results = []
    approx_results = []
    for name in args.codes.split(","):
        case = dj_model.load_case(CASES, name)
        for full in [mode == "full" for mode in args.modes.split(",")]:
            mode = "full" if full else "split"
            ebn0 = sweep_point[(name, full)]
            log("k sweep %s %s, %d frames per point" % (name, mode, args.sweep_frames))
            fixed_best = []
            for shift in (2, 3):
                best, at = k_sweep(pool, name, full, True, shift, ebn0, range(1, 9), args.sweep_frames, args.jobs,
                                   log)
                fixed_best.append((at, best[0], shift, best[2]))
            # lower Eb/N0 at a usable FER wins, then lower FER
            at_fixed, _, shift, k_fixed = min(fixed_best)
            near = [k for k in (k_fixed - 1, k_fixed, k_fixed + 1) if 1 <= k <= 8]
            (_, _, k_float), at_float = k_sweep(pool, name, full, False, 0, at_fixed, near, args.sweep_frames,
                                                args.jobs, log)
            log("  chosen: float k=%d, fixed k=%d with llr_shift=%d" % (k_float, k_fixed, shift))
            _, x_float = curve(pool, name, full, False, k_float, 0, at_float, 0.25, 101, args.target,
                               args.min_errors, max_frames, log)
            _, x_fixed = curve(pool, name, full, True, k_fixed, shift, at_fixed, 0.25, 202, args.target,
                               args.min_errors, max_frames, log)
            results.append((name, mode, k_float, k_fixed, shift, x_float, x_fixed))

            # approximate second minimum with the k, d and shift of the code case
            if not args.exact_only:
                k_case = case["k_full" if full else "k_split"]
                offset = case["d_full" if full else "d_split"]
                _, x_approx = curve(pool, name, full, True, k_case, case["llr_shift"], at_fixed, 0.25, 303,
                                    args.target, args.min_errors, max_frames, log, offset=offset)
                approx_results.append((name, mode, k_case, offset, case["llr_shift"], x_float, x_fixed, x_approx))
            log("  %s %s at FER %.0e: float %s, fixed %s%s" % (
                name, mode, args.target, db_text(x_float), db_text(x_fixed),
                "" if args.exact_only else ", approximate %s" % db_text(x_approx)))

    print()
    print("FER %.0e, %d partitions, %d-bit messages, limit %d with early termination, demodulator LLR step 1/%d"
          % (args.target, PARTS, MSG_W, LIMIT, DEMOD_SCALE))
    print("%-6s %-5s %7s %7s %9s %14s %14s %8s %s" % ("code", "mode", "k float", "k fixed", "llr_shift",
                                                       "float Eb/N0", "fixed Eb/N0", "gap", "within 0.25 dB"))
    failed = False
    for name, mode, k_float, k_fixed, shift, x_float, x_fixed in results:
        gap_text, verdict, missed = gap_verdict(x_float, x_fixed)
        failed |= missed
        print("%-6s %-5s %7d %7d %9d %14s %14s %8s %s" % (
            name, mode, k_float, k_fixed, shift, "%.2f dB" % x_float if x_float else "n/a",
            "%.2f dB" % x_fixed if x_fixed else "n/a", gap_text, verdict))

    if approx_results:
        print()
        print("approximate second minimum, k, d and llr_shift of the code case, gap to the floating-point decoder")
        print("%-6s %-5s %3s %3s %9s %12s %12s %12s %8s %14s %s" % (
            "code", "mode", "k", "d", "llr_shift", "float Eb/N0", "fixed Eb/N0", "approx Eb/N0", "gap",
            "loss to fixed", "within 0.25 dB"))
    for name, mode, k_case, offset, shift, x_float, x_fixed, x_approx in approx_results:
        text = ["%.2f dB" % x if x is not None else "n/a" for x in (x_float, x_fixed, x_approx)]
        gap_text, verdict, missed = gap_verdict(x_float, x_approx)
        failed |= missed
        loss = "%.2f dB" % (x_approx - x_fixed) if x_approx is not None and x_fixed is not None else "n/a"
        print("%-6s %-5s %3d %3d %9d %12s %12s %12s %8s %14s %s" % (
            name, mode, k_case, offset, shift, text[0], text[1], text[2], gap_text, loss, verdict))
    log("done")
    pool.close()
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
