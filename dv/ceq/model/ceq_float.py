"""The kpd_ceq estimator in floating point, for the accuracy comparison.

Use:

    tracker = FloatTracker(alpha=0, sigma2=1.0, floor=1e-6)
    llrs, samples = run_llrs(prbs, y, dmrs, settings, tracker.sigma2)
    tracker.update(samples)          # at the symbol's tlast

prbs:     released PRB numbers of one run, in order.
y:        complex array [antennas, len(prbs), 12], the PRBs' REs (unit power scale).
dmrs:     complex array [len(prbs), 3], the DMRS symbols r of groups 0, 1, 2.
settings: dict with width (1, 3, 5, 7), gran (0 sameAsREG-bundle, 1 allContiguousRBs),
          bundle (w in RBs) and first (the CORESET's first PRB).

The LLRs, [len(prbs), 18] in the engine's order (bit 2i from the real part of
payload RE i), are 2 sqrt(2) Re(z) / sigma2 with z = sum_a conj(H_a) y_a, the
exact QPSK LLR for a noise variance sigma2 per complex RE. The smoothing,
interpolation, unit split and noise samples are those of the fixed-point
model, without rounding or saturation.
"""

import numpy as np

PAYLOAD = (0, 2, 3)


def units_of(prbs, settings):
    """Index lists of the precoding units of a run."""
    units = []
    previous = None
    for i, p in enumerate(prbs):
        new = (previous is None or p != previous + 1
               or (settings.get("gran", 0) == 0
                   and (p - settings.get("first", 0)) % settings.get("bundle", 1) == 0))
        if new:
            units.append([])
        units[-1].append(i)
        previous = p
    return units


def estimate(y, dmrs, width):
    """Per-RE channel estimates [A, J, 3] and LS estimates [A, J] of one unit."""
    antennas, count, _ = y.shape
    ls = (y[:, :, [1, 5, 9]] * np.conj(dmrs)[None, :, :]).reshape(antennas, 3 * count)
    total = ls.shape[1]
    half = (width - 1) // 2
    h = np.zeros_like(ls)
    for j in range(total):
        lo = max(0, j - half)
        hi = min(total - 1, j + half)
        h[:, j] = ls[:, lo:hi + 1].mean(axis=1)
    est = np.zeros((antennas, total, 3), dtype=complex)
    for j in range(total):
        est[:, j, 0] = h[:, 0] if j == 0 else (h[:, j - 1] + 3 * h[:, j]) / 4
        if j == total - 1:
            est[:, j, 1] = h[:, j]
            est[:, j, 2] = h[:, j]
        else:
            est[:, j, 1] = (3 * h[:, j] + h[:, j + 1]) / 4
            est[:, j, 2] = (h[:, j] + h[:, j + 1]) / 2
    return est, ls


def unit_llrs(y, dmrs, width, sigma2):
    """LLRs [PRBs, 18] and noise samples |LS(j) - LS(j-1)|^2 of one unit."""
    antennas, count, _ = y.shape
    est, ls = estimate(y, dmrs, width)
    payload = np.stack([y[:, :, 4 * g + r] for g in range(3) for r in PAYLOAD], axis=2)
    payload = payload.reshape(antennas, count, 3, 3).reshape(antennas, 3 * count, 3)
    z = (np.conj(est) * payload).sum(axis=0)
    scale = 2 * np.sqrt(2) / sigma2
    llrs = np.zeros((3 * count, 3, 2))
    llrs[:, :, 0] = scale * z.real
    llrs[:, :, 1] = scale * z.imag
    samples = np.abs(np.diff(ls, axis=1)) ** 2
    return llrs.reshape(count, 18), samples.ravel()


def run_llrs(prbs, y, dmrs, settings, sigma2):
    llrs = np.zeros((len(prbs), 18))
    samples = []
    for unit in units_of(prbs, settings):
        unit_out, unit_samples = unit_llrs(y[:, unit], dmrs[unit], settings.get("width", 1),
                                           sigma2)
        llrs[unit] = unit_out
        samples.append(unit_samples)
    return llrs, np.concatenate(samples) if samples else np.zeros(0)


class FloatTracker:
    """The noise tracker: sigma2 moves towards mean(|d|^2) / 2 by 2^-alpha at each update."""

    def __init__(self, alpha=0, sigma2=1.0, floor=1e-9):
        self.alpha = alpha
        self.sigma2 = max(sigma2, floor)
        self.floor = floor

    def update(self, samples):
        if len(samples) == 0:
            return self.sigma2
        measured = float(np.mean(samples)) / 2
        self.sigma2 = max(self.sigma2 + (measured - self.sigma2) / (1 << self.alpha),
                          self.floor)
        return self.sigma2
