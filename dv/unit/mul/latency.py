"""Average multiplier latency over the listed simulation logs, against the target, and the
cycles that hiding adds per chunk, against at most 5."""

import re
import sys

TOLERANCE = 0.02
HIDING_LIMIT = 5.0
PATTERN = re.compile(r"^LATENCY n (\d+) omega (\d+) lanes (\d+) average (\d+) target (\d+)")
HIDING = re.compile(r"^HIDING n (\d+) omega (\d+) lanes (\d+) plain (\d+) hidden (\d+) "
                    r"chunks (\d+) extra (-?[\d.]+) per chunk")


def main():
    if len(sys.argv) < 2:
        print("no simulation logs given")
        return 1
    groups = {}
    hiding = []
    for path in sys.argv[1:]:
        found = False
        for line in open(path):
            match = PATTERN.match(line)
            if match:
                n, omega, lanes, average, target = map(int, match.groups())
                groups.setdefault((n, omega, lanes, target), []).append(average)
                found = True
            match = HIDING.match(line)
            if match:
                n, omega, lanes, plain, hidden, chunks = map(int, match.groups()[:6])
                hiding.append((n, omega, lanes, plain, hidden, chunks))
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
    if not hiding:
        print("no hiding figure in the logs")
        return 1
    for n, omega, lanes, plain, hidden, chunks in sorted(hiding):
        extra = (hidden - plain) / chunks
        verdict = "ok" if extra <= HIDING_LIMIT else "OVER 5"
        print(f"hiding n={n} omega={omega} C={lanes}: {plain} cycles plain, {hidden} hidden, "
              f"{extra:+.2f} cycles per chunk over {chunks} chunks {verdict}")
        failed = failed or extra > HIDING_LIMIT
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
