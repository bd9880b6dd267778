#!/usr/bin/env python3
"""Schedule the precoder inverse engine and write its micro-op table.

The engine has one complex multiplier, an accumulator and a register file of
complex slots. Every sum of the inverse is a job: a burst of terms issued on
consecutive cycles into the accumulator, whose last term carries the post
step (rounding shift, saturation, write back). We list-schedule the jobs
against the engine's pipeline latencies, then replay the table cycle by cycle
on random matrices and compare with a direct evaluation of the inverse.

  scripts/gen_pc_inv_ucode.py --out rtl/pc/bz_pc_inv_ucode.v [--check N]
"""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "dv", "model"))

from bzmodel.arith import bitlen, fl, norm, recip, rnd, sat  # noqa: E402

NUSR = 8

# Pipeline latencies, issue of a job's last term to the first issue that may
# read its result (see bz_pc_inv_eng.v)
LAT_WRITE = 7
LAT_PIVOT = 15
LAT_EXP = 7

# Post steps
POST_NONE = 0
POST_R12 = 1
POST_PIVOT = 2
POST_L = 3
POST_B = 4
POST_XD = 5
POST_AD = 6
POST_XO = 7

# Register file slots
ONE = 100
NSLOT = 101


def off(u, v):
    return 7 * u - u * (u - 1) // 2 + v - u - 1


def slot_bd(k):
    return k


def slot_bo(u, v):
    return 8 + off(u, v)


def slot_ls(u, v):
    return 36 + off(u, v)


def slot_ms(u, v):
    return 64 + off(u, v)


def slot_ym(k):
    return 92 + k


class Term:
    def __init__(self, a, b, conj_a=0, conj_b=0, neg=0, reads=()):
        self.a = a
        self.b = b
        self.conj_a = conj_a
        self.conj_b = conj_b
        self.neg = neg
        self.reads = list(reads)


class Job:
    def __init__(self, name, terms, post, dest=0, idx1=0, idx2=0, produces=None, needs=()):
        self.name = name
        self.terms = terms
        self.post = post
        self.dest = dest
        self.idx1 = idx1
        self.idx2 = idx2
        self.produces = produces
        # values needed by the post step at the last term
        self.needs = list(needs)
        self.first_grp = 0
        self.last_grp = 0
        self.start = None


def build_jobs():
    jobs = []
    for j in range(NUSR):
        terms = [Term(slot_bd(j), ONE, reads=[("B", j, j)])]
        for k in range(j):
            terms.append(Term(slot_bo(k, j), slot_ls(k, j), conj_b=1, neg=1,
                              reads=[("uu", j, k), ("l", j, k)]))
        jobs.append(Job(("D", j), terms, POST_PIVOT, idx1=j, produces=("ym", j)))
        for i in range(j + 1, NUSR):
            terms = [Term(slot_bo(j, i), ONE, conj_a=1, reads=[("B", j, i)])]
            for k in range(j):
                terms.append(Term(slot_bo(k, i), slot_ls(k, j), conj_b=1, neg=1,
                                  reads=[("uu", i, k), ("l", j, k)]))
            jobs.append(Job(("UU", i, j), terms, POST_R12, dest=slot_bo(j, i),
                            produces=("uu", i, j)))
            jobs.append(Job(("L", i, j), [Term(slot_bo(j, i), slot_ym(j),
                                               reads=[("uu", i, j), ("ym", j)])],
                            POST_L, dest=slot_ls(j, i), idx1=j, produces=("l", i, j),
                            needs=[("ym", j)]))
    for u in range(NUSR):
        for j in range(u + 1, NUSR):
            terms = []
            for k in range(u, j):
                if k == u:
                    terms.append(Term(ONE, slot_ls(k, j), neg=1, reads=[("l", j, k)]))
                else:
                    terms.append(Term(slot_ms(u, k), slot_ls(k, j), neg=1,
                                      reads=[("l", j, k), ("Mi", k, u)]))
            jobs.append(Job(("MI", j, u), terms, POST_R12, dest=slot_ms(u, j),
                            produces=("Mi", j, u)))
    for k in range(NUSR):
        for j in range(k + 1):
            if j == k:
                term = Term(ONE, slot_ym(k), reads=[("ym", k), ("E",)])
                dest = slot_bd(k)
            else:
                term = Term(slot_ms(j, k), slot_ym(k), reads=[("Mi", k, j), ("ym", k), ("E",)])
                dest = slot_bo(j, k)
            jobs.append(Job(("B", k, j), [term], POST_B, dest=dest, idx1=k,
                            produces=("b", k, j), needs=[("E",)]))
    xd = []
    for i in range(NUSR):
        terms = []
        for k in range(i, NUSR):
            if k == i:
                terms.append(Term(slot_bd(i), ONE, reads=[("b", i, i)]))
            else:
                terms.append(Term(slot_bo(i, k), slot_ms(i, k), conj_b=1,
                                  reads=[("Mi", k, i), ("b", k, i)]))
        job = Job(("XD", i), terms, POST_XD, idx1=i, produces=("Xd", i))
        xd.append(job)
        jobs.append(job)
    for i in range(NUSR):
        jobs.append(Job(("AD", i), [Term(ONE, ONE, reads=[("Xd", i), ("f",)])], POST_AD,
                        dest=slot_ym(i), idx1=i, needs=[("f",)], produces=("Am", i, i)))
    for i in range(NUSR):
        for j in range(i + 1, NUSR):
            terms = []
            for k in range(j, NUSR):
                bslot = slot_bd(j) if k == j else slot_bo(j, k)
                terms.append(Term(bslot, slot_ms(i, k), conj_b=1,
                                  reads=[("Mi", k, i), ("b", k, j)]))
            jobs.append(Job(("XO", i, j), terms, POST_XO, dest=slot_ls(i, j), idx1=i, idx2=j,
                            needs=[("f",)], produces=("Am", i, j)))
    return jobs, xd


def schedule(jobs, xd):
    """Greedy list schedule of contiguous bursts, ready jobs by height."""
    producer = {job.produces: job for job in jobs if job.produces}
    lat = {POST_R12: LAT_WRITE, POST_L: LAT_WRITE, POST_B: LAT_WRITE, POST_AD: LAT_WRITE,
           POST_XO: LAT_WRITE, POST_PIVOT: LAT_PIVOT, POST_XD: LAT_EXP}

    def deps(job):
        names = set()
        for term in job.terms:
            names.update(term.reads)
        names.update(job.needs)
        out = set()
        for name in names:
            if name[0] == "B":
                continue
            if name == ("E",):
                out.add(producer[("ym", NUSR - 1)])
                out.update(producer[("ym", j)] for j in range(NUSR))
            elif name == ("f",):
                out.update(xd)
            else:
                out.add(producer[name])
        return out

    dep = {id(job): deps(job) for job in jobs}
    height = {}

    def h(job):
        if id(job) in height:
            return height[id(job)]
        users = [other for other in jobs if job in dep[id(other)]]
        tail = len(job.terms) - 1 + lat[job.post]
        height[id(job)] = tail + max([h(u) for u in users], default=0)
        return height[id(job)]

    for job in jobs:
        h(job)

    ready = {}

    def value_ready(name):
        if name[0] == "B":
            return 0
        if name == ("E",):
            return max(ready.get(("ym", j), 10 ** 9) for j in range(NUSR))
        if name == ("f",):
            return ready.get(("f",), 10 ** 9)
        return ready.get(name, 10 ** 9)

    pending = list(jobs)
    t = 0
    order = []
    while pending:
        best = None
        for job in pending:
            if any(d.start is None for d in dep[id(job)]):
                continue
            n = len(job.terms)
            ok = all(value_ready(r) <= t + m for m, term in enumerate(job.terms) for r in term.reads)
            ok = ok and all(value_ready(r) <= t + n - 1 for r in job.needs)
            if ok and (best is None or height[id(job)] > height[id(best)]):
                best = job
        if best is None:
            t += 1
            continue
        best.start = t
        n = len(best.terms)
        last = t + n - 1
        if best.produces:
            ready[best.produces] = last + lat[best.post]
        if best.post == POST_XD and all(x.start is not None for x in xd):
            ready[("f",)] = max(x.start + len(x.terms) - 1 for x in xd) + LAT_EXP
        pending.remove(best)
        order.append(best)
        t += n
    xd_sorted = sorted(xd, key=lambda x: x.start)
    xd_sorted[0].first_grp = 1
    xd_sorted[-1].last_grp = 1
    return order


def table(order):
    ops = {}
    for job in order:
        for m, term in enumerate(job.terms):
            last = m == len(job.terms) - 1
            ops[job.start + m] = dict(
                a=term.a, b=term.b, conj_a=term.conj_a, conj_b=term.conj_b, neg=term.neg,
                first=int(m == 0), post=job.post if last else POST_NONE,
                dest=job.dest, idx1=job.idx1, idx2=job.idx2,
                grp_first=job.first_grp, grp_last=job.last_grp)
    end = max(job.start + len(job.terms) - 1 for job in order) + LAT_WRITE
    return ops, end


# Direct evaluation of the inverse, for the replay check

def equilibrate(cd, co, mask):
    act = [(mask >> u) & 1 for u in range(NUSR)]
    amax = max([cd[u] for u in range(NUSR) if act[u]], default=0)
    q = [min(7, fl(bitlen(amax) - bitlen(cd[u]), 1)) if act[u] else 0 for u in range(NUSR)]
    bd = [cd[u] << (2 * q[u]) for u in range(NUSR)]
    bo = {}
    for u in range(NUSR):
        for v in range(u + 1, NUSR):
            c = co[off(u, v)]
            bo[(u, v)] = (sat(c[0] << (q[u] + q[v]), 18), sat(c[1] << (q[u] + q[v]), 18))
    floor = max(1, fl(amax, 10))
    return act, q, bd, bo, floor


def reference(cd, co, s, mask):
    act, q, bd, bo, floor = equilibrate(cd, co, mask)

    def bfull(i, j):
        if i < j:
            return bo[(i, j)]
        c = bo[(j, i)]
        return (c[0], -c[1])

    uu = {}
    lo = {}
    ym = [0] * NUSR
    ye = [0] * NUSR
    clamps = 0
    for j in range(NUSR):
        acc = bd[j] << 12
        for k in range(j):
            a = uu[(j, k)]
            b = lo[(j, k)]
            acc -= a[0] * b[0] + a[1] * b[1]
        dt = rnd(acc, 12)
        if dt < floor and act[j]:
            clamps += 1
        d = min(max(dt, floor), (1 << 17) - 1)
        ym[j], ye[j] = recip(norm(d, 0))
        for i in range(j + 1, NUSR):
            b0 = bfull(i, j)
            ar = b0[0] << 12
            ai = b0[1] << 12
            for k in range(j):
                a = uu[(i, k)]
                c = lo[(j, k)]
                # a * conj(c)
                ar -= a[0] * c[0] + a[1] * c[1]
                ai -= a[1] * c[0] - a[0] * c[1]
            uu[(i, j)] = (sat(rnd(ar, 12), 18), sat(rnd(ai, 12), 18))
        for i in range(j + 1, NUSR):
            a = uu[(i, j)]
            sh = -ye[j] - 12
            lo[(i, j)] = (sat(rnd(a[0] * ym[j], sh), 18), sat(rnd(a[1] * ym[j], sh), 18))
    mi = {}
    for u in range(NUSR):
        mi[(u, u)] = (4096, 0)
        for j in range(u + 1, NUSR):
            ar = 0
            ai = 0
            for k in range(u, j):
                a = lo[(j, k)]
                b = mi[(k, u)]
                ar -= a[0] * b[0] - a[1] * b[1]
                ai -= a[0] * b[1] + a[1] * b[0]
            mi[(j, u)] = (sat(rnd(ar, 12), 18), sat(rnd(ai, 12), 18))
    e_max = max(ye)
    bb = {}
    for k in range(NUSR):
        for j in range(k + 1):
            sh = 17 + e_max - ye[k]
            m = mi[(k, j)]
            bb[(k, j)] = (sat(rnd(m[0] * ym[k], sh), 18), sat(rnd(m[1] * ym[k], sh), 18))
    y = {}
    for i in range(NUSR):
        for j in range(i, NUSR):
            xr = 0
            xi = 0
            for k in range(j, NUSR):
                a = mi[(k, i)]
                b = bb[(k, j)]
                # conj(a) * b
                xr += a[0] * b[0] + a[1] * b[1]
                xi += a[0] * b[1] - a[1] * b[0]
            if i == j:
                xi = 0
            y[(i, j)] = (xr << (q[i] + q[j]), xi << (q[i] + q[j]))
    ymax = max([y[(u, u)][0] for u in range(NUSR) if act[u]], default=0)
    f = max(0, bitlen(ymax) - 17)
    am = {}
    for i in range(NUSR):
        for j in range(i, NUSR):
            if act[i] and act[j]:
                am[(i, j)] = (sat(rnd(y[(i, j)][0], f), 18), sat(rnd(y[(i, j)][1], f), 18))
            else:
                am[(i, j)] = (0, 0)
    ea = s + 5 - e_max - f
    return am, ea, clamps


def shift_rnd_sat(x, sh):
    return sat(rnd(x, sh), 18)


def replay(ops, end, cd, co, s, mask):
    """Run the table with the engine's timing: reads at issue, writes land late."""
    act, q, bd, bo, floor = equilibrate(cd, co, mask)
    slots = [[(0, (0, 0))] for _ in range(NSLOT)]
    for k in range(NUSR):
        slots[slot_bd(k)] = [(0, (bd[k], 0))]
    for (u, v), val in bo.items():
        slots[slot_bo(u, v)] = [(0, val)]
    slots[ONE] = [(0, (4096, 0))]
    ye = [[(0, 0)] for _ in range(NUSR)]
    e_reg = [(0, 0)]
    f_reg = [(0, 0)]
    xd = [[(0, 0)] for _ in range(NUSR)]
    ymax = [0]
    clamps = 0

    def read(hist, t):
        val = hist[0][1]
        for when, v in hist:
            if when <= t:
                val = v
        return val

    acc = (0, 0)
    for t in range(end):
        op = ops.get(t)
        if op is None:
            continue
        a = read(slots[op["a"]], t)
        b = read(slots[op["b"]], t)
        if op["conj_a"]:
            a = (a[0], -a[1])
        if op["conj_b"]:
            b = (b[0], -b[1])
        p = (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])
        if op["neg"]:
            p = (-p[0], -p[1])
        acc = p if op["first"] else (acc[0] + p[0], acc[1] + p[1])
        post = op["post"]
        i1 = op["idx1"]
        i2 = op["idx2"]
        if post == POST_NONE:
            continue
        if post == POST_AD:
            acc = (read(xd[i1], t + 3), 0)
        if post == POST_R12:
            sh = 12
        elif post == POST_L:
            sh = -read(ye[i1], t) - 12
        elif post == POST_B:
            sh = 17 + read(e_reg, t) - read(ye[i1], t)
        elif post == POST_AD:
            sh = read(f_reg, t) - 2 * q[i1]
        elif post == POST_XO:
            sh = read(f_reg, t) - q[i1] - q[i2]
        else:
            sh = 12
        if post == POST_PIVOT:
            dt = shift_rnd_sat(acc[0], 12)
            if dt < floor and act[i1]:
                clamps += 1
            d = min(max(dt, floor), (1 << 17) - 1)
            m, e = recip(norm(d, 0))
            slots[slot_ym(i1)].append((t + LAT_PIVOT, (m, 0)))
            ye[i1].append((t + LAT_PIVOT, e))
            if i1 == 0:
                e_reg.append((t + LAT_PIVOT, e))
            else:
                e_reg.append((t + LAT_PIVOT, max(read(e_reg, t + LAT_PIVOT - 1), e)))
        elif post == POST_XD:
            xd[i1].append((t + 5, acc[0]))
            yv = acc[0] << (2 * q[i1])
            if op["grp_first"]:
                ymax[0] = 0
            if act[i1]:
                ymax[0] = max(ymax[0], yv)
            if op["grp_last"]:
                f_reg.append((t + LAT_EXP, max(0, bitlen(ymax[0]) - 17)))
        else:
            val = (shift_rnd_sat(acc[0], sh), shift_rnd_sat(acc[1], sh))
            slots[op["dest"]].append((t + LAT_WRITE, val))
    am = {}
    for i in range(NUSR):
        for j in range(i, NUSR):
            if i == j:
                v = (read(slots[slot_ym(i)], end)[0], 0)
            else:
                v = read(slots[slot_ls(i, j)], end)
            am[(i, j)] = v if act[i] and act[j] else (0, 0)
    e_max = read(e_reg, end)
    f = read(f_reg, end)
    return am, s + 5 - e_max - f, clamps


def random_case(rng):
    mask = rng.choice([0xFF, 0xFF, 0x7F, 0xF0, 0x01, 0xBD, rng.randrange(256)])
    gains = [rng.choice([1.0, 1.0, 0.1, 0.01, 1e-3]) for _ in range(NUSR)]
    h = [[(int(rng.gauss(0, 300 * gains[u])), int(rng.gauss(0, 300 * gains[u])))
          for u in range(NUSR)] for _ in range(64)]
    if rng.random() < 0.2:
        u0, u1 = rng.sample(range(NUSR), 2)
        for a in range(64):
            h[a][u1] = (h[a][u0][0] + rng.randint(-1, 1), h[a][u0][1] + rng.randint(-1, 1))
    for a in range(64):
        for u in range(NUSR):
            h[a][u] = (max(-2048, min(2047, h[a][u][0])), max(-2048, min(2047, h[a][u][1])))
    alpha = rng.choice([0, 0, 4, 1000, 100000, rng.randrange(1 << 24)])
    act = [(mask >> u) & 1 for u in range(NUSR)]
    c4d = [4 * sum(h[a][u][0] ** 2 + h[a][u][1] ** 2 for a in range(64)) + alpha for u in range(NUSR)]
    big = max([c4d[u] for u in range(NUSR) if act[u]], default=0)
    s = max(0, bitlen(big) - 17)
    cd = [min(rnd(c4d[u], s), (1 << 17) - 1) if act[u] else (1 << 17) - 1 for u in range(NUSR)]
    co = [None] * 28
    for u in range(NUSR):
        for v in range(u + 1, NUSR):
            re = 4 * sum(h[a][u][0] * h[a][v][0] + h[a][u][1] * h[a][v][1] for a in range(64))
            im = 4 * sum(h[a][u][1] * h[a][v][0] - h[a][u][0] * h[a][v][1] for a in range(64))
            if act[u] and act[v]:
                co[off(u, v)] = (sat(rnd(re, s), 18), sat(rnd(im, s), 18))
            else:
                co[off(u, v)] = (0, 0)
    return cd, co, s, mask


def port_a(slot):
    """Port A reads B diagonals, uu and b (slots 0 to 35) and Mi."""
    if slot == ONE:
        return 64
    if slot < 36:
        return slot
    assert 64 <= slot < 92, slot
    return slot - 28


def port_b(slot):
    """Port B reads l, the reciprocal mantissas and Mi."""
    if slot == ONE:
        return 64
    assert 36 <= slot < 100, slot
    if slot >= 92:
        return 28 + slot - 92
    if slot >= 64:
        return slot - 28
    return slot - 36


def render(ops, end):
    fields = [("a", 7), ("b", 7), ("conj_a", 1), ("conj_b", 1), ("neg", 1), ("first", 1),
              ("post", 3), ("dest", 7), ("idx1", 3), ("idx2", 3),
              ("grp_first", 1), ("grp_last", 1)]
    width = 1 + sum(w for _, w in fields)
    pc_w = max(1, (end - 1).bit_length())
    lines = [
        "// Generated by scripts/gen_pc_inv_ucode.py, do not edit",
        "// Micro-op table of the inverse engine, one entry per issue cycle, with the",
        "// operands as read-port codes (64 for the constant 4096):",
        "// {valid, " + ", ".join(name for name, _ in fields) + "}",
        "module bz_pc_inv_ucode (",
        f"    input  wire [{pc_w - 1:2d}:0] uc_pc,",
        f"    output wire [{pc_w - 1:2d}:0] uc_len,",
        f"    output reg  [{width - 1:2d}:0] uc_op",
        ");",
        "",
        "  // Cycles from the first issue until every result is written",
        f"  assign uc_len = {pc_w}'d{end};",
        "",
        "  always @(*) begin",
        "    case (uc_pc)",
    ]
    for t in range(end):
        op = ops.get(t)
        if op is None:
            continue
        word = 1
        coded = dict(op, a=port_a(op["a"]), b=port_b(op["b"]))
        for name, w in fields:
            word = (word << w) | (coded[name] & ((1 << w) - 1))
        lines.append(f"      {pc_w}'d{t}: uc_op = {width}'h{word:0{(width + 3) // 4}x};")
    lines += [
        f"      default: uc_op = {width}'h0;",
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines), width, pc_w


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--check", type=int, default=300, help="random matrices to replay")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    jobs, xd = build_jobs()
    order = schedule(jobs, xd)
    ops, end = table(order)
    issues = len(ops)

    rng = random.Random(args.seed)
    for n in range(args.check):
        cd, co, s, mask = random_case(rng)
        want = reference(cd, co, s, mask)
        got = replay(ops, end, cd, co, s, mask)
        if want != got:
            print(f"replay mismatch on case {n}", file=sys.stderr)
            for key in sorted(want[0]):
                if want[0][key] != got[0][key]:
                    print(key, want[0][key], got[0][key], file=sys.stderr)
            print(want[1:], got[1:], file=sys.stderr)
            return 1

    text, width, pc_w = render(ops, end)
    with open(args.out, "w") as fh:
        fh.write(text)
    print(f"{issues} issues, schedule length {end}, op width {width}, pc width {pc_w}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
