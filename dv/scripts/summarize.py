#!/usr/bin/env python3
"""Sums the PASS and FAIL lines of the test logs against the known-issues list."""
import pathlib
import re
import sys


def known_tests(path):
    """Names of the rows of kind 'test' in the known-issues table."""
    names = set()
    lines = pathlib.Path(path).read_text().splitlines()
    for index, line in enumerate(lines[:-1]):
        item = re.match(r"^\s+\* - (\S+)\s*$", line)
        kind = re.match(r"^\s+- test\s*$", lines[index + 1])
        if item and kind:
            names.add(item.group(1))
    return names


def main():
    logs = pathlib.Path(sys.argv[1])
    known = known_tests(sys.argv[2])
    passed, failed, known_failed, fixed = [], [], [], []
    failed_logs = []
    for log in sorted(logs.glob("*.log")):
        target = log.stem
        rc_file = logs / (target + ".rc")
        text = rc_file.read_text().strip() if rc_file.exists() else ""
        # a missing or unreadable exit code (a full disk, a killed shell) is a failure
        rc = int(text) if text.isdigit() else 1
        if not text.isdigit():
            failed.append("%s (exit code not recorded)" % target)
            failed_logs.append(log)
        results = 0
        target_failures = 0
        target_unexpected = 0
        for line in log.read_text(errors="replace").splitlines():
            match = re.match(r"^(PASS|FAIL) (\S+?):?(\s|$)", line)
            if not match:
                continue
            results += 1
            name = match.group(2)
            if match.group(1) == "PASS":
                passed.append(name)
                if name in known:
                    fixed.append(name)
            elif name in known:
                known_failed.append(name)
                target_failures += 1
            else:
                failed.append(name)
                target_failures += 1
                target_unexpected += 1
        if results == 0:
            failed.append("%s (exit %d, no test result)" % (target, rc))
            target_unexpected += 1
        elif rc != 0 and target_failures == 0:
            failed.append("%s (exit %d)" % (target, rc))
            target_unexpected += 1
        if target_unexpected:
            failed_logs.append(log)
    for name in known_failed:
        print("known failure: %s (listed in doc/known_issues.rst)" % name)
    for name in fixed:
        print("listed as known failure but passed: %s" % name)
    for log in failed_logs:
        print("---- last lines of %s" % log.name)
        print("\n".join(log.read_text(errors="replace").splitlines()[-40:]))
    for name in failed:
        print("FAILED: %s" % name)
    print("%d passed, %d failed" % (len(passed), len(failed)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
