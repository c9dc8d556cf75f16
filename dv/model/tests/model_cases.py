#!/usr/bin/env python3
# Case generation check

import os
import re
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from gbf import cases  # noqa: E402

NAME = "model_cases"
ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
CASES = os.path.join(ROOT, "dv", "tests", "cases")
OUT = os.environ.get("GBF_CASES_OUT", os.path.join(ROOT, "build", "cases"))

HOST_PATTERNS = [
    re.compile(r"^W [0-9a-f]{3} [0-9a-f]{8}$"),
    re.compile(r"^WE [0-9a-f]{3} [0-9a-f]{8}$"),
    re.compile(r"^R [0-9a-f]{3} [0-9a-f]{8} [0-9a-f]{8}$"),
    re.compile(r"^READ_AT [0-9a-f]{3} [0-9a-f]{8} [0-9a-f]{8} [0-9a-f]+$"),
    re.compile(r"^WAIT_VOLUME [0-9a-f]+$"),
    re.compile(r"^WAIT_STOPPED$"),
    re.compile(r"^DRAIN_STOPPED$"),
    re.compile(r"^DRAIN_VOLUME [0-9a-f]+$"),
    re.compile(r"^RESTART_STOPPED$"),
    re.compile(r"^WAIT_STREAM [0-9a-f]+$"),
    re.compile(r"^STREAM_READY [0-9a-f]+$"),
    re.compile(r"^CHECK_RECORDS$"),
    re.compile(r"^INJECT_TBL [0-7] [0-9a-f]+$"),
    re.compile(r"^PLANT_TBL [0-7] [0-9a-f]+$"),
    re.compile(r"^INJECT_FETCH [0-7] [0-9a-f]+$"),
    re.compile(r"^IRQ [01]$"),
]
VIEW = re.compile(r"^[0-9]+ [01] view_v[0-9]+_t[01]\.hex$")
RECORD = re.compile(r"^[0-9a-fx]{8} [0-9a-fx]{8}( optional)?$")
MEMORY = re.compile(r"^[0-9a-f]{8} [0-9a-fx]{32}$")


def check_case(name, outdir, problems):
    config = {}
    with open(os.path.join(outdir, "config.txt")) as handle:
        for line in handle:
            key, value = line.strip().split("=", 1)
            config[key] = value
    for key in ("rows", "cols", "depth", "channels", "samples", "volumes", "trig_delay", "link_skew_0"):
        if key not in config:
            problems.append(f"{name}: config.txt has no {key}")
    channels = int(config["channels"])
    samples = int(config["samples"])

    with open(os.path.join(outdir, "host.txt")) as handle:
        host = handle.read().splitlines()
    bad = [line for line in host if not any(p.match(line) for p in HOST_PATTERNS)]
    if bad:
        problems.append(f"{name}: host.txt line '{bad[0]}'")
    # Check the records at the end, or after each stop that drains them, and
    # after each injection
    drains = host.count("DRAIN_STOPPED")
    checks = max(drains, 1) + sum(1 for line in host if line.startswith(("INJECT_TBL", "INJECT_FETCH")))
    if host.count("CHECK_RECORDS") != checks or ("WAIT_STOPPED" not in host and drains == 0):
        problems.append(f"{name}: host.txt has no stop or not {checks} CHECK_RECORDS")

    # Echo files: one line per sample index, every element as 4 hex digits
    echoes = sorted(f for f in os.listdir(outdir) if f.startswith("echo_"))
    volumes = int(config.get("volumes", "1"))
    if bool(echoes) != (volumes > 0):
        problems.append(f"{name}: {len(echoes)} echo files for {volumes} volumes")
    for echo_file in echoes[:2]:
        with open(os.path.join(outdir, echo_file)) as handle:
            lines = handle.read().splitlines()
        if len(lines) != samples or any(len(line.split()) != channels for line in lines):
            problems.append(f"{name}: {echo_file} is not {samples} lines of {channels} words")
        elif any(len(word) != 4 or int(word, 16) >> 14 for word in lines[0].split()):
            problems.append(f"{name}: {echo_file} has a word that is not 14-bit hex")

    with open(os.path.join(outdir, "expected_mem.txt")) as handle:
        memory = handle.read().splitlines()
    addresses = [int(line.split()[0], 16) for line in memory]
    if any(not MEMORY.match(line) for line in memory) or any(a % 16 for a in addresses):
        problems.append(f"{name}: expected_mem.txt format")
    # A ring of buffers reuses addresses, so look for repeats within each volume
    volume_addresses = []
    for line, address in zip(memory, addresses):
        if line.endswith("47424656") or not volume_addresses:
            volume_addresses.append([])
        volume_addresses[-1].append(address)
    if any(len(set(group)) != len(group) for group in volume_addresses):
        problems.append(f"{name}: expected_mem.txt lists an address twice in one volume")
    magic = sum(1 for line in memory if line.endswith("47424656"))
    if (magic < 1) != (volumes == 0):
        problems.append(f"{name}: {magic} volume headers in expected_mem.txt for {volumes} volumes")

    with open(os.path.join(outdir, "expected_records.txt")) as handle:
        records = handle.read().splitlines()
    if any(not RECORD.match(line) for line in records):
        problems.append(f"{name}: expected_records.txt format")
    if volumes == 0 and not records:
        problems.append(f"{name}: no volume and no record expected")
    # Check the live view planes
    planes = []
    view_path = os.path.join(outdir, "view.txt")
    if os.path.exists(view_path):
        with open(view_path) as handle:
            planes = handle.read().splitlines()
        if not planes or any(not VIEW.match(line) for line in planes):
            problems.append(f"{name}: view.txt format")
        for line in planes:
            with open(os.path.join(outdir, line.split()[2])) as handle:
                rows = handle.read().splitlines()
            if len(rows) != 512 or any(len(row.split()) != 512 for row in rows):
                problems.append(f"{name}: {line.split()[2]} is not 512 rows of 512 pixels")
        waits = [int(line.split()[1], 16) for line in host if line.startswith("WAIT_STREAM")]
        if not waits or waits[-1] != len(planes):
            problems.append(f"{name}: host.txt does not wait for all {len(planes)} planes")
    print(f"{NAME}: {name}: {len(host)} host actions, {len(echoes)} echo files, {len(memory)} memory words, "
          f"{magic} headers, {len(records)} records, {len(planes)} live view planes", flush=True)


def main():
    start_time = time.time()
    problems = []
    names = sorted(f[:-5] for f in os.listdir(CASES) if f.endswith(".json"))
    print(f"{NAME}: {len(names)} cases into {OUT}", flush=True)
    for name in names:
        outdir = os.path.join(OUT, name)
        try:
            cases.generate(os.path.join(CASES, name + ".json"), outdir)
        except (ValueError, KeyError) as error:
            problems.append(f"{name}: {error}")
            continue
        check_case(name, outdir, problems)
    print(f"{NAME}: {time.time() - start_time:.1f} s")
    if problems:
        print(f"FAIL {NAME}: {len(problems)} problems, first: {problems[0]}")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
