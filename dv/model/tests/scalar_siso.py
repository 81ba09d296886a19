MOD = 1024


def _ge(x, y):
    return (x - y) % MOD < 512


def _best(x, y):
    return x if _ge(x, y) else y


def _signed(x, bits):
    x &= (1 << bits) - 1
    return x - (1 << bits) if x >> (bits - 1) else x


def _step(state, u):
    r1, r2, r3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
    a = u ^ r2 ^ r3
    return 4 * a + 2 * r1 + r2, a ^ r1 ^ r3


def _gamma(u, p, lsa, lp):
    return (lsa if u == 0 else 0) + (lp if p == 0 else 0)


def siso_scalar(sys, par, apri, m, state, first):
    windows = -(-m // 32)
    extr = [0] * (4 * m)
    hard = [0] * (4 * m)
    a_end, b_bound, b_start = [], [], []
    for s in range(4):
        base = s * m

        # forward
        a = [0] * 8 if first else [int(v) for v in state.a_end[(s - 1) % 4]]
        alphas = [a]
        for t in range(m):
            lsa = int(sys[base + t]) + int(apri[base + t])
            lp = int(par[base + t])
            new = [None] * 8
            for st in range(8):
                for u in range(2):
                    n, p = _step(st, u)
                    c = (a[st] + _gamma(u, p, lsa, lp)) % MOD
                    new[n] = c if new[n] is None else _best(new[n], c)
            a = new
            alphas.append(a)
        a_end.append(a)

        # backward per window
        beta_next = [None] * m
        starts = []
        for w in range(windows):
            lo, hi = 32 * w, min(32 * w + 32, m)
            if first:
                b = [0] * 8
            elif w < windows - 1:
                b = [int(v) for v in state.b_bound[s][w]]
            else:
                b = [int(v) for v in state.b_start[(s + 1) % 4]]
            for t in range(hi - 1, lo - 1, -1):
                beta_next[t] = b
                lsa = int(sys[base + t]) + int(apri[base + t])
                lp = int(par[base + t])
                new = []
                for st in range(8):
                    best = None
                    for u in range(2):
                        n, p = _step(st, u)
                        c = (b[n] + _gamma(u, p, lsa, lp)) % MOD
                        best = c if best is None else _best(best, c)
                    new.append(best)
                b = new
            starts.append(b)
        b_start.append(starts[0])
        b_bound.append(starts[1:])

        # extrinsic
        for t in range(m):
            lsa = int(sys[base + t]) + int(apri[base + t])
            lp = int(par[base + t])
            a, b = alphas[t], beta_next[t]
            top = [None, None]
            for st in range(8):
                for u in range(2):
                    n, p = _step(st, u)
                    metric = _signed(
                        _signed(a[st] - a[0], 10) + _signed(b[n] - b[0], 10)
                        + (lp if p == 0 else 0), 12)
                    if top[u] is None or metric > top[u]:
                        top[u] = metric
            le = _signed(top[0] - top[1], 12)
            lapp = _signed(lsa + le, 12)
            hard[base + t] = int(lapp < 0)
            extr[base + t] = max(-63, min(63, (3 * le) // 4))
    return extr, hard, (a_end, b_bound, b_start)
