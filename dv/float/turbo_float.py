#!/usr/bin/env python3
import argparse
import sys

import numpy as np

STATES = 8
NEG = -1e30
CHUNK = 256


def trellis():
    """Next state and parity for state s = 4*r1 + 2*r2 + r3 and input u."""
    next_state = np.zeros((STATES, 2), dtype=np.int64)
    parity = np.zeros((STATES, 2), dtype=np.int64)
    for s in range(STATES):
        r1, r2, r3 = (s >> 2) & 1, (s >> 1) & 1, s & 1
        for u in range(2):
            a = u ^ r2 ^ r3
            parity[s, u] = a ^ r1 ^ r3
            next_state[s, u] = 4 * a + (s >> 1)
    return next_state, parity


def predecessors(next_state):
    """For each state t, the two (state, input) pairs that enter it."""
    prev = np.zeros((STATES, 2), dtype=np.int64)
    prev_u = np.zeros((STATES, 2), dtype=np.int64)
    count = np.zeros(STATES, dtype=np.int64)
    for s in range(STATES):
        for u in range(2):
            t = next_state[s, u]
            prev[t, count[t]] = s
            prev_u[t, count[t]] = u
            count[t] += 1
    return prev, prev_u


NEXT, PARITY = trellis()
PREV, PREV_U = predecessors(NEXT)
ENTER = PREV * 2 + PREV_U  # branch index s * 2 + u of each entering branch
U_ZERO = np.array([1.0, 0.0])
P_ZERO = (PARITY == 0).astype(float)

# termination: input u = r2 ^ r3 drives the register to zero
STATE_INDEX = np.arange(STATES)
TAIL_U = ((STATE_INDEX >> 1) & 1) ^ (STATE_INDEX & 1)
TAIL_NEXT = NEXT[STATE_INDEX, TAIL_U]
TAIL_U_ZERO = (TAIL_U == 0).astype(float)[:, None]
TAIL_P_ZERO = (PARITY[STATE_INDEX, TAIL_U] == 0).astype(float)[:, None]


def qpp(k, f1, f2):
    i = np.arange(k, dtype=np.int64)
    return (f1 * i + f2 * i * i) % k


def rsc_encode(bits):
    """Encode (B, K) bits, return parity (B, K) and the tail (B, 3, 2) of x, z."""
    batch, k = bits.shape
    state = np.zeros(batch, dtype=np.int64)
    par = np.zeros((batch, k), dtype=np.int64)
    for j in range(k):
        u = bits[:, j]
        par[:, j] = PARITY[state, u]
        state = NEXT[state, u]
    tail = np.zeros((batch, 3, 2), dtype=np.int64)
    for i in range(3):
        u = TAIL_U[state]
        tail[:, i, 0] = u
        tail[:, i, 1] = PARITY[state, u]
        state = NEXT[state, u]
    assert not state.any()
    return par, tail


def max_star(x, y, out, scratch):
    """out = log(exp(x) + exp(y)), written as max plus correction."""
    np.subtract(x, y, out=scratch)
    np.abs(scratch, out=scratch)
    np.negative(scratch, out=scratch)
    np.exp(scratch, out=scratch)
    np.log1p(scratch, out=scratch)
    np.maximum(x, y, out=out)
    out += scratch


def branch_metrics(g, p):
    """gamma[j, s, u, b] for stages j of a chunk, bit-0 convention."""
    return (g[:, None, None, :] * U_ZERO[None, None, :, None]
            + p[:, None, None, :] * P_ZERO[None, :, :, None])


def log_map(sys_llr, par_llr, apr, tail_llr):
    """One constituent decoder on (B, K) LLRs log P(0)/P(1); returns the extrinsic."""
    batch, k = sys_llr.shape
    g = np.ascontiguousarray((sys_llr + apr).T)
    p = np.ascontiguousarray(par_llr.T)
    scratch = np.empty((STATES, batch))
    cand = np.empty((STATES, 2, batch))

    # FORWARD
    # Metrics are kept relative to state 0, which is reachable at every stage.
    alpha = np.empty((k + 1, STATES, batch))
    alpha[0] = NEG
    alpha[0, 0] = 0.0
    for lo in range(0, k, CHUNK):
        hi = min(lo + CHUNK, k)
        gamma = branch_metrics(g[lo:hi], p[lo:hi]).reshape(hi - lo, 2 * STATES, batch)
        for j in range(lo, hi):
            np.add(alpha[j][PREV], gamma[j - lo][ENTER], out=cand)
            a = alpha[j + 1]
            max_star(cand[:, 0], cand[:, 1], a, scratch)
            a -= a[0]

    # TAIL
    beta_end = np.full((STATES, batch), NEG)
    beta_end[0] = 0.0
    for i in (2, 1, 0):
        x, z = tail_llr[:, i, 0], tail_llr[:, i, 1]
        beta_end = beta_end[TAIL_NEXT] + x * TAIL_U_ZERO + z * TAIL_P_ZERO
        beta_end -= beta_end.max(axis=0)

    # BACKWARD AND EXTRINSIC
    ext = np.empty((k, batch))
    beta = np.empty((CHUNK + 1, STATES, batch))
    for lo in range((k - 1) // CHUNK * CHUNK, -1, -CHUNK):
        hi = min(lo + CHUNK, k)
        n = hi - lo
        gamma = branch_metrics(g[lo:hi], p[lo:hi])
        beta[n] = beta_end
        for j in range(n - 1, -1, -1):
            np.add(beta[j + 1][NEXT], gamma[j], out=cand)
            b = beta[j]
            max_star(cand[:, 0], cand[:, 1], b, scratch)
            b -= b[0]
        beta_end = beta[0].copy()

        lam = alpha[lo:hi, :, None, :] + beta[1:n + 1][:, NEXT] + gamma
        top = lam.max(axis=1, keepdims=True)
        m = np.log(np.exp(lam - top).sum(axis=1)) + top[:, 0]
        ext[lo:hi] = m[:, 0] - m[:, 1] - g[lo:hi]
    return ext.T


def simulate(k, f1, f2, es_n0_db, frames, iterations, seed, genie=False):
    """Frame errors and half-iterations used of one batch of random blocks at rate 1/3.

    With genie, a frame stops after the first half-iteration whose decisions
    equal the sent bits, which no practical stop rule can beat.
    """
    rng = np.random.default_rng(seed)
    pi = qpp(k, f1, f2)
    bits = rng.integers(0, 2, size=(frames, k))
    par1, tail1 = rsc_encode(bits)
    par2, tail2 = rsc_encode(bits[:, pi])

    sigma2 = 1.0 / (2.0 * 10.0 ** (es_n0_db / 10.0))

    def channel(x):
        y = (1.0 - 2.0 * x) + rng.normal(0.0, np.sqrt(sigma2), size=x.shape)
        return 2.0 * y / sigma2

    ls, lp1, lp2 = channel(bits), channel(par1), channel(par2)
    lt1, lt2 = channel(tail1), channel(tail2)

    apr = np.zeros((frames, k))
    inverse = np.argsort(pi)
    used = np.full(frames, 2 * iterations)
    active = np.arange(frames)
    for i in range(iterations):
        e1 = log_map(ls, lp1, apr, lt1)
        if genie:
            done = ((ls + apr + e1 < 0) == bits).all(axis=1)
            used[active[done]] = 2 * i + 1
            keep = ~done
            active, bits, ls, lp1, lp2, lt1, lt2, apr, e1 = (
                x[keep] for x in (active, bits, ls, lp1, lp2, lt1, lt2, apr, e1))
            if not len(active):
                break
        e2 = log_map(ls[:, pi], lp2, e1[:, pi], lt2)
        apr = e2[:, inverse]
        if genie and i < iterations - 1:
            done = ((ls + e1 + apr < 0) == bits).all(axis=1)
            used[active[done]] = 2 * i + 2
            keep = ~done
            active, bits, ls, lp1, lp2, lt1, lt2, apr, e1 = (
                x[keep] for x in (active, bits, ls, lp1, lp2, lt1, lt2, apr, e1))
            if not len(active):
                break
    errors = 0
    if len(active):
        decided = (ls + e1 + apr < 0).astype(np.int64)
        errors = int((decided != bits).any(axis=1).sum())
    return errors, int(used.sum())


def main():
    parser = argparse.ArgumentParser(
        description="Frame error rate of a floating-point log-MAP LTE turbo decoder.")
    parser.add_argument("--k", type=int, default=6144)
    parser.add_argument("--f1", type=int, default=263)
    parser.add_argument("--f2", type=int, default=480)
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--batch", type=int, default=128)
    parser.add_argument("--iterations", type=int, default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--genie", action="store_true",
                        help="stop each frame at its first correct half-iteration")
    parser.add_argument("es_n0_db", type=float, nargs="+")
    args = parser.parse_args()

    print("es_n0_db frames errors fer mean_iterations")
    for point, snr in enumerate(args.es_n0_db):
        errors = 0
        half_iterations = 0
        done = 0
        while done < args.frames:
            batch = min(args.batch, args.frames - done)
            batch_errors, batch_half = simulate(args.k, args.f1, args.f2, snr, batch, args.iterations,
                                                args.seed * 1000003 + point * 1009 + done, args.genie)
            errors += batch_errors
            half_iterations += batch_half
            done += batch
        print(f"{snr:.2f} {done} {errors} {errors / done:.4f} {half_iterations / (2.0 * done):.3f}")
        sys.stdout.flush()


if __name__ == "__main__":
    main()
