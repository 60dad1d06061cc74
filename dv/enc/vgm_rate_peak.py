#!/usr/bin/env python3
# =============================================================================
# vgm_rate_peak.py : largest fullness the rate control can reach
# =============================================================================
import sys

QP_MAX = 12
SHIFT_Y = [0, 0, 1, 2, 3, 4, 5, 6, 7, 7, 8, 8, 9]
SHIFT_C = [0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 9, 10, 10]
THRESHOLDS = {
    8: [-192, -144, -104, -56, 8, 8, 32, 56, 104, 128, 128, 192],
    10: [-160, -136, -40, -16, 8, 16, 40, 56, 88, 112, 128, 192],
}
GROUPS_MAX = 180
FLAT_COST = 2


def midpoint_cost(qp, pixels):
    return 2 + pixels * ((10 - SHIFT_Y[qp]) + 2 * (11 - SHIFT_C[qp]))


# -----------------------------------------------------------------------------
# Reachable fullness states
# -----------------------------------------------------------------------------
# qp_g depends on F_{g-1} only through its base qp, so a state is the base qp
# of F_{g-1} and F_g itself. Every group may take any activity step and any
# cost from the flat cost up to the midpoint cost at its own qp, which is a
# superset of what the encoder can do, because no group costs more than a
# midpoint group at qp_g. Groups of one and two pixels are allowed anywhere.
def base_qp(fullness, bpp):
    return sum(fullness >= value for value in THRESHOLDS[bpp])


def peak(bpp):
    states = {(base_qp(0, bpp), 0)}
    seen = set(states)
    peak_fullness = 0
    peak_step_qp = 0
    for _ in range(GROUPS_MAX):
        following = set()
        for base, fullness in states:
            lagged_base = base_qp(fullness, bpp)
            for step in (-1, 0, 1):
                peak_step_qp = max(peak_step_qp, base + step)
                qp = min(QP_MAX, max(0, base + step))
                for pixels in (1, 2, 3):
                    for cost in range(FLAT_COST, midpoint_cost(qp, pixels) + 1):
                        following.add((lagged_base, fullness + cost - bpp * pixels))
        states = following - seen
        seen |= states
        if not states:
            break
        peak_fullness = max(peak_fullness, max(state[1] for state in states))
    return peak_fullness, peak_step_qp


def main():
    status = 0
    for bpp in (8, 10):
        fullness, step_qp = peak(bpp)
        print(f"{bpp} bpp: fullness at most {fullness} bits, base qp plus step at most {step_qp}")
        if step_qp > QP_MAX:
            status = 1
    print("PASS rate peak" if status == 0 else "FAIL rate peak: the qp clamp at 12 is reachable")
    return status


if __name__ == "__main__":
    sys.exit(main())
