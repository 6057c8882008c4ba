#!/usr/bin/env python3
import re
import subprocess
import sys


# usage: check_capture.py LOG [PROTOCOL ...], where the log lists "CAPTURE <file> <frames>" lines
def main():
    log, wanted = sys.argv[1], set(sys.argv[2:])
    seen = set()
    failures = []
    with open(log, encoding="utf-8", errors="replace") as handle:
        captures = re.findall(r"^CAPTURE (\S+) (\d+)$", handle.read(), re.M)
    if not captures:
        failures.append("no captures listed in the log")
    for path, count in captures:
        result = subprocess.run(["tshark", "-r", path, "-T", "fields", "-e", "frame.protocols"],
                                capture_output=True, text=True, check=False)
        if result.returncode != 0:
            failures.append("tshark cannot read %s: %s" % (path, result.stderr.strip()))
            continue
        lines = [line for line in result.stdout.splitlines() if line]
        if len(lines) != int(count):
            failures.append("%s: tshark decodes %d frames, the monitor captured %s" % (path, len(lines), count))
        for line in lines:
            if not line.startswith("eth"):
                failures.append("%s: frame decoded as %s" % (path, line))
                break
            seen.update(line.split(":"))
    missing = wanted - seen
    if missing:
        failures.append("protocols never decoded: " + " ".join(sorted(missing)))
    for failure in failures:
        print("tshark: " + failure)
    print("tshark: %d captures, %s" % (len(captures), "ok" if not failures else "FAIL"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
