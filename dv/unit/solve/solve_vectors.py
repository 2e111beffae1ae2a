#!/usr/bin/env python3
"""Write solver test vectors with results from a bit-accurate model of doc/design/solve.rst."""

import argparse
import math
import pathlib

import numpy as np

NA = 8
NL = 4
SEED = [math.isqrt((1 << 51) // (2 * i + 1)) for i in range(64)]
RX_MRC, RX_MMSE, RX_IRC = 0, 1, 2


def rnd(x, n):
    n = min(n, 126)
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


def cadd(a, b):
    return (a[0] + b[0], a[1] + b[1])


def mag(values):
    return max([max(abs(v[0]), abs(v[1])) for v in values] + [0])


def rsq(d):
    b = d.bit_length()
    e = b - 1 if (b - 1) % 2 == 0 else b - 2
    x = min(rnd(d, e - 22), (1 << 24) - 1)
    y = SEED[x >> 18]
    for _ in range(2):
        s = rnd(y * y, 23)
        q = rnd(x * s, 22)
        t = 3 * (1 << 23) - q
        y = min(max(rnd(y * t, 24), 0), (1 << 24) - 1)
    return y, e // 2


def div(p, yh):
    return crnd((p[0] * yh[0], p[1] * yh[0]), 23 + yh[1])


def cholesky(m, n):
    """Return the factor and the rsq pairs, or None when a pivot fails."""
    fac = [[(0, 0)] * n for _ in range(n)]
    recips = [None] * n
    for j in range(n):
        part = {}
        for i in range(j, n):
            acc = m[i][j]
            for k in range(j):
                prod = cmul(fac[i][k], conj(fac[j][k]))
                acc = (acc[0] - prod[0], acc[1] - prod[1])
            part[i] = acc
        d = part[j][0]
        if not (d >= (1 << 14) and d * (1 << 14) >= m[j][j][0]):
            return None
        recips[j] = rsq(d)
        for i in range(j, n):
            fac[i][j] = csat(div(part[i], recips[j]), 24)
    return fac, recips


def tri_inverse(fac, recips, n):
    inv = [[(0, 0)] * n for _ in range(n)]
    for i in range(n):
        y, h = recips[i]
        inv[i][i] = (sat(rnd(y, h - 15), 32), 0)
        for j in range(i):
            acc = (0, 0)
            for k in range(j, i):
                acc = cadd(acc, cmul(fac[i][k], inv[k][j]))
            inv[i][j] = csat(crnd((-acc[0] * y, -acc[1] * y), 23 + h), 32)
    return inv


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


def candidate(seg, cand, mode, hn, ch_exp, nm, ne, valid):
    """Solve one candidate, return None on a failed pivot."""
    if cand == "mrc":
        kr = [[((1 << 16) if i == j else 0, 0) for j in range(NA)] for i in range(NA)]
        er = 0
    else:
        if mode == RX_IRC:
            frame = seg["ec"]
            x = seg["cov"]
            c = [[None] * NA for _ in range(NA)]
            for i in range(NA):
                for j in range(NA):
                    if i < j:
                        c[i][j] = x[cov_index(i, j)]
                    elif i > j:
                        c[i][j] = conj(x[cov_index(j, i)])
                    else:
                        c[i][j] = (max(x[cov_index(i, i)][0], 0), 0)
            shift = frame - ne + (4 if cand == 0 else -3)
            load = min(rnd(nm, shift), 1 << 40)
        else:
            frame = ne
            c = [[(nm if i == j else 0, 0) for j in range(NA)] for i in range(NA)]
            load = 0 if cand == 0 else 8 * nm
        rp = [[(c[i][j][0] + (load if i == j else 0), c[i][j][1]) for j in range(NA)]
              for i in range(NA)]
        q = max(rp[i][i][0] for i in range(NA)).bit_length()
        if q == 0:
            return None
        kr_shift = q - 44 if (frame + q) % 2 == 0 else q - 43
        rn = [[csat(crnd(rp[i][j], kr_shift), 48) for j in range(NA)] for i in range(NA)]
        er = frame + kr_shift + 44
        factor = cholesky(rn, NA)
        if factor is None:
            return None
        kr = tri_inverse(factor[0], factor[1], NA)
    a_raw = [[(0, 0)] * NL for _ in range(NA)]
    for a in range(NA):
        for l in range(NL):
            acc = (0, 0)
            for k in range(a + 1):
                acc = cadd(acc, cmul(kr[a][k], hn[k][l]))
            a_raw[a][l] = acc
    s_a = max(0, mag([a_raw[a][l] for a in range(NA) for l in range(NL)]).bit_length() - 23)
    an = [[csat(crnd(a_raw[a][l], s_a), 24) for l in range(NL)] for a in range(NA)]
    e_a = s_a - 16 + ch_exp - er // 2
    gram = [[(0, 0)] * NL for _ in range(NL)]
    for l in range(NL):
        for m in range(NL):
            acc = (0, 0)
            for a in range(NA):
                acc = cadd(acc, cmul(conj(an[a][l]), an[a][m]))
            gram[l][m] = acc
    g = 2 * e_a
    if g < -40 and cand != "mrc":
        gram = [[crnd(gram[l][m], -40 - g) for m in range(NL)] for l in range(NL)]
        g_used = -40
    else:
        g_used = g
    if cand == "mrc":
        mw = [[(gram[l][l][0] << 16, 0) if l == m else (0, 0) for m in range(NL)]
              for l in range(NL)]
    else:
        one = rnd(1 << 16, g_used)
        mw = [[(gram[l][m][0] * (1 << 16) + (one if l == m else 0), gram[l][m][1] * (1 << 16))
               for m in range(NL)] for l in range(NL)]
    q = max([mw[l][l][0] for l in range(NL) if valid[l]]).bit_length()
    if q == 0 and cand != "mrc":
        return None
    km_shift = q - 44 if (g_used + q) % 2 == 0 else q - 43
    em = g_used - 16 + km_shift + 44
    mn = [[csat(crnd(mw[l][m], km_shift), 48) for m in range(NL)] for l in range(NL)]
    dead = [False] * NL
    for l in range(NL):
        dead[l] = cand == "mrc" and valid[l] and mn[l][l][0] < (1 << 14)
    for l in range(NL):
        if not valid[l] or dead[l]:
            for m in range(NL):
                mn[l][m] = (0, 0)
                mn[m][l] = (0, 0)
            mn[l][l] = (1 << 43, 0)
    factor = cholesky(mn, NL)
    if factor is None:
        return None
    km = tri_inverse(factor[0], factor[1], NL)
    z = [[None] * NA for _ in range(NL)]
    for l in range(NL):
        for a in range(NA):
            acc = (0, 0)
            for i in range(a, NA):
                acc = cadd(acc, cmul(conj(an[i][l]), kr[i][a]))
            z[l][a] = acc
    s_z = max(0, mag([z[l][a] for l in range(NL) for a in range(NA)]).bit_length() - 23)
    zn = [[csat(crnd(z[l][a], s_z), 24) for a in range(NA)] for l in range(NL)]
    v = [[None] * NA for _ in range(NL)]
    for l in range(NL):
        for a in range(NA):
            acc = (0, 0)
            for k in range(l + 1):
                acc = cadd(acc, cmul(km[l][k], zn[k][a]))
            v[l][a] = acc
    s_v = max(0, mag([v[l][a] for l in range(NL) for a in range(NA)]).bit_length() - 23)
    vn = [[csat(crnd(v[l][a], s_v), 24) for a in range(NA)] for l in range(NL)]
    u = [[None] * NA for _ in range(NL)]
    for l in range(NL):
        for a in range(NA):
            acc = (0, 0)
            for k in range(l, NL):
                acc = cadd(acc, cmul(conj(km[k][l]), vn[k][a]))
            u[l][a] = acc
    e_u = s_z + s_v - 48 - em + e_a - er // 2
    live = [valid[l] and not dead[l] for l in range(NL)]
    m_u = mag([u[l][a] for l in range(NL) if live[l] for a in range(NA)])
    w = [[(0, 0)] * NA for _ in range(NL)]
    saturated = False
    if m_u == 0:
        e_w = 0
    else:
        e_w = e_u + m_u.bit_length() - 14
        if e_w > 63:
            e_w = 63
            saturated = True
        e_w = max(e_w, -64)
        for l in range(NL):
            if live[l]:
                for a in range(NA):
                    r = crnd(u[l][a], e_w - e_u)
                    w[l][a] = csat(r, 16)
                    saturated |= w[l][a] != r
    nv = [(0, 0)] * NL
    for l in range(NL):
        if not valid[l]:
            continue
        if dead[l]:
            nv[l] = (65535, 63)
            continue
        s_nv = sum(km[k][l][0] ** 2 + km[k][l][1] ** 2 for k in range(l, NL))
        if cand == "mrc":
            s1 = max(0, s_nv.bit_length() - 16)
            value = rnd(s_nv, s1) * nm
            ev = s1 - 32 - em + ne
        else:
            value = s_nv
            ev = -32 - em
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
    empty = dict(w=[[(0, 0)] * NA for _ in range(NL)], w_exp=0, nv=[(0, 0)] * NL,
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
            return res
    res = candidate(seg, "mrc", mode, hn, ch_exp, nm, ne, valid)
    res["fallback"] = valid
    res["used"] = "mrc"
    return res


def quantize(values, bits):
    peak = np.max(np.abs(np.concatenate([values.real.ravel(), values.imag.ravel()])))
    if peak == 0:
        return np.zeros(values.shape, dtype=complex), 0
    exp = int(np.ceil(np.log2(peak / (2 ** (bits - 1) - 1))))
    return np.round(values / 2.0 ** exp), exp


def make_segment(rng, kind):
    """Draw one segment record of the given kind."""
    layers = int(rng.integers(1, NL + 1))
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


KINDS = ["random"] * 10 + ["mixed"] * 2 + ["retry"] * 2 + ["fallback", "singular", "nonpsd",
                                                            "zero_channel", "extreme"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--en-irc", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    used = {}
    lines = []
    for index in range(args.count):
        kind = KINDS[index % len(KINDS)]
        seg = make_segment(rng, kind)
        res = solve(seg, args.en_irc)
        used[str(res["used"])] = used.get(str(res["used"]), 0) + 1
        fields = list(seg["modes"]) + [seg["valid"], seg["eh"], seg["nm"], seg["ne"], seg["ec"]]
        for l in range(NL):
            for a in range(NA):
                fields += list(seg["h"][l][a])
        for value in seg["cov"]:
            fields += list(value)
        fallback = sum(1 << l for l in range(NL) if res["fallback"][l])
        fields += [fallback, res["w_exp"]]
        for l in range(NL):
            for a in range(NA):
                fields += list(res["w"][l][a])
        fields += [res["nv"][l][0] for l in range(NL)] + [res["nv"][l][1] for l in range(NL)]
        fields += [int(res["sat"])]
        lines.append(" ".join(str(f) for f in fields))
        if (index + 1) % 100 == 0:
            print(f"solve_vectors: {index + 1} of {args.count} segments", flush=True)
    path = pathlib.Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")
    print(f"solve_vectors: wrote {args.count} segments to {path}, results by candidate {used}")


if __name__ == "__main__":
    main()
