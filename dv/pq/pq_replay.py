# Independent replay of PQ retrieval engine jobs

import argparse
import sys

import ml_dtypes
import numpy as np

CANON_NAN = 0x7FC00000
ID_FAILED = 0xFFFFFFFF
NO_RESULTS = 0x23F
CENTROIDS = 256


def bf16(words):
    """bfloat16 bit patterns to float32 values."""
    return np.asarray(words, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float32)


def bits(values):
    """float32 values to bit patterns, with every NaN made canonical."""
    out = np.asarray(values, dtype=np.float32).view(np.uint32).copy()
    out[np.isnan(np.asarray(values, dtype=np.float32))] = CANON_NAN
    return out


def mul(a, b):
    """One rounding of the exact product of two bfloat16 values."""
    with np.errstate(over="ignore", invalid="ignore"):
        return (a.astype(np.float64) * b.astype(np.float64)).astype(np.float32)


def mul2(a, b):
    """One rounding of the exact value -2ab."""
    with np.errstate(over="ignore", invalid="ignore"):
        return (-2.0 * a.astype(np.float64) * b.astype(np.float64)).astype(np.float32)


def term(l2, q, c):
    """Element term of the lookup table."""
    if not l2:
        return mul(q, c)
    with np.errstate(over="ignore", invalid="ignore"):
        return mul(c, c) + mul2(q, c)


def pair(values):
    """Pairwise sum over the last axis in the fixed tree, in float32."""
    x = np.asarray(values, dtype=np.float32)
    with np.errstate(over="ignore", invalid="ignore"):
        while x.shape[-1] > 1:
            x = x[..., 0::2] + x[..., 1::2]
    return x[..., 0]


def lookup_table(l2, query, codebook, subs):
    """LUT[m][r] as float32, from D query words and 256 x D codebook words."""
    dim = query.shape[0]
    width = dim // subs
    terms = term(l2, bf16(query)[None, :], bf16(codebook))
    return pair(terms.reshape(CENTROIDS, subs, width)).T.copy()


def order_map(l2, score_bits):
    """Score bit patterns to the unsigned order values, smaller first."""
    s = np.asarray(score_bits, dtype=np.uint32).copy()
    s[s == 0x80000000] = 0
    if not l2:
        s ^= np.uint32(0x80000000)
    nan = ((s & 0x7F800000) == 0x7F800000) & ((s & 0x007FFFFF) != 0)
    out = np.where((s & 0x80000000) != 0, ~s, s | np.uint32(0x80000000)).astype(np.uint32)
    out[nan] = 0xFFFFFFFF
    return out


def replay_job(job):
    """Results of one job as (score bits, identifier) pairs, best first."""
    lut = lookup_table(job["l2"], job["query"], job["codebook"], job["subs"])
    keys = []
    scores = []
    ids = []
    for s, seg in enumerate(job["segs"]):
        n = seg["count"]
        if n == 0:
            continue
        codes = seg["codes"].reshape(n, job["subs"])
        values = lut[np.arange(job["subs"])[None, :], codes]
        score = bits(pair(values))
        pos = np.arange(n, dtype=np.uint64)
        key = (order_map(job["l2"], score).astype(np.uint64) << np.uint64(30)) | \
            (np.uint64(s) << np.uint64(24)) | pos
        keys.append(key)
        scores.append(score)
        if seg["id_array"]:
            ids.append(seg["ids"].astype(np.uint32))
        else:
            ids.append(((seg["id_base"] + pos) % (1 << 32)).astype(np.uint32))
    if not keys:
        return [], 0
    key = np.concatenate(keys)
    score = np.concatenate(scores)
    ident = np.concatenate(ids)
    order = np.argsort(key, kind="stable")[:job["k"]]
    return [(int(score[i]), int(ident[i])) for i in order], int(key.shape[0])


class Checker:
    def __init__(self):
        self.checks = 0
        self.errors = 0

    def check(self, ok, message):
        if ok:
            self.checks += 1
        else:
            self.errors += 1
            if self.errors <= 40:
                print("ERROR: " + message)


def compare_job(chk, job, label):
    """Compare the dumped results of one job with the replay."""
    want, items = replay_job(job)
    status = job["status"]
    name = "job %s (D %d M %d %s k %d, %d items)" % (
        job["name"], job["dim"], job["subs"], "l2" if job["l2"] else "ip", job["k"], items)
    if status & NO_RESULTS:
        chk.check(job["count"] == 0 and not job["res"],
                  "%s: status 0x%03x with %d results" % (name, status, job["count"]))
    else:
        chk.check(job["count"] == len(want),
                  "%s: %d results, the replay has %d" % (name, job["count"], len(want)))
        chk.check(len(job["res"]) == job["count"],
                  "%s: %d result lines for a count of %d" % (name, len(job["res"]), job["count"]))
        for rank, (score, ident) in enumerate(job["res"]):
            if rank >= len(want):
                break
            w_score, w_id = want[rank]
            if rank in job["idfail"]:
                w_id = ID_FAILED
            chk.check(score == w_score and ident == w_id,
                      "%s rank %d: %s score 0x%08x id 0x%08x, replay 0x%08x id 0x%08x" % (
                          name, rank, label, score, ident, w_score, w_id))
    for rank, (score, ident) in enumerate(job["model"]):
        ok = rank < len(want) and score == want[rank][0] and ident == want[rank][1]
        chk.check(ok, "%s rank %d: model score 0x%08x id 0x%08x differs from the replay" % (
            name, rank, score, ident))
    if job["model"]:
        chk.check(len(job["model"]) == len(want), "%s: the model has %d results, the replay %d" % (
            name, len(job["model"]), len(want)))
    return items


def read_dump(path, chk, label):
    """Replay every job of a dump as it is read."""
    queries = {}
    codebooks = {}
    job = None
    cb_key = None
    jobs = 0
    results = 0
    with open(path) as dump:
        for line in dump:
            f = line.split()
            if not f:
                continue
            kind = f[0]
            if kind == "query":
                queries[f[1]] = np.array([int(x, 16) for x in f[2:]], dtype=np.uint16)
            elif kind == "codebook":
                cb_key = f[1]
                codebooks[cb_key] = np.zeros((CENTROIDS, int(f[2])), dtype=np.uint16)
            elif kind == "row":
                codebooks[cb_key][int(f[1])] = [int(x, 16) for x in f[2:]]
            elif kind == "job":
                job = {
                    "name": f[1], "dim": int(f[2]), "subs": int(f[3]), "l2": int(f[4]),
                    "k": int(f[5]), "query": queries[f[7]], "codebook": codebooks[f[8]],
                    "status": int(f[9], 16), "count": int(f[10]), "segs": [], "res": [],
                    "model": [], "idfail": set(),
                }
            elif kind == "seg":
                job["segs"].append({"count": int(f[2]), "id_array": int(f[3]),
                                    "id_base": int(f[4], 16),
                                    "codes": np.zeros(0, dtype=np.uint8), "ids": None})
            elif kind == "codes":
                job["segs"][int(f[1])]["codes"] = np.frombuffer(bytes.fromhex(f[2]), dtype=np.uint8)
            elif kind == "ids":
                job["segs"][int(f[1])]["ids"] = np.array([int(x, 16) for x in f[2:]],
                                                        dtype=np.uint64)
            elif kind == "idfail":
                job["idfail"].add(int(f[1]))
            elif kind == "res":
                job["res"].append((int(f[2], 16), int(f[3], 16)))
            elif kind == "model":
                job["model"].append((int(f[2], 16), int(f[3], 16)))
            elif kind == "end":
                compare_job(chk, job, label)
                jobs += 1
                results += len(job["res"])
                if jobs % 20 == 0:
                    print("replayed %d jobs" % jobs)
                job = None
            elif kind == "skip":
                chk.check(int(f[2], 16) & 1 != 0,
                          "invalid job %s completed with status %s" % (f[1], f[2]))
            else:
                chk.check(False, "unparsed line: " + line.strip()[:80])
    chk.check(job is None, "the dump ends inside a job")
    return jobs, results


def selftest(chk):
    """The replay's steps against hand-computed cases."""
    def one(name, got, want):
        chk.check(int(got) == want, "%s: got 0x%08x, expected 0x%08x" % (name, int(got), want))

    def b(words):
        return bf16(np.array(words, dtype=np.uint16))

    print("checking products, terms and sums")
    one("mul 1.5*2^-75 * 2^-74", bits(mul(b([0x1A40]), b([0x1A80])))[0], 0x00000002)
    one("mul2 1.5*2^-75 * 2^-74", bits(mul2(b([0x1A40]), b([0x1A80])))[0], 0x80000003)
    one("term l2 1.5*2^-75, 2^-74", bits(term(1, b([0x1A40]), b([0x1A80])))[0], 0x80000001)
    one("mul tie down", bits(mul(b([0x1A20]), b([0x1B00])))[0], 0x00000002)
    one("mul2 tie case", bits(mul2(b([0x1A20]), b([0x1B00])))[0], 0x80000005)
    one("mul 2^64*2^64", bits(mul(b([0x5F80]), b([0x5F80])))[0], 0x7F800000)
    one("mul2 2^64*2^64", bits(mul2(b([0x5F80]), b([0x5F80])))[0], 0xFF800000)
    one("term l2 2^64", bits(term(1, b([0x5F80]), b([0x5F80])))[0], CANON_NAN)
    one("mul NaN", bits(mul(b([0xFFC0]), b([0x3F80])))[0], CANON_NAN)
    one("mul inf*0", bits(mul(b([0x7F80]), b([0x0000])))[0], CANON_NAN)
    one("mul +0*-1", bits(mul(b([0x0000]), b([0xBF80])))[0], 0x80000000)
    one("mul2 +0*1", bits(mul2(b([0x0000]), b([0x3F80])))[0], 0x80000000)
    one("term l2 0,0", bits(term(1, b([0]), b([0])))[0], 0x00000000)
    one("mul underflow", bits(mul(b([0x0001]), b([0x0001])))[0], 0x00000000)

    print("checking the pairwise tree")
    f32 = np.array([0x4B800000, 0x3F800000, 0x3F800000, 0xCB800000], dtype=np.uint32).view(np.float32)
    one("pair 4", bits(pair(f32)), 0x3F800000)
    neg0 = np.array([0x80000000] * 32, dtype=np.uint32).view(np.float32)
    one("pair 32 of -0", bits(pair(neg0)), 0x80000000)
    mixed = np.array([0x80000000, 0x00000000], dtype=np.uint32).view(np.float32)
    one("pair -0,+0", bits(pair(mixed)), 0x00000000)

    print("checking the order map")
    cases = [(1, 0x00000000, 0x80000000), (1, 0x80000000, 0x80000000),
             (1, 0x3F800000, 0xBF800000), (1, 0xBF800000, 0x407FFFFF),
             (1, CANON_NAN, 0xFFFFFFFF), (0, 0x3F800000, 0x407FFFFF),
             (0, 0x80000000, 0x7FFFFFFF), (0, 0xFFC00000, 0xFFFFFFFF),
             (0, 0x7F800000, 0x007FFFFF)]
    for l2, score, want in cases:
        one("map %d 0x%08x" % (l2, score), order_map(l2, np.array([score], dtype=np.uint32))[0], want)

    print("checking a ranked job")
    query = np.full(64, 0x3F80, dtype=np.uint16)
    codebook = np.zeros((CENTROIDS, 64), dtype=np.uint16)
    for r in range(254):
        codebook[r, 0] = int(np.float32(r).view(np.uint32) >> 16)
    codebook[254, :] = 0x8000
    codebook[255, 0] = 0x7FC0

    def seg(code0, rest, id_array, base, ids):
        codes = np.array([[c0] + [r] * 7 for c0, r in zip(code0, rest)], dtype=np.uint8).reshape(-1)
        return {"count": len(code0), "id_array": id_array, "id_base": base, "codes": codes,
                "ids": np.array(ids, dtype=np.uint64)}

    for l2, want in ((0, [(0x41100000, 0xFFFFFFFF), (0x41100000, 0x0), (0x41100000, 0x11),
                          (0x40E00000, 0x44), (0x40A00000, 0xFFFFFFFE), (0x3F800000, 0x1),
                          (0x80000000, 0x2), (0x0, 0x3), (0x0, 0x33), (CANON_NAN, 0x22)]),
                     (1, [(0xBF800000, 0x1), (0x0, 0x2), (0x0, 0x3), (0x0, 0x33),
                          (0x41700000, 0xFFFFFFFE), (0x420C0000, 0x44), (0x427C0000, 0xFFFFFFFF),
                          (0x427C0000, 0x0), (0x427C0000, 0x11), (CANON_NAN, 0x22)])):
        job = {"l2": l2, "subs": 8, "k": 10, "query": query, "codebook": codebook,
               "segs": [seg([5, 9, 9, 1, 254, 0], [0, 0, 0, 0, 254, 0], 0, 0xFFFFFFFE, []),
                        seg([9, 255, 0, 7], [0, 0, 0, 0], 1, 0, [0x11, 0x22, 0x33, 0x44])]}
        got, items = replay_job(job)
        chk.check(items == 10 and got == want, "ranked job of metric %d: %s" % (
            l2, " ".join("%08x/%08x" % g for g in got)))


def main():
    parser = argparse.ArgumentParser(description="Replay the PQ jobs of a dump bit for bit")
    parser.add_argument("dump", nargs="?", help="dump of a top-level test")
    parser.add_argument("--from-model", help="dump of the reference model alone")
    parser.add_argument("--selftest", action="store_true", help="check the replay's own steps")
    args = parser.parse_args()
    chk = Checker()

    if args.selftest:
        selftest(chk)
    else:
        path = args.from_model or args.dump
        label = "model" if args.from_model else "design"
        if not path:
            parser.error("give a dump")
        print("replaying %s" % path)
        try:
            jobs, results = read_dump(path, chk, label)
        except (OSError, KeyError, ValueError, IndexError, TypeError) as err:
            chk.check(False, "cannot replay %s: %s" % (path, err))
            jobs, results = 0, 0
        print("replayed %d jobs with %d results" % (jobs, results))
        chk.check(jobs > 0, "the dump holds no job")

    print("%d checks, %d errors" % (chk.checks, chk.errors))
    return 0 if chk.errors == 0 and chk.checks > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
