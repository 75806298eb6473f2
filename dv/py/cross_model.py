# Replay against the reference model on shared bags

import argparse
import os
import sys

import numpy as np

import ion_replay as rp
import test_replay as tr

SIZES = list(range(1, 20)) + [23, 24, 25, 31, 33, 64, 100, 257]


def make_bags(seed, count, q8_count, stim):
    pat = tr.Patterns(seed)
    bags = []

    # Random bags, some of arbitrary bits to reach subnormals, NaN payloads and infinities
    for k in range(count):
        n = SIZES[k % len(SIZES)]
        rows, weights = tr.random_bag(pat, n, 16, 0.0 if k % 4 else 0.03)
        if k % 5 == 0:
            rows = [[pat.rng.getrandbits(16) for _ in range(16)] for _ in range(n)]
        bags.append((k % 3, np.array(rows, dtype=np.uint16).reshape(n, 16),
                     np.array(weights, dtype=np.uint16)))

    # Random Q8 bags, with ordinary rows and any scale and bias patterns
    for k in range(q8_count):
        n = SIZES[k % len(SIZES)]
        dim = 16 if k % 7 else 80
        codes, scale, bias, weights = tr.random_q8_bag(pat, n, dim)
        rows = rp.Q8Rows(np.array(codes, dtype=np.uint8).reshape(n, dim), scale, bias)
        bags.append((k % 3, rows, np.array(weights, dtype=np.uint16)))

    # Every bag of the cancelling stimulus
    if stim:
        dump = rp.Dump(stim)
        for bag in dump.bags():
            _, rows, weights, reason = dump.bag_inputs(bag)
            if reason is None and len(bag.entries):
                bags.append((bag.job.mode, rows, weights))
    return bags


def write(args):
    bags = make_bags(args.seed, args.count, args.q8_count, args.stim)
    os.makedirs(args.dir, exist_ok=True)
    with open(os.path.join(args.dir, "bags.txt"), "w", encoding="ascii") as handle:
        for mode, rows, weights in bags:
            # A Q8 row lists its weight, scale, bias and codes
            if isinstance(rows, rp.Q8Rows):
                handle.write(f"qbag {mode} {rows.shape[0]} {rows.shape[1]}\n")
                for i in range(rows.shape[0]):
                    handle.write(f"{int(weights[i]):04x} {int(rows.scale[i]):08x} {int(rows.bias[i]):08x} "
                                 + " ".join(f"{int(q):02x}" for q in rows.codes[i]) + "\n")
                continue
            handle.write(f"bag {mode} {rows.shape[0]} {rows.shape[1]}\n")
            for i in range(rows.shape[0]):
                handle.write(f"{int(weights[i]):04x} " + " ".join(f"{int(x):04x}" for x in rows[i]) + "\n")
    with open(os.path.join(args.dir, "replay.txt"), "w", encoding="ascii") as handle:
        for k, (mode, rows, weights) in enumerate(bags):
            handle.write(" ".join(f"{int(x):08x}" for x in rp.bits(rp.pool_bag(mode, rows, weights))) + "\n")
            if (k + 1) % 500 == 0:
                print(f"cross_model: {k + 1} bags replayed")
    q8 = [r for _, r, _ in bags if isinstance(r, rp.Q8Rows)]
    print(f"cross_model: wrote {len(bags)} bags, {sum(r.shape[0] for _, r, _ in bags)} rows, to {args.dir}; "
          f"{len(q8)} Q8 bags of {sum(r.shape[0] for r in q8)} rows")
    return 0


def compare(args):
    try:
        with open(os.path.join(args.dir, "replay.txt"), encoding="ascii") as handle:
            replay = handle.read().split("\n")[:-1]
        with open(os.path.join(args.dir, "model.txt"), encoding="ascii") as handle:
            model = handle.read().split("\n")[:-1]
    except OSError as err:
        print(f"FAIL {err}")
        print("0 passed, 1 failed")
        return 1
    passed = failed = 0
    if len(model) != len(replay):
        print(f"FAIL the model pooled {len(model)} bags, the replay {len(replay)}")
        failed += 1
    for k, (want, got) in enumerate(zip(replay, model)):
        fields = got.split()
        words = want.split()
        if not fields or fields[0] != "result" or fields[1:] != words:
            failed += 1
            diff = [e for e in range(len(words)) if e + 1 >= len(fields) or fields[e + 1] != words[e]]
            if failed <= 10:
                shown = [(e, fields[e + 1] if e + 1 < len(fields) else "none", words[e]) for e in diff[:3]]
                print(f"FAIL bag {k}: {len(diff)} elements differ, (element, model, replay) {shown}")
        else:
            passed += 1
    print(f"cross_model: {passed} bags agree bit for bit, {failed} differ")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


def main():
    parser = argparse.ArgumentParser(description="Compare the replay with the reference model")
    sub = parser.add_subparsers(dest="command", required=True)
    w = sub.add_parser("write", help="write the bags and the replay's results")
    w.add_argument("--dir", required=True)
    w.add_argument("--seed", type=int, default=7)
    w.add_argument("--count", type=int, default=1500, help="random bags")
    w.add_argument("--q8-count", type=int, default=900, help="random Q8 bags")
    w.add_argument("--stim", help="stimulus file whose bags are added")
    c = sub.add_parser("compare", help="compare the model's results with the replay's")
    c.add_argument("--dir", required=True)
    args = parser.parse_args()
    rp.check_float_environment()
    return write(args) if args.command == "write" else compare(args)


if __name__ == "__main__":
    sys.exit(main())
