"""Average multiplier latency over the listed simulation logs, against the target."""

import re
import sys

TOLERANCE = 0.02
PATTERN = re.compile(r"^LATENCY n (\d+) omega (\d+) lanes (\d+) average (\d+) target (\d+)")


def main():
    if len(sys.argv) < 2:
        print("no simulation logs given")
        return 1
    groups = {}
    for path in sys.argv[1:]:
        found = False
        for line in open(path):
            match = PATTERN.match(line)
            if match:
                n, omega, lanes, average, target = map(int, match.groups())
                groups.setdefault((n, omega, lanes, target), []).append(average)
                found = True
        if not found:
            print(f"no latency figure in {path}")
            return 1
    failed = False
    for (n, omega, lanes, target), figures in sorted(groups.items()):
        measured = sum(figures) / len(figures)
        deviation = (measured - target) / target
        verdict = "ok" if abs(deviation) <= TOLERANCE else "OUTSIDE 2%"
        print(f"latency n={n} omega={omega} C={lanes}: measured {measured:.1f} cycles over "
              f"{len(figures)} runs, target {target}, {100 * deviation:+.2f}% {verdict}")
        failed = failed or abs(deviation) > TOLERANCE
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
