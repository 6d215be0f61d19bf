#!/usr/bin/env python3
"""Run test lists in parallel and judge each log."""

import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import time

PASS_LINE = "TEST PASSED"
FAIL_PATTERNS = [
    re.compile(r"ERROR"),
    re.compile(r"FATAL"),
    re.compile(r"assertion failed", re.IGNORECASE),
]
BUILD_ONLY_PREFIXES = ("+incdir+", "+define+", "+libext+")


class Test:
    def __init__(self, name, top, filelist, seed, words, source):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.seed = seed
        self.words = []
        self.random_init = []
        self.timeout = None
        self.source = source
        for word in words:
            if word.startswith("random-init="):
                if self.random_init:
                    sys.exit(f"{source}: one random-init module a test")
                self.random_init.append(word.split("=", 1)[1])
            elif word.startswith("timeout="):
                self.timeout = float(word.split("=", 1)[1])
            else:
                self.words.append(word)


def read_list(path):
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = shlex.split(line)
            if len(fields) < 4:
                sys.exit(f"{path}:{number}: expected name, top, filelist and seed")
            if not fields[3].isdigit():
                sys.exit(f"{path}:{number}: seed must be a number")
            source = f"{path}:{number}"
            tests.append(Test(fields[0], fields[1], fields[2], fields[3], fields[4:], source))
    return tests


def read_known_issues(path):
    known = {}
    if not path or not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            name, _, reason = line.partition("\t")
            known[name.strip()] = reason.strip()
    return known


def expand(template, scalars, lists):
    """Split a command template into words and fill in its fields."""
    words = []
    for token in shlex.split(template):
        if token.startswith("{") and token.endswith("}") and token[1:-1] in lists:
            words.extend(lists[token[1:-1]])
        else:
            words.append(token.format(**scalars))
    return words


def split_words(words):
    build_args = []
    plusargs = []
    for word in words:
        if word.startswith("+") and not word.startswith(BUILD_ONLY_PREFIXES):
            plusargs.append(word)
        else:
            build_args.append(word)
    return build_args, plusargs


def run_command(words, cwd, log_handle, timeout):
    """Run one command into an open log and return its exit code, or None on a time-out."""
    log_handle.write("$ " + " ".join(shlex.quote(word) for word in words) + "\n")
    log_handle.flush()
    try:
        process = subprocess.Popen(
            words,
            cwd=cwd,
            stdout=log_handle,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
    except OSError as error:
        log_handle.write(f"cannot start the command: {error}\n")
        return 127
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        log_handle.write(f"\nwall-clock time-out after {timeout:g} s\n")
        return None


def judge_log(path):
    """Return the reason a log fails, or None if it passes."""
    passed_lines = 0
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if line.strip() == PASS_LINE:
                passed_lines += 1
            for pattern in FAIL_PATTERNS:
                if pattern.search(line):
                    return "log: " + line.strip()[:120]
    if passed_lines != 1:
        return f"{passed_lines} lines '{PASS_LINE}'"
    return None


class Runner:
    def __init__(self, args):
        self.args = args
        self.built = {}
        self.build_futures = {}

    def scalars(self, test, builddir=""):
        return {
            "top": test.top,
            "filelist": test.filelist,
            "seed": test.seed,
            "name": test.name,
            "builddir": builddir,
        }

    def init_words(self, test):
        if not test.random_init:
            return []
        scalars = dict(self.scalars(test), module=test.random_init[0])
        return expand(self.args.random_init, scalars, {})

    def build(self, test, build_args):
        """Build a test's executable once per top, file list and options."""
        key = (test.top, test.filelist, tuple(build_args))
        if key in self.built:
            return self.built[key]
        index = len(self.built)
        builddir = os.path.join(self.args.build_dir, f"{test.top}_{index}")
        log_path = os.path.join(self.args.log_dir, f"build_{test.top}_{index}.log")
        os.makedirs(builddir, exist_ok=True)
        words = expand(
            self.args.build,
            self.scalars(test, builddir),
            {"build_args": build_args, "args": build_args},
        )
        with open(log_path, "w", encoding="utf-8") as log_handle:
            code = run_command(words, self.args.root, log_handle, self.args.build_timeout)
        result = (builddir, log_path, code == 0)
        self.built[key] = result
        return result

    def run(self, test):
        start = time.monotonic()
        log_path = os.path.join(self.args.log_dir, f"{test.name}.log")
        timeout = test.timeout or self.args.timeout
        words = test.words + self.init_words(test)
        build_args, plusargs = split_words(words)
        builddir = ""

        if self.args.build:
            builddir, build_log, built = self.build_futures[id(test)].result()
            if not built:
                with open(log_path, "w", encoding="utf-8") as log_handle:
                    log_handle.write(f"build failed, see {build_log}\n")
                return test, "BUILD-ERROR", "build failed", time.monotonic() - start

        lists = {"args": words, "build_args": build_args, "plusargs": plusargs}
        scalars = self.scalars(test, builddir)
        with open(log_path, "w", encoding="utf-8") as log_handle:
            if self.args.check_build:
                check = expand(self.args.check_build, scalars, lists)
                code = run_command(check, self.args.root, log_handle, self.args.build_timeout)
                if code != 0:
                    return test, "BUILD-ERROR", "does not build", time.monotonic() - start
            code = run_command(expand(self.args.run, scalars, lists), self.args.root, log_handle, timeout)

        seconds = time.monotonic() - start
        if code is None:
            return test, "TIMEOUT", f"no end within {timeout:g} s", seconds
        if code != 0:
            return test, "FAIL", f"exit code {code}", seconds
        reason = judge_log(log_path)
        if reason:
            return test, "FAIL", reason, seconds
        return test, "PASS", "", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--list", action="append", required=True, help="test list, may repeat")
    parser.add_argument("--run", required=True, help="command template that runs one test")
    parser.add_argument("--build", default="", help="command template that builds an executable first")
    parser.add_argument("--check-build", default="", help="command template that only compiles, run ahead of each test")
    parser.add_argument("--random-init", default="", help="words added for random-init=MODULE")
    parser.add_argument("--known-issues", default="")
    parser.add_argument("--root", default=".", help="folder the commands run in")
    parser.add_argument("--log-dir", default="build/test")
    parser.add_argument("--build-dir", default="build/test/exe")
    parser.add_argument("--results", default="", help="write name, status and reason as TSV")
    parser.add_argument("--only", action="append", default=[], help="run only these tests (repeat, or separate by commas)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=300.0, help="seconds a test")
    parser.add_argument("--build-timeout", type=float, default=900.0, help="seconds a build")
    args = parser.parse_args()

    args.root = os.path.abspath(args.root)
    args.log_dir = os.path.abspath(args.log_dir)
    args.build_dir = os.path.abspath(args.build_dir)
    os.makedirs(args.log_dir, exist_ok=True)

    tests = []
    for path in args.list:
        if not os.path.exists(path):
            sys.exit(f"test list {path} is missing")
        tests.extend(read_list(path))
    names = [test.name for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit("tests named twice: " + " ".join(duplicates))
    if args.only:
        args.only = [name for words in args.only for name in words.split(",") if name]
        unknown = sorted(set(args.only) - set(names))
        if unknown:
            sys.exit("no such test: " + " ".join(unknown))
        tests = [test for test in tests if test.name in args.only]
    if not tests:
        sys.exit("no test to run")
    if args.random_init == "" and any(test.random_init for test in tests):
        sys.exit("a test asks for random-init, but no --random-init template was given")
    takes_build_args = args.build or any(field in args.run for field in ("{args}", "{build_args}"))
    if not takes_build_args:
        for test in tests:
            build_args, _ = split_words(test.words)
            if build_args:
                sys.exit(f"{test.source}: {' '.join(build_args)} needs a build, but this run has a built executable")

    known = read_known_issues(args.known_issues)
    runner = Runner(args)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        if args.build:
            # builds run first, one per distinct executable
            build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=1)
            for test in tests:
                build_args, _ = split_words(test.words + runner.init_words(test))
                runner.build_futures[id(test)] = build_pool.submit(runner.build, test, build_args)
        futures = [pool.submit(runner.run, test) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, status, reason, seconds = future.result()
            if test.name in known:
                status = "XPASS" if status == "PASS" else "XFAIL"
                reason = (reason + "; " if reason else "") + "known issue: " + known[test.name]
            results.append((test, status, reason, seconds))
            detail = f"  {reason}" if reason else ""
            print(f"{status:11s} {test.name:32s} {seconds:7.1f} s{detail}", flush=True)
        if args.build:
            build_pool.shutdown()

    if args.results:
        with open(args.results, "w", encoding="utf-8") as handle:
            for test, status, reason, seconds in sorted(results, key=lambda item: item[0].name):
                handle.write(f"{test.name}\t{status}\t{seconds:.1f}\t{reason}\n")

    passed = sum(1 for result in results if result[1] in ("PASS", "XPASS"))
    failed = sum(1 for result in results if result[1] not in ("PASS", "XPASS", "XFAIL"))
    known_failing = sum(1 for result in results if result[1] == "XFAIL")
    known_passing = sum(1 for result in results if result[1] == "XPASS")
    print(f"Logs are in {os.path.relpath(args.log_dir)}")
    if known_failing or known_passing:
        print(f"Known issues: {known_failing} still failing, {known_passing} now passing")
    print(f"Total: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
