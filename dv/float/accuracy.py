import argparse
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import spt_float as model  # noqa: E402


def parse_orders(text, layers):
    orders = tuple(int(value) for value in text.split(","))
    if len(orders) == 1:
        orders = orders * layers
    if len(orders) != layers or any(order not in model.QAM_BITS for order in orders):
        raise argparse.ArgumentTypeError(f"need {layers} orders from {sorted(model.QAM_BITS)}")
    return orders


# the model's codes and their unrounded values, extrinsic for a flagged job
def reference(jobs):
    results = []
    for job in jobs:
        llr, ml_bits, ml_metric = model.max_log(job)
        if job.flagged:
            value = model.extrinsic(job, llr)
            codes = model.extrinsic_codes(value, job.clip)
        else:
            value = np.where(ml_bits == 0, 1.0, -1.0) * np.abs(llr)
            codes = model.llr_codes(llr, ml_bits, job.clip)
        ideal = np.clip(value * model.LLR_STEPS_PER_UNIT, -job.clip, job.clip)
        results.append((ideal, ml_bits, codes))
    return results


def command_generate(args):
    orders = parse_orders(args.qam, args.layers)
    if not 1 <= args.clip <= model.CLIP_MAX:
        sys.exit(f"clip must be 1 to {model.CLIP_MAX}")
    job, sent = model.generate(orders, args.snr_db, args.count, args.seed, args.group, args.clip)
    comments = [f"layers {args.layers} qam {','.join(map(str, orders))} snr_db {args.snr_db} "
                f"count {args.count} seed {args.seed} group {args.group}"]

    # a-priori draws from a generator of their own, so a flagged run sees the channels and
    # samples of the unflagged run with the same seed
    if args.apri_sigma is not None:
        job.apriori = model.consistent_apriori(sent, args.apri_sigma, np.random.default_rng([args.seed, 1]))
        comments.append(f"a-priori sigma_a {args.apri_sigma} mutual information "
                        f"{model.mutual_information(args.apri_sigma):.4f}")
    model.write_cases(args.out, [job], comments)
    print(f"{args.out}: {job.count} elements, {len(job.channels)} channels, nvar {job.nvar}")


def command_reference(args):
    jobs = model.read_cases(args.cases)
    start = time.perf_counter()
    results = reference(jobs)
    elapsed = time.perf_counter() - start
    codes = [row for _, _, job_codes in results for row in job_codes]
    hard = [row for _, ml_bits, _ in results for row in ml_bits]
    nodes = np.concatenate([np.full(job.count, int(np.prod(job.orders))) for job in jobs])
    flags = np.concatenate([np.full(job.count, model.FLAG_APRIORI if job.flagged else 0) for job in jobs])
    model.write_results(args.out, codes, flags, nodes, hard)
    total = len(codes)
    print(f"{args.out}: {total} elements in {elapsed:.1f} s ({1e3 * elapsed / max(total, 1):.2f} ms an element)")


def fail(message):
    print(f"FAIL {message}")
    sys.exit(1)


def command_compare(args):
    try:
        jobs = model.read_cases(args.cases)
        rows = model.read_results(args.results)
    except (OSError, ValueError) as error:
        fail(error)
    total = sum(job.count for job in jobs)
    if total == 0:
        fail(f"{args.cases}: no elements to compare")
    if len(rows) != total:
        fail(f"{args.results}: {len(rows)} results for {total} elements")

    start = time.perf_counter()
    results = reference(jobs)
    elapsed = time.perf_counter() - start

    within = exact = within_real = clipped = bits = 0
    worst = 0
    ml_equal = flagged = sign_errors = clip_errors = 0
    apri_bits = apri_unclipped = 0
    nodes = []
    index = 0
    for job, (ideal, ml_bits, codes) in zip(jobs, results):
        limit = job.clip
        for e in range(job.count):
            row_index, flags, node_count, hard, got = rows[index]
            if row_index != index or len(got) != job.bits or (hard is not None and len(hard) != job.bits):
                fail(f"{args.results}: result {index} is malformed")
            if bool(flags & model.FLAG_APRIORI) != job.flagged:
                fail(f"{args.results}: result {index} was {'' if job.flagged else 'not '}expected with the a-priori "
                     f"flag")
            index += 1
            distance = np.abs(got - codes[e])
            within += int(np.sum(distance <= 1))
            exact += int(np.sum(distance == 0))
            within_real += int(np.sum(np.abs(got - ideal[e]) <= 1.0))
            clipped += int(np.sum(np.abs(codes[e]) == limit))
            worst = max(worst, int(distance.max()))
            bits += job.bits
            if job.flagged:
                apri_bits += job.bits
                apri_unclipped += int(np.sum(np.abs(got) < limit))
            elif hard is None:
                hard = (got < 0).astype(np.uint8)
            else:
                sign_errors += int(np.sum((got != 0) & ((got < 0) != (hard == 1))))
            ml_equal += int(hard is not None and np.array_equal(hard, ml_bits[e]))
            clip_errors += int(np.sum(np.abs(got) > limit))
            flagged += int(flags & model.FLAG_BUDGET_EXHAUSTED != 0)
            if node_count is not None:
                nodes.append(node_count)

    stats = {
        "llr_within_1lsb": within / bits,
        "llr_exact": exact / bits,
        "llr_within_1lsb_unrounded": within_real / bits,
        "ml_match": ml_equal / total,
        "reference_clipped": clipped / bits,
    }
    print(f"elements {total}  bits {bits}  reference time {elapsed:.1f} s")
    for name, value in stats.items():
        print(f"{name:28s} {value:.6f}")
    print(f"{'largest_llr_error_lsb':28s} {worst}")
    print(f"{'sign_errors':28s} {sign_errors}")
    print(f"{'clip_errors':28s} {clip_errors}")
    print(f"{'budget_exhausted':28s} {flagged}")
    print(f"{'flagged_bits':28s} {apri_bits}")
    print(f"{'extrinsic_unclipped':28s} " + (f"{apri_unclipped / apri_bits:.6f}" if apri_bits else "-"))
    if nodes:
        print(f"{'nodes_mean':28s} {np.mean(nodes):.2f}")
        print(f"{'nodes_max':28s} {np.max(nodes)}")
    else:
        print(f"{'nodes_mean':28s} -")
        print(f"{'nodes_max':28s} -")

    misses = []
    if args.llr_bound is not None and stats["llr_within_1lsb"] < args.llr_bound:
        misses.append(f"llr_within_1lsb {stats['llr_within_1lsb']:.6f} < {args.llr_bound}")
    if args.ml_bound is not None and stats["ml_match"] < args.ml_bound:
        misses.append(f"ml_match {stats['ml_match']:.6f} < {args.ml_bound}")
    if args.max_flagged is not None and flagged > args.max_flagged:
        misses.append(f"budget_exhausted {flagged} > {args.max_flagged}")
    if sign_errors or clip_errors:
        misses.append("sign or clip invariant broken")
    for miss in misses:
        print(f"FAIL {miss}")
    if misses:
        sys.exit(1)
    print("PASS")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Exhaustive max-log accuracy runs for the detector.")
    commands = parser.add_subparsers(dest="command", required=True)

    generate = commands.add_parser("gen", help="write a case file for one condition")
    generate.add_argument("--layers", type=int, required=True)
    generate.add_argument("--qam", default="16", help="one order, or one per layer (4,16,64,256)")
    generate.add_argument("--snr-db", type=float, required=True)
    generate.add_argument("--count", type=int, required=True)
    generate.add_argument("--seed", type=int, required=True)
    generate.add_argument("--group", type=int, default=64)
    generate.add_argument("--clip", type=int, default=model.CLIP_DEFAULT)
    generate.add_argument("--apri-sigma", type=float,
                          help="flag the job, with consistent Gaussian a-priori llrs of this sigma_A")
    generate.add_argument("--out", required=True)
    generate.set_defaults(run=command_generate)

    ref = commands.add_parser("ref", help="write the exhaustive model's results for a case file")
    ref.add_argument("--cases", required=True)
    ref.add_argument("--out", required=True)
    ref.set_defaults(run=command_reference)

    compare = commands.add_parser("compare", help="compare a results file against the exhaustive model")
    compare.add_argument("--cases", required=True)
    compare.add_argument("--results", required=True)
    compare.add_argument("--llr-bound", type=float, help="least fraction of LLRs within 1 LSB")
    compare.add_argument("--ml-bound", type=float, help="least fraction of elements equal to ML")
    compare.add_argument("--max-flagged", type=int, help="most budget-exhausted elements")
    compare.set_defaults(run=command_compare)

    args = parser.parse_args(argv)
    args.run(args)


if __name__ == "__main__":
    main()
