#!/usr/bin/env python3
# ============================================================================
# cover_points.py
# Cover points of the test plan over the top-level runs
# ============================================================================
"""Merges the user coverage files of the top-level tests and checks every
cover point of the test plan for at least one hit.

Usage: cover_points.py [--build small|large] [--sweeps] [--pilot] [--large-only] [--merged FILE]
                       DATA ...

DATA is a coverage file or a folder of them. One line per group gives the
bins hit and the bins enforced. The exit status is non-zero when no file is
found, the merge fails or disagrees with the files, a line cannot be parsed,
a group or bin of the plan is missing from the data, a bin is in the data
but not in the plan, or a bin of the plan was never hit.
"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys
import tempfile

# ----------------------------------------------------------------------------
# Plan
# ----------------------------------------------------------------------------
PHASES = [f"phase[{p}]" for p in range(4)]

PLAN = {
    "apb_cg": {
        "access_cp": [
            "global_read", "global_write", "global_write_error",
            "config_read", "config_write",
            "command_read", "command_write", "command_write_error",
            "status_read", "status_read_error", "status_write", "status_write_error",
            "unmapped_read_error", "unmapped_write_error",
            "absent_read_error", "absent_write_error",
        ],
        "region_reset_cp": [
            "global_running", "config_running", "config_reset", "command_running",
            "command_reset", "status_running", "status_reset", "unmapped_running",
            "unmapped_reset", "absent_running",
        ],
        "waits_cp": ["none", "waited"],
    },
    "command_cg": {
        "apply_cp": ["issued"],
        "commit_cp": ["issued"],
        "snapshot_cp": ["issued"],
        "clear_cp": ["issued"],
        "mimo_reinit_cp": ["issued"],
        "sweep_start_cp": ["issued"],
        "phase_cp": PHASES,
        "in_reset_cp": ["refused"],
        "first_after_cp": ["accepted"],
        "apply_phase": [f"issued_x_{p}" for p in PHASES],
        "commit_phase": [f"issued_x_{p}" for p in PHASES],
    },
    "reset_cg": {
        "kind_cp": ["pin", "soft_bit", "both", "global_reset"],
        "traffic_cp": ["idle", "busy"],
        "kind_traffic": [f"{k}_x_{t}" for k in ("pin", "soft_bit", "both", "global_reset")
                         for t in ("idle", "busy")],
    },
    "word_cg": {
        "valid_cp": ["all_valid", "none", "partial"],
        "in_reset_cp": ["running", "reset"],
        "valid_reset": [f"{v}_x_{r}" for v in ("all_valid", "none", "partial")
                        for r in ("running", "reset")],
    },
    "counter_cg": {
        "counter_cp": [f"{c}_{v}" for c in ("bank_swaps", "fft_ovf", "ifft_ovf", "farrow_clamps",
                                             "words_invalid", "cycle_slips", "fec_sats",
                                             "dbp_sats")
                       for v in ("zero", "counted")],
    },
    "stats_cg": {
        "statistics_cp": ["snapshot_only", "clear_only", "snapshot_clear"],
    },
    "irq_cg": {
        "source_cp": ["bank_swap", "fft_saturated", "ifft_saturated", "farrow_clamped",
                      "cycle_slip", "soft_saturated", "word_invalid", "sweep_result",
                      "clear_meets_event", "dbp_saturated"],
    },
    "dbp_enable_cg": {
        "change_cp": ["off_to_on_at_boundary", "on_to_off_at_boundary"],
    },
    "dbp_word_cg": {
        "q_high_cp": ["saturated"],
        "q_low_cp": ["saturated"],
        "wrap_over_cp": ["wrapped"],
        "wrap_under_cp": ["wrapped"],
    },
    "dbp_limit_cg": {
        "limit_cp": [f"{field}_{end}" for field in [f"tap{k}" for k in range(9)] + ["xi"]
                     for end in ("most", "least")],
    },
    "sweep_cg": {
        "sweep_cp": ["start_refused", "result_checked", "result_after_wait", "request_dropped",
                     "result_applied"],
    },
    "pilot_cg": {
        "state_cp": [f"{p}_{s}" for p in ("x", "y") for s in ("off", "search", "verify", "locked")],
        "exchanged_cp": ["x_exchanged", "y_exchanged"],
        "event_cp": ["lock", "loss"],
        "counter_cp": ["errors_zero", "errors_counted", "losses_zero", "losses_counted"],
        "commit_cp": ["while_locked", "unchanged_while_locked"],
        "reset_cp": ["during_scan", "while_locked"],
        "lock_cp": ["both_same_word"],
    },
}

CHANNELS = {"small": 2, "large": 4}
PORT_GROUP = "port_chk"
PORT_COVER = "accepted_word_cover"

# Bins that the specification rules out in one build
SMALL_BLOCK = "a block is one clock in the small build, so the phase is always 0"
EXCLUDED = {
    "small": {
        ("apb_cg", "waits_cp", "waited"):
            "the small build never holds a COMMIT, so no transfer waits",
        **{("command_cg", "phase_cp", p): SMALL_BLOCK for p in PHASES[1:]},
        **{("command_cg", "apply_phase", f"issued_x_{p}"): SMALL_BLOCK for p in PHASES[1:]},
        **{("command_cg", "commit_phase", f"issued_x_{p}"): SMALL_BLOCK for p in PHASES[1:]},
    },
    "large": {},
}

# Bins that only a sweep to its result reaches, left out unless --sweeps
SWEEP_ONLY = ("a sweep to its result takes about 102,000 clocks (243,000 in the large build) "
              "and runs only outside CI")
SWEEP_BINS = {
    ("irq_cg", "source_cp", "sweep_result"): SWEEP_ONLY,
    **{("sweep_cg", "sweep_cp", b): SWEEP_ONLY
       for b in ("result_checked", "result_after_wait", "request_dropped", "result_applied")},
}

# Bins that only the pilot scenarios outside CI reach, left out unless --pilot
PILOT_COMMIT_ONLY = ("only pilot_commit changes the pilot settings under a lock, and it runs "
                     "under make test-long-pilot outside CI")
PILOT_UNCHANGED_ONLY = ("only pilot_word_edges commits unchanged pilot settings under a lock, "
                        "and it runs under make test-long-pilot outside CI")
PILOT_RESET_ONLY = ("only pilot_reset resets a channel under a lock, and it runs under "
                    "make test-long-pilot outside CI")
PILOT_BINS = {
    ("pilot_cg", "commit_cp", "while_locked"): PILOT_COMMIT_ONLY,
    ("pilot_cg", "commit_cp", "unchanged_while_locked"): PILOT_UNCHANGED_ONLY,
    ("pilot_cg", "reset_cp", "while_locked"): PILOT_RESET_ONLY,
}


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
def data_files(paths):
    files = []
    for path in map(pathlib.Path, paths):
        if path.is_dir():
            files += sorted(path.glob("*.dat"))
        elif path.is_file():
            files.append(path)
    return files


def merge(files, merged):
    command = ["verilator_coverage", "--write", str(merged)] + [str(f) for f in files]
    try:
        result = subprocess.run(command, capture_output=True, text=True, check=False)
    except FileNotFoundError:
        sys.exit("FAIL cover points: verilator_coverage not found")
    if result.returncode != 0 or not merged.is_file():
        sys.exit(f"FAIL cover points: merge failed\n{result.stdout}{result.stderr}")


def read_points(path):
    """Returns (key fields, count) for every point of one coverage file."""
    points = []
    line_format = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = line_format.match(line)
        if not match:
            sys.exit(f"FAIL cover points: {path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def plan_bins(fields):
    """Maps a point to (group, coverpoint, bin), or None when it is not one
    of the plan's."""
    page = fields.get("page", "")
    hierarchy = fields.get("h", "")
    if page.startswith("v_covergroup/"):
        name = hierarchy.split("__vlAnonCG_")[-1]
        parts = name.split(".", 2)
        if len(parts) == 3 and parts[0] in PLAN:
            return tuple(parts)
    elif page.startswith("v_user/"):
        # A generated scope is joined to the name by "." or "__DOT__"
        match = re.search(r"([A-Za-z0-9_\[\]*]+?)(?:\.|__DOT__)" + PORT_COVER + "$", hierarchy)
        if match:
            return (PORT_GROUP, PORT_COVER, match.group(1))
    return None


# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", choices=sorted(CHANNELS), default="small")
    parser.add_argument("--merged", type=pathlib.Path)
    parser.add_argument("--sweeps", action="store_true",
                        help="enforce the bins that only sweep runs reach")
    parser.add_argument("--pilot", action="store_true",
                        help="enforce the bins that only the pilot scenarios outside CI reach")
    parser.add_argument("--large-only", action="store_true",
                        help="check only the bins that the small build rules out")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    files = data_files(args.data)
    if not files:
        sys.exit("FAIL cover points: no coverage data in " + " ".join(args.data))
    with tempfile.TemporaryDirectory() as scratch:
        merged = args.merged or pathlib.Path(scratch) / "merged.dat"
        merge(files, merged)
        points = read_points(merged)

    plan = {group: dict(cover) for group, cover in PLAN.items()}
    plan[PORT_GROUP] = {
        PORT_COVER: [f"g_cover_{c}" for c in range(CHANNELS[args.build])]
    }
    excluded = dict(EXCLUDED[args.build])
    if not args.sweeps:
        excluded.update(SWEEP_BINS)
    if not args.pilot:
        excluded.update(PILOT_BINS)
    if args.large_only:
        # The large-build runs hit only the bins that need its block phases
        # and held transfers, so the rest of the plan is left to the small data
        small_only = set(EXCLUDED["small"])
        for group, cover_points in plan.items():
            for cover, names in cover_points.items():
                for name in names:
                    key = (group, cover, name)
                    if key not in small_only and key not in excluded:
                        excluded[key] = "checked over the small-build data"

    hits = collections.Counter()
    seen = set()
    for fields, count in points:
        key = plan_bins(fields)
        if key is None:
            continue
        seen.add(key)
        hits[key] += count

    # The merge must agree with the sum of the runs
    failures = []
    summed = collections.Counter()
    for path in files:
        for fields, count in read_points(path):
            key = plan_bins(fields)
            if key is not None:
                summed[key] += count
    for key in sorted(set(summed) | set(hits)):
        if summed[key] != hits[key]:
            failures.append(f"{'.'.join(key)}: {hits[key]} hits merged, {summed[key]} in the runs")
    for key in sorted(seen):
        group, cover, name = key
        if name not in plan[group].get(cover, []):
            failures.append(f"{group}.{cover}.{name}: in the data, not in the plan")

    print(f"{len(files)} coverage files, {args.build} build")
    for group, cover_points in plan.items():
        if not any(key[0] == group for key in seen):
            failures.append(f"{group}: group missing from the data")
        enforced = 0
        hit = 0
        left_out = 0
        for cover, names in cover_points.items():
            for name in names:
                key = (group, cover, name)
                if key in excluded:
                    left_out += 1
                    continue
                enforced += 1
                if key not in seen:
                    failures.append(f"{group}.{cover}.{name}: bin missing from the data")
                elif hits[key] == 0:
                    failures.append(f"{group}.{cover}.{name}: never hit")
                else:
                    hit += 1
        print(f"{group:<12} {hit:>3} of {enforced:>3} bins hit, {left_out} left out")
    by_reason = collections.defaultdict(list)
    for (group, cover, name), reason in sorted(excluded.items()):
        by_reason[reason].append(f"{group}.{cover}.{name}")
    for reason, keys in by_reason.items():
        print(f"left out because {reason}: {', '.join(keys)}")

    for failure in failures:
        print("FAIL " + failure)
    if failures:
        print(f"FAIL cover points: {len(failures)} problems")
        return 1
    print("PASS cover points")
    return 0


if __name__ == "__main__":
    sys.exit(main())
