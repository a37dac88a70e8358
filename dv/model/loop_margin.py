import argparse

import numpy as np

# PLANT OF THE TESTBENCH, PER PHASE AND PER RAIL
VIN = 12.0
VOUT = 0.8
INDUCTANCE = 100.0e-9
DCR = 0.2e-3
CAPACITANCE = 5.0e-3
ESR = 0.2e-3

CLOCK_HZ = 320.0e6
SAMPLE_S = 8.0 / CLOCK_HZ
LATENCY_CYCLES = 6


def compensator(freq, coefficients):
    ki, b0, b1, a1, a2 = coefficients
    z = np.exp(2j * np.pi * freq * SAMPLE_S)
    ki, b0, b1 = (c * 2.0**-24 * 1000.0 for c in (ki, b0, b1))
    a1, a2 = (c * 2.0**-16 for c in (a1, a2))
    return ki / (1 - 1 / z) + (b0 + b1 / z) / (1 - a1 / z - a2 / z**2)


# Trailing-edge modulation is taken as a delay of the on-time after the
# sample latency, which is pessimistic for many interleaved phases.
def plant(freq, phases, period):
    s = 2j * np.pi * freq
    inductance = INDUCTANCE / phases
    resistance = DCR / phases + ESR
    filter_gain = (1 + s * CAPACITANCE * ESR) / (1 + s * CAPACITANCE * resistance +
                                                 s * s * inductance * CAPACITANCE)
    delay = LATENCY_CYCLES / CLOCK_HZ + SAMPLE_S / 2 + VOUT / VIN * period / CLOCK_HZ
    return VIN * filter_gain * np.exp(-s * delay)


FREQ = np.logspace(2, 6.5, 40000)


def loop_gain(coefficients, phases, period):
    return compensator(FREQ, coefficients) * plant(FREQ, phases, period)


def margin(coefficients, phases, period):
    """Highest crossover in Hz and its phase margin in degrees."""
    loop = loop_gain(coefficients, phases, period)
    gain = np.abs(loop)
    phase = np.degrees(np.unwrap(np.angle(loop)))
    crossings = np.nonzero((gain[:-1] >= 1.0) & (gain[1:] < 1.0))[0]
    if len(crossings) == 0:
        return None, None
    k = crossings[-1]
    return FREQ[k], phase[k] + 180.0


# A margin holds at the highest crossover only, while the closed-loop peak
# also shows a loop that rings below it.
def closed_peak(coefficients, phases, period):
    """Frequency in Hz and height of the peak of abs(L / (1 + L))."""
    loop = loop_gain(coefficients, phases, period)
    closed = np.abs(loop / (1 + loop))
    k = int(np.argmax(closed))
    return FREQ[k], closed[k]


# Output error after a 1 V step of the mean switch-node voltage, stepped every
# clock in the averaged plant, with the duty held from each sample and applied
# after the same delay as in plant(). Returns the error in volts per cycle.
def disturbance_step(coefficients, phases, period, microseconds=200.0):
    ki, b0, b1, a1, a2 = coefficients
    ki, b0, b1 = (c * 2.0**-24 * 1000.0 for c in (ki, b0, b1))
    a1, a2 = (c * 2.0**-16 for c in (a1, a2))
    inductance = INDUCTANCE / phases
    resistance = DCR / phases
    clock_s = 1.0 / CLOCK_HZ
    delay = round(LATENCY_CYCLES + SAMPLE_S / 2 / clock_s + VOUT / VIN * period)
    current = 0.0
    cap_volts = 0.0
    integral = 0.0
    last_error = 0.0
    last_w = 0.0
    older_w = 0.0
    held = 0.0
    duty = [0.0] * (delay + 1)
    errors = []
    for cycle in range(int(microseconds * 1e-6 * CLOCK_HZ)):
        out = cap_volts + ESR * current
        if cycle % round(SAMPLE_S / clock_s) == 0:
            integral += ki * -out
            w = b0 * -out + b1 * last_error + a1 * last_w + a2 * older_w
            last_error, older_w, last_w = -out, last_w, w
            held = integral + w
        duty.append(held)
        node = VIN * duty.pop(0) + 1.0
        current += (node - out - current * resistance) / inductance * clock_s
        cap_volts += current / CAPACITANCE * clock_s
        errors.append(out)
    return np.array(errors)


def settle(coefficients, phases, period, times_us):
    errors = disturbance_step(coefficients, phases, period)
    peak = int(np.argmax(np.abs(errors)))
    print(f"P {period} N {phases}: peak {errors[peak]:.4f} of the step at "
          f"{peak / CLOCK_HZ * 1e6:.1f} us")
    variation = np.cumsum(np.abs(np.diff(errors))[::-1])[::-1]
    for after in times_us:
        cycle = int(after * 1e-6 * CLOCK_HZ)
        print(f"P {period} N {phases}: from {after:.0f} us, largest {np.max(np.abs(errors[cycle:])):.4f}"
              f" and total variation {variation[cycle]:.4f} of the step")


# Same rule as range_coefficients() of the top testbench
def range_set(high):
    resonance = 1 / (2 * np.pi * np.sqrt(INDUCTANCE * CAPACITANCE / high))
    pole = np.exp(-2 * np.pi * 4.0 * resonance * SAMPLE_S)
    zero = np.exp(-2 * np.pi * 0.8 * resonance * SAMPLE_S)
    b0 = 72.0 / VIN / 1000.0 * 2**24
    b1 = -b0 * zero
    ki = (b0 + b1) / (1 - pole) * 2 * np.pi * 0.63 * resonance * SAMPLE_S
    return (round(ki), round(b0), round(b1), round(pole * 2**16), 0)


# Sets file of the testbench: five integers a line, '#' starts a comment
def read_sets(path):
    sets = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if len(fields) != 5:
                raise SystemExit(f"{path}: not five coefficients: {line.strip()}")
            sets.append(tuple(int(field) for field in fields))
    if not sets:
        raise SystemExit(f"{path}: no coefficient sets")
    return sets


# Gains in duty per volt: one sample's step, the PD section at DC, and the
# highest gain from 50 kHz up
def gains(coefficients):
    ki, b0, b1, a1, a2 = coefficients
    scale = 2.0**-24 * 1000.0
    kf = (ki + b0) * scale
    pole_sum = 1.0 - (a1 + a2) * 2.0**-16
    pd_dc = (b0 + b1) * scale / pole_sum if pole_sum > 0.0 else float("inf")
    high = np.max(np.abs(compensator(FREQ[FREQ >= 50.0e3], coefficients)))
    return kf, pd_dc, high


# Lowest margin and highest closed-loop peak of one set over the counts and
# periods, margin None when a loop has no crossover
def lowest_margin(coefficients, counts, periods):
    print("set", *coefficients)
    kf, pd_dc, high = gains(coefficients)
    print(f"gains in duty per volt: kf {kf:.3f}, PD at DC {pd_dc:.3f}, highest from 50 kHz {high:.3f}")
    worst = None
    highest = 0.0
    for period in periods:
        for phases in counts:
            freq, degrees = margin(coefficients, phases, period)
            if freq is None:
                print(f"P {period} N {phases}: no crossover")
                return None, None
            peak_freq, peak = closed_peak(coefficients, phases, period)
            print(f"P {period} N {phases}: crossover {freq / 1e3:.1f} kHz, margin {degrees:.1f} deg,"
                  f" closed-loop peak {peak:.3f} at {peak_freq / 1e3:.1f} kHz")
            if worst is None or degrees < worst:
                worst = degrees
            highest = max(highest, peak)
    print(f"lowest margin {worst:.1f} deg, highest closed-loop peak {highest:.3f}")
    return worst, highest


def main():
    parser = argparse.ArgumentParser(description="Phase margin and closed-loop peak of a coefficient set per count")
    parser.add_argument("set", nargs="*", type=int, help="ki b0 b1 a1 a2")
    parser.add_argument("--range", type=int, metavar="HIGH",
                        help="use the range set for counts 1 to HIGH")
    parser.add_argument("--sets", metavar="FILE", help="check every set of a testbench file")
    parser.add_argument("--counts", nargs="+", type=int, default=None,
                        help="phase counts (default 1 to 8, or 1 to HIGH)")
    parser.add_argument("--periods", nargs="+", type=int, default=[640, 1067])
    parser.add_argument("--bound", type=float, default=None,
                        help="fail below this margin in degrees")
    parser.add_argument("--peak", type=float, default=None,
                        help="fail above this closed-loop peak")
    parser.add_argument("--settle", nargs="+", type=float, metavar="US",
                        help="print the response to a switch-node step from these times on")
    args = parser.parse_args()
    high = 8
    if args.range:
        high = args.range
        sets = [range_set(high)]
    elif args.sets:
        sets = read_sets(args.sets)
    elif len(args.set) == 5:
        sets = [tuple(args.set)]
    else:
        parser.error("give five coefficients, --range or --sets")
    counts = args.counts or list(range(1, high + 1))
    if args.settle:
        for coefficients in sets:
            for period in args.periods:
                for phases in counts:
                    settle(coefficients, phases, period, args.settle)
        return
    failed = 0
    for coefficients in sets:
        worst, highest = lowest_margin(coefficients, counts, args.periods)
        if args.bound is not None and (worst is None or worst < args.bound):
            print(f"below the bound of {args.bound:.0f} deg")
            failed += 1
        if args.peak is not None and (highest is None or highest > args.peak):
            print(f"closed-loop peak above the bound of {args.peak:.2f}")
            failed += 1
    if failed:
        raise SystemExit(1)


if __name__ == "__main__":
    main()
