#!/usr/bin/env python3
"""Run the top-level tests of a list file and count the results."""

import argparse
import os
import re
import subprocess
import sys
import time


def read_list(path):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            args = fields[1:]
            group = "top"
            for arg in args:
                if arg.startswith("+group="):
                    group = arg[len("+group="):]
            tests.append((fields[0], args, group))
    return tests


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bin", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--groups", default="")
    parser.add_argument("--expect-fail", action="store_true",
                        help="every test must report FAIL (planted faults)")
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("extra", nargs="*")
    options = parser.parse_args()

    if not os.access(options.bin, os.X_OK):
        print(f"FAIL {options.bin} is not built")
        return 1
    groups = set(re.split(r"[\s,]+", options.groups.strip())) - {""}
    tests = [t for t in read_list(options.list) if not groups or t[2] in groups]
    if not tests:
        print(f"FAIL no tests of groups {sorted(groups)} in {options.list}")
        return 1
    os.makedirs(options.logs, exist_ok=True)

    passed = 0
    failed = []
    for index, (name, args, _group) in enumerate(tests, 1):
        tag = "_".join([name] + [a.lstrip("+").replace("=", "-") for a in args
                                 if a.startswith(("+seed=", "+fault="))])
        log_path = os.path.join(options.logs, tag + ".log")
        command = [options.bin, "+test=" + name] + args + options.extra
        print(f"[{index}/{len(tests)}] {name} {' '.join(args)}", flush=True)
        start = time.time()
        try:
            result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                    timeout=options.timeout, check=False)
            output = result.stdout.decode(errors="replace")
            status = result.returncode
        except subprocess.TimeoutExpired as error:
            output = (error.stdout or b"").decode(errors="replace")
            output += f"\nFAIL {name}: timed out after {options.timeout} s\n"
            status = None
        with open(log_path, "w", encoding="utf-8") as handle:
            handle.write(output)
        verdicts = [line for line in output.splitlines() if line.startswith(("PASS ", "FAIL "))]
        verdict = verdicts[-1] if verdicts else f"FAIL {name}: no verdict, log {log_path}"
        seconds = time.time() - start
        # Take the verdict only with the exit status that goes with it, so that a crash,
        # a time-out or an unknown test name is never counted as a pass or a catch
        if status not in (0, 1, None):
            verdict = f"FAIL {name}: exit status {status}, log {log_path}"
        if options.expect_fail:
            ok = verdict.startswith("FAIL ") and status == 1
            shown = f"caught: {verdict}" if ok else f"NOT CAUGHT: {verdict}"
        else:
            ok = verdict.startswith("PASS ") and status == 0
            shown = verdict
        print(f"    {shown[:200]} ({seconds:.1f} s)", flush=True)
        if ok:
            passed += 1
        else:
            failed.append(name)

    print(f"{passed} passed, {len(failed)} failed" +
          (f": {' '.join(failed)}" if failed else ""))
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
