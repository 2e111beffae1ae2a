#!/usr/bin/env python3
"""Write solver test vectors with results from a bit-accurate model of doc/design/solve.rst."""

import argparse
import math
import pathlib
import sys

import numpy as np

NA = 8
NL = 4
SEED = [math.isqrt((1 << 37) // (2 * i + 1)) for i in range(64)]
RX_MRC, RX_MMSE, RX_IRC = 0, 1, 2
IRC_FLOOR_EXP = -30


def rnd(x, n):
    if n >= 1:
        return (x + (1 << (n - 1))) >> n
    return x << (-n)


def crnd(z, n):
    return (rnd(z[0], n), rnd(z[1], n))


def sat(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


def csat(z, w):
    return (sat(z[0], w), sat(z[1], w))


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def conj(a):
    return (a[0], -a[1])


def cneg(a):
    return (-a[0], -a[1])


def cadd(a, b):
    return (a[0] + b[0], a[1] + b[1])


def mag(values):
    return max([max(abs(v[0]), abs(v[1])) for v in values] + [0])


def aligned(terms, exps):
    """Aligned sum of complex terms, returned with its exponent."""
    top = max(exps)
    total = (0, 0)
    for term, exp in zip(terms, exps):
        total = cadd(total, crnd(term, top - exp))
    return total, top


def normalized(values, exps):
    """18-bit mantissas of a set of values with one shared exponent."""
    lengths = [exp + mag([value]).bit_length() for value, exp in zip(values, exps)
               if mag([value]) > 0]
    if not lengths:
        return [(0, 0)] * len(values), 0
    shared = max(lengths) - 17
    return [csat(crnd(value, shared - exp), 18) for value, exp in zip(values, exps)], shared


def rsq(d):
    b = d.bit_length()
    e = b - 1 if (b - 1) % 2 == 0 else b - 2
    x = min(rnd(d, e - 15), (1 << 17) - 1)
    y = SEED[x >> 11]
    for _ in range(2):
        s = rnd(y * y, 16)
        q = rnd(x * s, 15)
        t = min(max(3 * (1 << 16) - q, 0), (1 << 18) - 1)
        y = min(max(rnd(y * t, 17), 0), (1 << 17) - 1)
    return y, e // 2


def cholesky(m, n, exp):
    """Factor columns, their exponents and the rsq pairs, or None when the factor fails."""
    fac = [[(0, 0)] * n for _ in range(n)]
    col_exp = [0] * n
    recips = [None] * n
    for j in range(n):
        part = {}
        for i in range(j, n):
            acc = m[i][j]
            for k in range(j):
                prod = crnd(cmul(fac[i][k], conj(fac[j][k])), exp - 2 * col_exp[k])
                acc = (acc[0] - prod[0], acc[1] - prod[1])
            part[i] = acc
        d = part[j][0]
        if not (d >= (1 << 12) and d * (1 << 14) >= m[j][j][0]):
            return None
        y, h = rsq(d)
        recips[j] = (y, h)
        shift = max(0, mag(part.values()).bit_length() - 17)
        rows = list(range(j, n))
        scaled = [csat(crnd(part[i], shift), 18) for i in rows]
        products = [(p[0] * y, p[1] * y) for p in scaled]
        column, col_exp[j] = normalized(products, [shift - 16 - h + exp // 2] * len(rows))
        if col_exp[j] > exp // 2:
            return None
        for i, value in zip(rows, column):
            fac[i][j] = value
    return fac, col_exp, recips


def tri_inverse(fac, col_exp, recips, n, exp):
    """Rows of the inverse of a factor and their exponents."""
    inv = [[(0, 0)] * n for _ in range(n)]
    row_exp = [0] * n
    for i in range(n):
        y, h = recips[i]
        values, exps = [], []
        for j in range(i):
            ks = range(j, i)
            total, top = aligned([cmul(fac[i][k], inv[k][j]) for k in ks],
                                 [col_exp[k] + row_exp[k] for k in ks])
            values.append(cneg(total))
            exps.append(top)
        values.append((1, 0))
        exps.append(0)
        row, shared = normalized(values, exps)
        for j in range(i + 1):
            inv[i][j] = csat(crnd((row[j][0] * y, row[j][1] * y), 17), 18)
        row_exp[i] = shared + 1 - h - exp // 2
    return inv, row_exp


def nv_fields(value, ev):
    if value == 0:
        return 0, 0, False
    s = value.bit_length() - 16
    m = rnd(value, s)
    if m == 1 << 16:
        m = 1 << 15
        s += 1
    e = ev + s
    if e > 63:
        return 65535, 63, True
    if e < -64:
        return 0, 0, False
    return m, e, False


def cov_index(i, j):
    return 8 * i - i * (i - 1) // 2 + (j - i)


def irc_loading(seg, nm, ne):
    """Frame exponent and the loading of passes 0 and 1 before the 2^40 limit."""
    frame = seg["ec"] if any(v != (0, 0) for v in seg["cov"]) else ne - 4
    return frame, [max(rnd(nm, frame - ne + 4), rnd(1, frame - IRC_FLOOR_EXP)),
                   max(rnd(nm, frame - ne - 3), rnd(1, frame - IRC_FLOOR_EXP - 7))]


def loaded_covariance(seg, cand, mode, nm, ne):
    """Rn and eR of pass 0 or 1, or None when no diagonal is found."""
    if mode == RX_IRC:
        x = seg["cov"]
        frame, loads = irc_loading(seg, nm, ne)
        c = [[None] * NA for _ in range(NA)]
        for i in range(NA):
            for j in range(NA):
                if i < j:
                    c[i][j] = x[cov_index(i, j)]
                elif i > j:
                    c[i][j] = conj(x[cov_index(j, i)])
                else:
                    c[i][j] = (max(x[cov_index(i, i)][0], 0), 0)
        load = min(loads[cand], 1 << 40)
    else:
        frame = ne
        c = [[(nm if i == j else 0, 0) for j in range(NA)] for i in range(NA)]
        load = 0 if cand == 0 else 8 * nm
    rp = [[(c[i][j][0] + (load if i == j else 0), c[i][j][1]) for j in range(NA)]
          for i in range(NA)]
    q = max(rp[i][i][0] for i in range(NA)).bit_length()
    if q == 0:
        return None
    shift = q - 32 if (frame + q) % 2 == 0 else q - 31
    return [[csat(crnd(rp[i][j], shift), 36) for j in range(NA)] for i in range(NA)], frame + shift


def candidate(seg, cand, mode, hn, ch_exp, nm, ne, valid):
    """Solve one candidate, return None when it fails."""
    mrc = cand == "mrc"

    # Covariance inverse factor, or the identity of the MRC candidate
    if mrc:
        kr = [[((1 << 16) if i == j else 0, 0) for j in range(NA)] for i in range(NA)]
        kr_exp = [-16] * NA
    else:
        loaded = loaded_covariance(seg, cand, mode, nm, ne)
        if loaded is None:
            return None
        rn, er = loaded
        factor = cholesky(rn, NA, er)
        if factor is None:
            return None
        kr, kr_exp = tri_inverse(*factor, NA, er)

    # Whitened channel
    a_raw, a_exp = [], []
    for a in range(NA):
        for l in range(NL):
            acc = (0, 0)
            for k in range(a + 1):
                acc = cadd(acc, cmul(kr[a][k], hn[k][l]))
            a_raw.append(acc)
            a_exp.append(kr_exp[a] + ch_exp)
    e_a = [0] * NL
    an = [[None] * NL for _ in range(NA)]
    for l in range(NL):
        values = [a_raw[NL * a + l] for a in range(NA)]
        exps = [a_exp[NL * a + l] for a in range(NA)]
        col, e_a[l] = normalized(values, exps)
        if not mrc and (e_a[l] < -16 or all(v == (0, 0) for v in values)):
            e_a[l] = -16
            col = [csat(crnd(v, -16 - x), 18) for v, x in zip(values, exps)]
        for a in range(NA):
            an[a][l] = col[a]

    # Gram matrix plus identity, or its diagonal
    gram = [[(0, 0)] * NL for _ in range(NL)]
    for l in range(NL):
        for m in range(NL):
            acc = (0, 0)
            for a in range(NA):
                acc = cadd(acc, cmul(conj(an[a][l]), an[a][m]))
            gram[l][m] = acc
    b_g = max(gram[l][l][0] for l in range(NL) if valid[l]).bit_length()
    if mrc:
        top = b_g
    else:
        top = max(b_g, 33)
    e_m = top - 32 if top % 2 == 0 else top - 31
    if mrc:
        mn = [[(sat(rnd(gram[l][l][0], e_m), 36), 0) if l == m else (0, 0)
               for m in range(NL)] for l in range(NL)]
    else:
        one = [rnd(1, e_m + 2 * e_a[l]) for l in range(NL)]
        mn = [[csat((rnd(gram[l][m][0], e_m) + (one[l] if l == m else 0),
                     rnd(gram[l][m][1], e_m)), 36) for m in range(NL)]
              for l in range(NL)]
    dead = [mrc and valid[l] and mn[l][l][0] < (1 << 12) for l in range(NL)]
    for l in range(NL):
        if not valid[l] or dead[l]:
            for m in range(NL):
                mn[l][m] = (0, 0)
                mn[m][l] = (0, 0)
            mn[l][l] = (1 << 31, 0)
    factor = cholesky(mn, NL, e_m)
    if factor is None:
        if mrc:
            raise AssertionError("a pivot of the MRC candidate failed")
        return None
    km, km_exp = tri_inverse(*factor, NL, e_m)

    # Z = An^H Kr
    z_raw, z_exp = [], []
    for l in range(NL):
        for a in range(NA):
            rows = range(a, NA)
            total, exp = aligned([cmul(conj(an[i][l]), kr[i][a]) for i in rows],
                                 [kr_exp[i] for i in rows])
            z_raw.append(total)
            z_exp.append(exp)
    flat, e_z = normalized(z_raw, z_exp)
    zn = [flat[NA * l:NA * l + NA] for l in range(NL)]

    # V = Km Zn
    v_raw, v_exp = [], []
    for l in range(NL):
        for a in range(NA):
            acc = (0, 0)
            for k in range(l + 1):
                acc = cadd(acc, cmul(km[l][k], zn[k][a]))
            v_raw.append(acc)
            v_exp.append(km_exp[l] + e_z)
    flat, e_v = normalized(v_raw, v_exp)
    vn = [flat[NA * l:NA * l + NA] for l in range(NL)]

    # U = Km^H Vn
    u = [[None] * NA for _ in range(NL)]
    u_exp = [[None] * NA for _ in range(NL)]
    for l in range(NL):
        for a in range(NA):
            ks = range(l, NL)
            u[l][a], u_exp[l][a] = aligned([cmul(conj(km[k][l]), vn[k][a]) for k in ks],
                                           [km_exp[k] + e_v - e_a[l] for k in ks])

    # Weights with one exponent a layer
    live = [valid[l] and not dead[l] for l in range(NL)]
    w = [[(0, 0)] * NA for _ in range(NL)]
    e_w = [0] * NL
    saturated = False
    for l in range(NL):
        lengths = [u_exp[l][a] + mag([u[l][a]]).bit_length() for a in range(NA)
                   if mag([u[l][a]]) > 0]
        if not live[l] or not lengths:
            continue
        e_w[l] = max(lengths) - 14
        if e_w[l] > 63:
            e_w[l] = 63
            saturated = True
        e_w[l] = max(e_w[l], -64)
        for a in range(NA):
            r = crnd(u[l][a], e_w[l] - u_exp[l][a])
            w[l][a] = csat(r, 16)
            saturated |= w[l][a] != r

    # Post-equalization noise of each layer
    nv = [(0, 0)] * NL
    for l in range(NL):
        if not valid[l]:
            continue
        if dead[l]:
            nv[l] = (65535, 63)
            continue
        ks = range(l, NL)
        total, f_s = aligned([(km[k][l][0] ** 2 + km[k][l][1] ** 2, 0) for k in ks],
                             [2 * km_exp[k] - 2 * e_a[l] for k in ks])
        s_nv = total[0]
        if mrc:
            s1 = max(0, s_nv.bit_length() - 17)
            value = rnd(s_nv, s1) * nm
            ev = f_s + s1 + ne
        else:
            value = s_nv
            ev = f_s
        m, e, s = nv_fields(value, ev)
        nv[l] = (m, e)
        saturated |= s
    return dict(w=w, w_exp=e_w, nv=nv, dead=dead, sat=saturated)


def solve(seg, en_irc):
    """Weight record fields of one segment record."""
    valid = [bool(seg["valid"] >> l & 1) for l in range(NL)]
    modes = [seg["modes"][l] for l in range(NL) if valid[l]]
    if RX_IRC in modes and en_irc:
        mode = RX_IRC
    elif RX_MMSE in modes or RX_IRC in modes:
        mode = RX_MMSE
    else:
        mode = RX_MRC
    empty = dict(w=[[(0, 0)] * NA for _ in range(NL)], w_exp=[0] * NL, nv=[(0, 0)] * NL,
                 fallback=[False] * NL, sat=False, used=None)
    if not any(valid):
        return empty
    h = seg["h"]
    hm = mag([h[l][a] for a in range(NA) for l in range(NL) if valid[l]])
    s_h = 15 - hm.bit_length() if hm > 0 and 15 - hm.bit_length() > 0 else 0
    hn = [[(h[l][a][0] << s_h, h[l][a][1] << s_h) if valid[l] else (0, 0) for l in range(NL)]
          for a in range(NA)]
    ch_exp = seg["eh"] - s_h
    nm, ne = seg["nm"], seg["ne"]
    floor = 2 * ch_exp - 10
    if nm == 0 or (floor - ne > 0 and nm.bit_length() <= floor - ne):
        nm, ne = 1, floor
    load_limit = mode == RX_IRC and max(irc_loading(seg, nm, ne)[1]) > 1 << 40
    if mode == RX_MRC:
        res = candidate(seg, "mrc", mode, hn, ch_exp, nm, ne, valid)
        res["fallback"] = res["dead"]
        res["used"] = "mrc"
        return res
    for cand in (0, 1):
        res = candidate(seg, cand, mode, hn, ch_exp, nm, ne, valid)
        if res is not None:
            res["fallback"] = [False] * NL
            res["used"] = cand
            res["load_limit"] = load_limit
            return res
    res = candidate(seg, "mrc", mode, hn, ch_exp, nm, ne, valid)
    res["fallback"] = valid
    res["used"] = "mrc"
    res["load_limit"] = load_limit
    return res


def double_cholesky(m):
    """Relative pivots (over their own diagonal and over the largest diagonal), or None."""
    n = m.shape[0]
    fac = np.zeros((n, n), complex)
    largest = max(m[i, i].real for i in range(n))
    own, full = [], []
    for j in range(n):
        d = m[j, j].real - np.sum(np.abs(fac[j, :j]) ** 2)
        if m[j, j].real <= 0 or d <= 0:
            return None
        own.append(d / m[j, j].real)
        full.append(d / largest)
        fac[j, j] = np.sqrt(d)
        for i in range(j + 1, n):
            fac[i, j] = (m[i, j] - np.dot(fac[i, :j], fac[j, :j].conj())) / fac[j, j]
    return min(own), min(full)


def double_noise(seg):
    """Noise variance with the noise floor, in double precision."""
    valid = [bool(seg["valid"] >> l & 1) for l in range(NL)]
    hm = mag([seg["h"][l][a] for a in range(NA) for l in range(NL) if valid[l]])
    s_h = max(0, 15 - hm.bit_length()) if hm > 0 else 0
    return max(seg["nm"] * 2.0 ** seg["ne"], 2.0 ** (2 * (seg["eh"] - s_h) - 10))


def double_solve(seg, cand, mode):
    """Weights, nv and the smallest pivots of one candidate in double precision, or None."""
    valid = np.array([bool(seg["valid"] >> l & 1) for l in range(NL)])
    h = np.array([[complex(*seg["h"][l][a]) for l in range(NL)] for a in range(NA)])
    h = h * valid[None, :] * 2.0 ** seg["eh"]
    noise = double_noise(seg)
    w = np.zeros((NL, NA), complex)
    nv = np.zeros(NL)
    if cand == "mrc":
        energy = np.sum(np.abs(h) ** 2, axis=0)
        for l in range(NL):
            if valid[l] and energy[l] > 0:
                w[l] = h[:, l].conj() / energy[l]
                nv[l] = noise / energy[l]
        return dict(w=w, nv=nv, pmin=1.0, pabs=1.0, energy=np.ones(NL))
    if mode == RX_IRC:
        r = np.zeros((NA, NA), complex)
        for i in range(NA):
            for j in range(i, NA):
                r[i, j] = complex(*seg["cov"][cov_index(i, j)]) * 2.0 ** seg["ec"]
                r[j, i] = np.conj(r[i, j])
            r[i, i] = max(r[i, i].real, 0.0)
        load = max(noise * (2.0 ** -4 if cand == 0 else 8.0),
                   2.0 ** (IRC_FLOOR_EXP + (0 if cand == 0 else 7)))
    else:
        r = noise * np.eye(NA, dtype=complex)
        load = 0.0 if cand == 0 else 8.0 * noise
    r = r + load * np.eye(NA)
    pivots = double_cholesky(r)
    if pivots is None:
        return None
    whitened = np.linalg.solve(r, h[:, valid])
    energy = np.ones(NL)
    energy[valid] = np.real(np.diag(h[:, valid].conj().T @ whitened))
    gram = h[:, valid].conj().T @ whitened + np.eye(int(valid.sum()))
    gram_pivots = double_cholesky(gram)
    if gram_pivots is None:
        return None
    inverse = np.linalg.inv(gram)
    w[valid] = inverse @ whitened.conj().T
    nv[valid] = inverse.diagonal().real
    return dict(w=w, nv=nv, energy=energy, pmin=min(pivots[0], gram_pivots[0]),
                pabs=min(pivots[1], gram_pivots[1]))


def segment_mode(seg, en_irc):
    valid = [bool(seg["valid"] >> l & 1) for l in range(NL)]
    modes = [seg["modes"][l] for l in range(NL) if valid[l]]
    if RX_IRC in modes and en_irc:
        return RX_IRC
    if RX_MMSE in modes or RX_IRC in modes:
        return RX_MMSE
    return RX_MRC


def compare(res, ref, skip):
    """Largest row error over its own row norm, and the worst nv error in dB."""
    rows = [l for l in range(NL) if np.any(ref["w"][l] != 0) and not skip[l]]
    norms = {l: np.linalg.norm(ref["w"][l]) for l in rows}
    largest = max(norms.values(), default=0.0)
    w_err, nv_err = 0.0, 0.0
    for l in rows:
        got = np.array([complex(*value) for value in res["w"][l]]) * 2.0 ** res["w_exp"][l]
        # A layer below unit whitened energy keeps the absolute resolution of
        # the floor of its An exponent
        scale = norms[l] * max(1.0, 1.0 / math.sqrt(max(ref["energy"][l], 1e-300)))
        w_err = max(w_err, np.linalg.norm(got - ref["w"][l]) / scale)
        if norms[l] >= largest * 2.0 ** -6 and ref["nv"][l] > 0:
            mant, exp = res["nv"][l]
            nv_err = max(nv_err, abs(10 * math.log10(mant * 2.0 ** exp / ref["nv"][l]))
                         if mant > 0 else math.inf)
    return w_err, nv_err


def out_of_range(seg, mode, res):
    """Whether a limit of the page acts that the double solve does not model."""
    if res["sat"] or any(e in (63, -64) for e in res["w_exp"]):
        return True
    if max(abs(seg["eh"]), abs(seg["ne"])) > 55:
        return True
    return res.get("load_limit", False)


REL_PIVOT = 2.0 ** -14
UNRESOLVED = 2.0 ** -16


def check_segment(seg, en_irc, stats):
    """Check the bit-accurate result of one segment against the double solve."""
    mode = segment_mode(seg, en_irc)
    res = solve(seg, en_irc)
    if res["used"] is None:
        return []
    if out_of_range(seg, mode, res):
        stats["range"] += 1
        return []
    errors = []
    refs = {}
    if mode != RX_MRC:
        for cand in (0, 1):
            refs[cand] = double_solve(seg, cand, mode)
            if refs[cand] is not None and refs[cand]["pabs"] < UNRESOLVED:
                stats["unresolved"] += 1
                return []

        # Selection against the double pivots, outside a factor of four of the threshold
        for cand in (0, 1):
            ref = refs[cand]
            clear_pass = ref is not None and ref["pmin"] >= 4 * REL_PIVOT
            clear_fail = ref is None or ref["pmin"] < REL_PIVOT / 4
            chosen = res["used"] == cand
            if clear_pass and not chosen:
                errors.append(f"candidate {res['used']} used although double pass {cand} has "
                              f"pivot {ref['pmin']:.3g}")
            if clear_fail and chosen:
                errors.append(f"pass {cand} used although its double pivot is "
                              f"{0.0 if ref is None else ref['pmin']:.3g}")
            if chosen or clear_pass:
                break
    if res["used"] == "mrc":
        ref = double_solve(seg, "mrc", mode)
    else:
        ref = refs[res["used"]]
    stats["used"][str(res["used"])] += 1
    w_err, nv_err = compare(res, ref, res["dead"])
    pmin = ref["pmin"]
    if pmin >= 2.0 ** -10:
        bound = 2.0 ** -12 / pmin
        stats["worst"] = max(stats["worst"], w_err / bound)
        if w_err > bound:
            errors.append(f"weight error {w_err:.3g} above {bound:.3g} (pmin {pmin:.3g})")
    else:
        stats["selection_only"] += 1
    if pmin >= 2.0 ** -8:
        stats["worst_nv"] = max(stats["worst_nv"], nv_err)
        if nv_err > 0.1:
            errors.append(f"nv error {nv_err:.3g} dB (pmin {pmin:.3g})")
    stats["compared"] += 1
    return errors


def check_model(count, seed, en_irc):
    """Hold the bit-accurate model to the page's double-precision bounds on random segments."""
    rng = np.random.default_rng(seed)
    stats = dict(range=0, unresolved=0, selection_only=0, compared=0, worst=0.0, worst_nv=0.0,
                 used={"0": 0, "1": 0, "mrc": 0})
    failures = 0
    for index in range(count):
        kind = CHECK_KINDS[index % len(CHECK_KINDS)]
        seg = make_segment(rng, kind)
        for error in check_segment(seg, en_irc, stats):
            failures += 1
            if failures <= 20:
                print(f"solve_vectors: check segment {index} ({kind}): {error}", flush=True)
        if (index + 1) % 200 == 0:
            print(f"solve_vectors: checked {index + 1} of {count} segments", flush=True)
    print(f"solve_vectors: {stats['compared']} compared with the double solve "
          f"(by candidate {stats['used']}), {stats['selection_only']} below pmin 2^-10, "
          f"{stats['range']} out of range, {stats['unresolved']} with a pivot below 2^-16")
    print(f"solve_vectors: worst weight error {stats['worst']:.3f} of its bound, "
          f"worst nv error {stats['worst_nv']:.4f} dB")
    return failures


def quantize(values, bits):
    peak = np.max(np.abs(np.concatenate([values.real.ravel(), values.imag.ravel()])))
    if peak == 0:
        return np.zeros(values.shape, dtype=complex), 0
    exp = int(np.ceil(np.log2(peak / (2 ** (bits - 1) - 1))))
    return np.round(values / 2.0 ** exp), exp


def make_segment(rng, kind):
    """Draw one segment record of the given kind."""
    layers = int(rng.integers(2 if kind == "weak" else 1, NL + 1))
    valid = 0
    for l in rng.permutation(NL)[:layers]:
        valid |= 1 << int(l)
    modes = [int(rng.integers(0, 3))] * NL
    if kind == "mixed":
        modes = [int(rng.integers(0, 4)) for _ in range(NL)]
    snr = float(rng.uniform(-5, 40))
    inr = float(rng.uniform(0, 45))
    interferers = int(rng.integers(0, 4))
    h = (rng.normal(size=(NA, NL)) + 1j * rng.normal(size=(NA, NL))) / np.sqrt(2)
    if kind in ("retry", "fallback") and layers >= 2:
        first, second = [l for l in range(NL) if valid >> l & 1][:2]
        h[:, second] = h[:, first] * np.exp(1j * rng.uniform(0, 2 * np.pi))
        h[:, second] += 10.0 ** float(rng.uniform(-5, -2)) * (rng.normal(size=NA)
                                                           + 1j * rng.normal(size=NA))
        snr = float(rng.uniform(30, 45)) if kind == "retry" else float(rng.uniform(45, 70))
        if modes[0] == RX_MRC:
            modes = [RX_MMSE] * NL
    if kind == "weak":
        # Layers up to 40 dB weaker than the first, one nearly collinear with it
        first, second = [l for l in range(NL) if valid >> l & 1][:2]
        rho = float(rng.uniform(0.9, 0.995))
        h[:, second] = (rho * h[:, first] * np.exp(1j * rng.uniform(0, 2 * np.pi))
                        + np.sqrt(1 - rho ** 2) * h[:, second])
        for l in range(NL):
            if l != first:
                h[:, l] *= 10.0 ** (-float(rng.uniform(0, 40)) / 20)
        snr = float(rng.uniform(40, 70))
        interferers = 0
        if modes[0] == RX_MRC:
            modes = [RX_MMSE] * NL
    scale = 2.0 ** float(rng.uniform(-40, 40))
    h *= scale
    noise = scale ** 2 * 10 ** (-snr / 10)
    cov = noise * np.eye(NA, dtype=complex)
    for _ in range(interferers):
        vec = (rng.normal(size=NA) + 1j * rng.normal(size=NA)) / np.sqrt(2)
        cov += noise * 10 ** (inr / 10) * np.outer(vec, vec.conj())
    if kind == "singular":
        cov = np.zeros((NA, NA), dtype=complex)
        vec = rng.normal(size=NA) + 1j * rng.normal(size=NA)
        cov += noise * np.outer(vec, vec.conj())
        noise = 0.0 if rng.integers(0, 2) else noise
    if kind == "nonpsd":
        cov += noise * 4 * (rng.normal(size=(NA, NA)) + 1j * rng.normal(size=(NA, NA)))
    if kind == "zero_cov":
        cov = np.zeros((NA, NA), dtype=complex)
        modes = [RX_IRC] * NL
    if kind == "rounding":
        # Noiseless input with nearly collinear layers, whose covariance sums
        # hold the rounding of a few REs of the 16-bit input
        if layers >= 2:
            first, second = [l for l in range(NL) if valid >> l & 1][:2]
            rho = float(rng.uniform(0.99, 0.999))
            h[:, second] = (rho * h[:, first] * np.exp(1j * rng.uniform(0, 2 * np.pi))
                            + np.sqrt(1 - rho ** 2) * h[:, second])
        h *= 2.0 ** float(rng.uniform(-5, -2)) / np.max(np.abs(h))
        cov = np.zeros((NA, NA), dtype=complex)
        for _ in range(int(rng.integers(1, 3))):
            step = (rng.uniform(-1, 1, NA) + 1j * rng.uniform(-1, 1, NA)) * 2.0 ** -15
            cov += np.outer(step, step.conj()) / 2
        noise = np.trace(cov).real / (2 * NA)
        modes = [RX_IRC] * NL
    hq, eh = quantize(h.T, 16)
    upper = np.array([cov[i, j] for i in range(NA) for j in range(i, NA)])
    covq, ec = quantize(upper, 24)
    for i in range(NA):
        covq[cov_index(i, i)] = covq[cov_index(i, i)].real
    if noise > 0:
        ne = int(np.floor(np.log2(noise))) - 15
        nm = int(min(65535, round(noise / 2.0 ** ne)))
    else:
        ne, nm = int(rng.integers(-64, 64)), 0
    if kind == "zero_channel":
        dead = int(rng.integers(0, NL))
        hq[dead, :] = 0
    if kind == "extreme":
        eh = int(rng.choice([-64, -50, 50, 63]))
        ne = int(rng.choice([-64, -40, 40, 63]))
        ec = int(rng.choice([-64, 0, 63]))
    clip = lambda value: max(-64, min(63, value))
    return dict(modes=modes, valid=valid, eh=clip(eh), nm=nm, ne=clip(ne), ec=clip(ec),
                h=[[(int(hq[l, a].real), int(hq[l, a].imag)) for a in range(NA)]
                   for l in range(NL)],
                cov=[(int(v.real), int(v.imag)) for v in covq])


CHECK_KINDS = ["random", "random", "mixed", "retry", "fallback", "singular", "nonpsd",
               "zero_channel", "zero_cov", "weak", "rounding"]
KINDS = ["random"] * 10 + ["mixed"] * 2 + ["retry"] * 2 + ["fallback", "singular", "nonpsd",
                                                            "zero_channel", "zero_cov",
                                                            "extreme", "weak", "rounding"]


def vector_lines(count, seed, en_irc):
    """Lines of the vector file and the number of segments by candidate."""
    rng = np.random.default_rng(seed)
    used = {}
    lines = []
    for index in range(count):
        kind = KINDS[index % len(KINDS)]
        seg = make_segment(rng, kind)
        res = solve(seg, en_irc)
        used[str(res["used"])] = used.get(str(res["used"]), 0) + 1
        fields = list(seg["modes"]) + [seg["valid"], seg["eh"], seg["nm"], seg["ne"], seg["ec"]]
        for l in range(NL):
            for a in range(NA):
                fields += list(seg["h"][l][a])
        for value in seg["cov"]:
            fields += list(value)
        fallback = sum(1 << l for l in range(NL) if res["fallback"][l])
        fields += [fallback] + res["w_exp"]
        for l in range(NL):
            for a in range(NA):
                fields += list(res["w"][l][a])
        fields += [res["nv"][l][0] for l in range(NL)] + [res["nv"][l][1] for l in range(NL)]
        fields += [int(res["sat"])]
        lines.append(" ".join(str(f) for f in fields))
        if (index + 1) % 100 == 0:
            print(f"solve_vectors: {index + 1} of {count} segments", flush=True)
    return lines, used


def main():
    parser = argparse.ArgumentParser(
        description=__doc__,
        epilog="The unit test reads dv/tests/cases/solve/vectors_default.txt, made with "
        "--count 380 --seed 1, and vectors_reduced.txt, made with --count 190 --seed 2 "
        "--en-irc 0.")
    parser.add_argument("--out", help="write the vector file")
    parser.add_argument("--verify", help="fail unless this vector file is what the model gives")
    parser.add_argument("--count", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--en-irc", type=int, default=1)
    parser.add_argument("--check", type=int, default=0,
                        help="random segments to compare with the double-precision solve")
    parser.add_argument("--check-seed", type=int, default=1)
    args = parser.parse_args()
    if not (args.out or args.verify or args.check):
        parser.error("nothing to do: give --out, --verify or --check")
    status = 0

    # Write or verify the vector file
    if args.out or args.verify:
        lines, used = vector_lines(args.count, args.seed, args.en_irc)
        print(f"solve_vectors: {args.count} segments, results by candidate {used}", flush=True)
        if args.out:
            path = pathlib.Path(args.out)
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text("\n".join(lines) + "\n")
            print(f"solve_vectors: wrote {path}", flush=True)
        if args.verify:
            stored = pathlib.Path(args.verify).read_text().splitlines()
            differ = [i for i in range(max(len(lines), len(stored)))
                      if i >= len(lines) or i >= len(stored) or lines[i] != stored[i]]
            if differ:
                print(f"solve_vectors: {args.verify} differs from the model in {len(differ)} "
                      f"lines, first at segment {differ[0]}", flush=True)
                status = 1
            else:
                print(f"solve_vectors: {args.verify} matches the model", flush=True)

    # Hold the model to the double-precision bounds
    if args.check:
        failures = check_model(args.check, args.check_seed, args.en_irc)
        if failures:
            print(f"solve_vectors: {failures} bound failures", flush=True)
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
