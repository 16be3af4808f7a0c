#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import model_check


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--channels", type=int, default=10000)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    within, est, exact = model_check.kappa_ratio(rng, args.channels)
    ratio = est / exact
    print(f"channels {args.channels}, seed {args.seed}")
    print(f"SVD kappa: median {np.median(exact):.1f}, 95th percentile {np.percentile(exact, 95):.1f}")
    print(f"estimate / SVD: median {np.median(ratio):.3f}, 5th percentile "
          f"{np.percentile(ratio, 5):.3f}, 95th percentile {np.percentile(ratio, 95):.3f}")
    print(f"saturated at the maximum code: {np.sum(est >= 255.99)}")
    corr_within, _, _ = model_check.kappa_ratio(rng, 1000, rho=0.7)
    print(f"correlated channels (exponential rho 0.7 at both ends), 1,000: "
          f"{100 * corr_within:.2f}% within a factor of two")
    ok = within >= 0.95
    print(f"{'PASS' if ok else 'FAIL'}: kappa within a factor of two of SVD on "
          f"{100 * within:.2f}% of channels (target 95%)")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
