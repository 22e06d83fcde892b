#!/usr/bin/env python3
# ============================================================================
# seq.py
# Prove a sequential mutant equivalent from reset
# ============================================================================
"""Proves one row of the mutant table equivalent with a miter in SymbiYosys.

The harness holds the original module and its mutated copy, with the same
inputs and reset asserted in the first clock, and asserts signals of the two
copies equal at every clock. A whole proof asserts every output. A cone proof
first checks on the mutated netlist that the edit reaches the outputs only
through the asserted signals, and then drives the signals that feed the
mutated logic from outside its fan-out from one shared free source. A
control run then applies the row's control edit to both copies, which
uncovers the mutated state, and a bounded run of it must find a trace from
reset, so a vacuous flow cannot pass. A settling proof, for a mutant whose
copies differ only in the clocks after reset, is described under Settling
proof below. Exits 0 only when every proof passes unbounded and every
control is refuted.
"""

import argparse
import csv
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.dont_write_bytecode = True
sys.path.insert(0, str(HERE.parent))
from run_mutants import TABLE, apply, edit, unit_files  # noqa: E402

SUFFIX = "_mutant"
SETTLE = "settle"

# ----------------------------------------------------------------------------
# Proof of each row
# ----------------------------------------------------------------------------
# A "whole" proof asserts every output of the level module equal in the two
# copies. A "cone" proof first checks on the mutated netlist that the fan-out
# of the source registers (the only registers whose next state the edit
# changes) reaches no output but through the checked signals, with boundary
# registers treated as cut, and that the free signals lie outside it. The
# free signals are then driven from one shared source in both copies and
# only the checked signals are asserted equal. Outside the fan-out the two
# copies are the same netlist with the same inputs, so their signals there
# are equal and a shared free source covers every value they can take.
# chain: further files of the level whose modules are renamed in the copy.
# params: one proof per parameter set. control: (file, old, new) applied to
# both copies, a bounded run of which must find a trace from reset.
# A whole proof may also cut free signals, which a free check first shows to
# lie outside the fan-out of the source registers on the mutated netlist.
FFT_CONTROL = ("rtl/fft/bmj_fft.sv",
               "assign ovf_last_s0     = ovf_in_block_s0 && (32'(ovf_count_s0) == CLOCKS - 1);",
               "assign ovf_last_s0     = (32'(ovf_count_s0) == CLOCKS - 1);")
# A "load" proof splits the frequency estimator rows in two. A query on the
# mutated netlist checks that the mutated register reaches the outputs only
# through registers that load a function of the step under the load enable,
# and a small miter then proves the step and load registers and the plain
# copies of the step (pend_step_q and applied_step_q) equal in both copies.
# query_control: (file, old, new) applied to the queried copy, which the
# query must reject.
FOE_LOAD = {
    "harness": "bmj_foe_seq.sv",
    "chain": [],
    "level": "bmj_foe",
    "method": "load",
    "free": ["angle", "angle_valid"],
    "engine": "abc pdr",
    "depth": 20,
    "control_depth": 8,
}
PROOFS = {
    # Block sizes of the instances (clocks per block 4, 1, 32 and 8), reduced
    # in points and lanes, which the saturation flag logic does not read
    "M01": {
        "harness": "bmj_fft_seq.sv",
        "chain": [],
        "level": "bmj_fft",
        "method": "cone",
        "params": [{"POINTS": 16, "LANES": 4}, {"POINTS": 16, "LANES": 16},
                   {"POINTS": 256, "LANES": 8}, {"POINTS": 64, "LANES": 8}],
        "source": ["ovf_sticky_q"],
        "boundary": [],
        "free": ["ovf_first_s0", "ovf_word_s0"],
        "checked": ["out_ovf"],
        "engine": "abc pdr",
        "depth": 40,
        "control_depth": 40,
        "control": FFT_CONTROL,
    },
    "M11": {
        "harness": "bmj_farrow_seq.sv",
        "chain": ["rtl/farrow/bmj_farrow.sv"],
        "level": "bmj_farrow",
        "method": "whole",
        "params": [{}],
        "engine": "smtbmc yices",
        "depth": 10,
        "control_depth": 10,
        "control": ("rtl/farrow/bmj_farrow.sv",
                    "assign clamp_event_s0 = clamp_s0 && side_s0.first && side_s0.valid;",
                    "assign clamp_event_s0 = clamp_s0;"),
    },
    # The ADC interface at 4 samples per clock, the least that keeps one
    # statistic term per loop, with the DC-corrected samples of stage s3 cut
    # to one shared free source. They lie outside the fan-out of the gain
    # register, which the free check shows. The copies differ only in the
    # clocks after reset, so the proof is split in time (see Settling proof).
    "M16": {
        "harness": "bmj_adc_seq.sv",
        "chain": ["rtl/adc/bmj_adc_if.sv"],
        "level": "bmj_adc_if",
        "method": "whole",
        "params": [{"SAMPLES": 4}],
        "source": ["g_pol*.u_loop.out_gain"],
        "free": ["dc_pol_samples_s3"],
        "engine": SETTLE,
        "depth": 16,
        "held": "bmj_adc_held.sv",
        "harness_registers": ["initial_q", "clock_q"],
        # The sideband leaves one clock early, which the induction must find
        "held_control": ("rtl/adc/bmj_adc_if.sv",
                         ".STAGES(LAT_ADC_IF)",
                         ".STAGES(LAT_ADC_IF - 1)"),
        "control": ("rtl/adc/bmj_adc_pol_loop.sv",
                    "out_gain <= GAIN_W'((gain_copy_q + GSTATE_W'(1 << (GAIN_DROP - 1))) >>> GAIN_DROP);",
                    "out_gain <= out_gain;"),
    },
    # The loop's extra pass writes an element past the end of the filter
    # output, which is ignored. The control moves that write onto sample 0
    # in both copies with a zero value, where the mutant's extra pass then
    # shows. Its operands lie past the end too and are undefined, which
    # synthesis may take as any value, so the control does not use them.
    # The model at 128 samples per clock ran out of memory, so the proof runs
    # at 16 and 32, where the extra pass is the same edit.
    "M36": {
        "harness": "bmj_dbp_filter_seq.sv",
        "chain": [],
        "level": "bmj_dbp_filter",
        "method": "whole",
        "params": [{"SAMPLES": 16}, {"SAMPLES": 32}],
        "engine": "smtbmc yices",
        "depth": 10,
        "control_depth": 10,
        "control": ("rtl/dbp/bmj_dbp_filter.sv",
                    "filter_s7[n] <= (FILTER_W'(partial_s6[n][0]) + FILTER_W'(partial_s6[n][1]))",
                    "filter_s7[(n == SAMPLES) ? 0 : n] <= (n == SAMPLES) ? '0 : "
                    "(FILTER_W'(partial_s6[n][0]) + FILTER_W'(partial_s6[n][1]))"),
    },
    # The load bit is set in more clocks, and every register it enables
    # reloads a function of the unchanged step
    "M24": dict(FOE_LOAD,
                params=[{"STEP_HELD": 1}],
                query="load",
                control=("rtl/foe/bmj_foe.sv",
                         "if (angle_valid && cfg.foe_en) begin",
                         "if (angle_valid) begin"),
                query_control=("rtl/foe/bmj_foe.sv",
                               "out_step <= PHASE_W'((est_step_q + STATUS_HALF) >>> STATUS_SHIFT);",
                               "out_step <= PHASE_W'((angle + STATUS_HALF) >>> STATUS_SHIFT);")),
    # The step may change unflagged, and is read only under the load bit
    "M32": dict(FOE_LOAD,
                params=[{"STEP_HELD": 0}],
                query="step",
                control=("rtl/foe/bmj_foe.sv",
                         "est_load_q <= angle_valid && cfg.foe_en;",
                         "est_load_q <= cfg.foe_en;"),
                query_control=("rtl/foe/bmj_foe.sv",
                               "word_phase_q <= word_phase_q + (applied_step_q << SYMS_LOG2);",
                               "word_phase_q <= word_phase_q + (est_step_q << SYMS_LOG2);")),
}

# Parameters of the harness that the level module does not take
HARNESS_ONLY = {"STEP_HELD", "SETTLE_CLOCKS"}


def write_copies(row, proof, tree, with_control, query_control=False, held_control=False):
    """Writes the sources of both copies, and returns (gold, gate) paths."""
    if tree.exists():
        shutil.rmtree(tree)
    names = unit_files(row["unit"])
    gate_names = [row["file"]] + proof["chain"]

    gold, gate = [], []
    for name in names:
        target = tree / "gold" / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)
        gold.append(target)
    for name in gate_names:
        target = tree / "gate" / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)
        gate.append(target)

    if not apply(row, tree / "gate"):
        raise RuntimeError(f"{row['id']}: line not found in {row['file']}")
    if with_control:
        file, old, new = proof["control"]
        for side in ("gold", "gate"):
            if not edit(tree / side / file, old, new):
                raise RuntimeError(f"{row['id']}: control line not found in {file}")
    if held_control:
        file, old, new = proof["held_control"]
        if not edit(tree / "gate" / file, old, new):
            raise RuntimeError(f"{row['id']}: held control line not found in {file}")
    if query_control:
        file, old, new = proof["query_control"]
        if not edit(tree / "gate" / file, old, new):
            raise RuntimeError(f"{row['id']}: query control line not found in {file}")

    # Rename every module of the mutated files, and their instances
    modules = [re.search(r"^module\s+(\w+)", path.read_text(), re.M).group(1) for path in gate]
    for path in gate:
        text = path.read_text()
        for module in modules:
            text = re.sub(rf"\b{module}\b", module + SUFFIX, text)
        path.write_text(text)
    return gold, gate


def param_args(params, harness):
    return " ".join(f"-G {name}={value}" for name, value in params.items()
                    if harness or name not in HARNESS_ONLY)


def read_lines(top, params, files, harness=False):
    """Yosys lines that read the copies and flatten TOP."""
    return [
        "plugin -i slang",
        f"read_slang --top {top} {param_args(params, harness)} "
        + " ".join(str(path) for path in files),
        f"prep -top {top}",
        "flatten",
    ]


def run_yosys(work, name, lines):
    """Runs a Yosys script in WORK. Returns (exit code, log text, seconds)."""
    script = work / f"{name}.ys"
    script.write_text("\n".join(lines) + "\n")
    start = time.monotonic()
    result = subprocess.run(["yosys", "-l", str(work / f"{name}.log"), "-q", "-s", str(script)],
                            cwd=work, capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    seconds = time.monotonic() - start
    log = (work / f"{name}.log").read_text() if (work / f"{name}.log").exists() else ""
    return result.returncode, log, seconds


def cone_check(proof, params, gold, gate, work):
    """Checks the fan-out of the source registers on the mutated netlist."""
    top = proof["level"] + SUFFIX
    source = " ".join(f"w:{name}" for name in proof["source"])
    checked = " ".join(f"o:{name}" for name in proof["checked"])
    lines = read_lines(top, params, gold + gate) + ["opt_clean"]
    for name in proof["source"] + proof["boundary"] + proof["free"]:
        lines.append(f"select -assert-count 1 w:{name}")
    lines.append(f"select -set reach {source} %co*")
    # Every boundary register is reached, and no free signal is
    for name in proof["boundary"]:
        lines.append(f"select -assert-count 1 @reach w:{name} %i")
    for name in proof["free"]:
        lines.append(f"select -assert-none @reach w:{name} %i")
    if proof["boundary"]:
        lines.append("cutpoint " + " ".join(f"w:{name}" for name in proof["boundary"]))
    lines += [
        f"select -set cone {source} %co*",
        f"select -assert-none @cone o:* %i {checked} %d",
        "tee -q -o outputs.txt select -list @cone o:* %i",
        "tee -q -o registers.txt select -list @cone t:*dff* %i %x:+[Q] w:* %i",
    ]
    code, log, seconds = run_yosys(work, "cone", lines)
    if code != 0 or "End of script" not in log:
        return "FAIL", seconds, ""
    outputs = re.findall(rf"^{top}/(\S+)$", (work / "outputs.txt").read_text(), re.M)
    # Registers behind the cut boundary keep only an internal name
    registers = re.findall(rf"^{top}/([^$\s]\S*)$", (work / "registers.txt").read_text(), re.M)
    return "PASS", seconds, (f"outputs reached: {' '.join(outputs) or 'none'}; "
                             f"registers in the cone: {' '.join(registers)}")


def free_check(proof, params, gold, gate, work):
    """Checks on the mutated netlist that no free signal lies in the fan-out
    of the source registers."""
    top = proof["level"] + SUFFIX
    source = " ".join(f"w:{name}" for name in proof["source"])
    lines = read_lines(top, params, gold + gate) + ["opt_clean"]
    for name in proof["source"]:
        lines.append(f"select -assert-min 1 w:{name}")
    for name in proof["free"]:
        lines.append(f"select -assert-count 1 w:{name}")
    lines.append(f"select -set reach {source} %co*")
    for name in proof["free"]:
        lines.append(f"select -assert-none @reach w:{name} %i")
    code, log, seconds = run_yosys(work, "free", lines)
    if code != 0 or "End of script" not in log:
        return "FAIL", seconds
    return "PASS", seconds


# ----------------------------------------------------------------------------
# Load query
# ----------------------------------------------------------------------------
FLOP_TYPES = {"$dff", "$dffe", "$adff", "$adffe"}
# D at a zero step, with every enable set, equals the reset value of zero
ZERO_CHECK = ("sat -seq 2 -set rst_n 1 -set-at 1 est_step_q 0 -set-at 1 est_load_q 1 "
              "-set-at 1 pend_step_q 0 -set-at 1 offset_low_q 0 -set-at 1 offset_high_q 0 "
              "-set-at 1 offset_load_q 1 -prove-skip 1 -prove pend_step_q 0 -prove out_step 0 "
              "-prove offset_low_q 0 -prove offset_high_q 0 -prove applied_step_q 0 "
              "-prove offset_q 0 -show-ports")


class Netlist:
    """Bit-level view of one flattened module from the JSON netlist."""

    def __init__(self, module):
        self.names = {}
        for name, net in module["netnames"].items():
            for bit in net["bits"]:
                if isinstance(bit, int) and (bit not in self.names or name[0] != "$"):
                    self.names[bit] = name
        self.wires = {name: net["bits"] for name, net in module["netnames"].items()}
        self.outputs = {bit for port in module["ports"].values()
                        if port["direction"] == "output" for bit in port["bits"]}
        self.inputs = {bit for port in module["ports"].values()
                       if port["direction"] == "input" for bit in port["bits"]}
        self.cells = module["cells"]
        self.driver, self.readers = {}, {}
        for name, cell in self.cells.items():
            for port, bits in cell["connections"].items():
                for bit in bits:
                    if not isinstance(bit, int):
                        continue
                    if cell["port_directions"][port] == "output":
                        self.driver[bit] = name
                    else:
                        self.readers.setdefault(bit, []).append((name, port))

    def flop(self, name):
        return self.cells[name]["type"] in FLOP_TYPES

    def register(self, name):
        return self.names.get(self.cells[name]["connections"]["Q"][0], name)

    def fan_out(self, bits):
        """Flop inputs and output bits reached through logic only."""
        seen, stack, hits, outputs = set(), list(bits), set(), set()
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if bit in self.outputs:
                outputs.add(bit)
            for cell, port in self.readers.get(bit, []):
                if self.flop(cell):
                    hits.add((cell, port))
                    continue
                for out_port, out_bits in self.cells[cell]["connections"].items():
                    if self.cells[cell]["port_directions"][out_port] == "output":
                        stack.extend(b for b in out_bits if isinstance(b, int))
        return hits, outputs

    def fan_in(self, bits):
        """Flop outputs and input bits that the given bits read through logic."""
        seen, stack, leaves = set(), [b for b in bits if isinstance(b, int)], set()
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            cell = self.driver.get(bit)
            if cell is None or self.flop(cell):
                leaves.add(bit)
                continue
            for port, port_bits in self.cells[cell]["connections"].items():
                if self.cells[cell]["port_directions"][port] == "input":
                    stack.extend(b for b in port_bits if isinstance(b, int))
        return leaves


def enabled_by(net, cell, bit):
    """True when the flop loads exactly under the given bit, active high."""
    data = net.cells[cell]
    return (data["type"] in ("$dffe", "$adffe")
            and data["connections"]["EN"] == [bit]
            and int(str(data["parameters"]["EN_POLARITY"]), 2) == 1)


def reset_zero(net, cell):
    data = net.cells[cell]
    return data["type"] in ("$adff", "$adffe") and set(str(data["parameters"]["ARST_VALUE"])) == {"0"}


def query_step(net):
    """Every reader of the step loads under the load bit alone."""
    problems = []
    step, load = net.wires["est_step_q"], net.wires["est_load_q"]
    hits, outputs = net.fan_out(step)
    if outputs:
        problems.append("the step reaches an output through logic")
    readers = sorted({cell for cell, _ in hits})
    for cell, port in sorted(hits):
        if port != "D" or not enabled_by(net, cell, load[0]):
            problems.append(f"{net.register(cell)} reads the step on {port} "
                            "without the load bit as its enable")
    return problems, sorted({net.register(cell) for cell in readers})


def query_load(net):
    """Registers under the load bits reload functions of the step only."""
    problems = []
    step, load = net.wires["est_step_q"], net.wires["est_load_q"]
    delayed = net.wires["offset_load_q"]

    # Readers of the load bit
    hits, outputs = net.fan_out(load)
    if outputs:
        problems.append("the load bit reaches an output through logic")
    first = set()
    for cell, port in sorted(hits):
        if port == "EN" and enabled_by(net, cell, load[0]):
            first.add(cell)
        elif port == "D" and net.cells[cell]["connections"]["Q"] == delayed \
                and net.cells[cell]["connections"]["D"] == load \
                and net.cells[cell]["type"] == "$adff":
            pass
        else:
            problems.append(f"{net.register(cell)} reads the load bit on {port}")
    for cell in first:
        if not net.fan_in(net.cells[cell]["connections"]["D"]) <= set(step):
            problems.append(f"{net.register(cell)} loads more than a function of the step")

    # Readers of the delayed load bit
    hits, outputs = net.fan_out(delayed)
    if outputs:
        problems.append("the delayed load bit reaches an output through logic")
    first_bits = {bit for cell in first for bit in net.cells[cell]["connections"]["Q"]}
    second = set()
    for cell, port in sorted(hits):
        if port == "EN" and enabled_by(net, cell, delayed[0]):
            second.add(cell)
        else:
            problems.append(f"{net.register(cell)} reads the delayed load bit on {port}")
    for cell in second:
        if not net.fan_in(net.cells[cell]["connections"]["D"]) <= first_bits:
            problems.append(f"{net.register(cell)} loads more than the first registers")

    # Plain copies of the step, which the miter compares, and reset values
    copies = {net.register(cell): net.cells[cell]["connections"]["D"] for cell in first | second}
    if copies.get("pend_step_q") != step:
        problems.append("pend_step_q is not a plain copy of the step under the load bit")
    if copies.get("applied_step_q") != net.wires["pend_step_q"]:
        problems.append("applied_step_q is not a plain copy of pend_step_q")
    for cell in first | second | {net.driver[step[0]]}:
        if not reset_zero(net, cell):
            problems.append(f"{net.register(cell)} does not reset to zero")
    names = sorted({net.register(cell) for cell in first}) + ["|"] + \
        sorted({net.register(cell) for cell in second})
    return problems, names


def load_query(proof, params, gold, gate, work):
    """Runs the query of the row on the mutated netlist."""
    top = proof["level"] + SUFFIX
    lines = read_lines(top, params, gold + gate) + [
        "memory_map",
        "opt_dff",
        "opt_clean",
        "write_json netlist.json",
    ]
    if proof["query"] == "load":
        lines += ["async2sync", "dffunmap", "opt_clean", ZERO_CHECK]
    start = time.monotonic()
    code, log, _ = run_yosys(work, "query", lines)
    if code != 0 or "End of script" not in log:
        return "ERROR", time.monotonic() - start, "yosys failed"
    module = json.loads((work / "netlist.json").read_text())["modules"][top]
    check = query_load if proof["query"] == "load" else query_step
    problems, registers = check(Netlist(module))
    if proof["query"] == "load":
        if "model found: FAIL!" in log:
            problems.append("a register loads other than zero at a zero step")
        elif "no model found: SUCCESS!" not in log:
            return "ERROR", time.monotonic() - start, "the zero check did not finish"
    seconds = time.monotonic() - start
    if problems:
        return "FAIL", seconds, "; ".join(problems)
    return "PASS", seconds, "registers: " + " ".join(registers)


def sby_config(proof, params, gold, gate, task, work):
    joins = []
    if proof.get("free"):
        for name in proof["free"]:
            joins.append(f"connect -set u_gate.{name} u_gold.{name}")
        joins.append("cutpoint " + " ".join(f"w:u_gold.{name}" for name in proof["free"]))
    harness = HERE / proof["harness"]
    template = (HERE / "seq.sby").read_text()
    if proof["engine"] == SETTLE:
        mode, depth, engine = "bmc", 1, "abc bmc3"
    elif task == "control":
        mode, depth, engine = "bmc", proof["control_depth"], "smtbmc yices"
    else:
        mode, depth, engine = "prove", proof["depth"], proof["engine"]
    options = param_args(params, True)
    if proof["engine"] == SETTLE:
        options += f" -G SETTLE_CLOCKS={proof['depth']} -D BMJ_SETTLE -I {work}"
    return template.format(mode=mode,
                           depth=depth,
                           engine=engine,
                           harness=harness.stem,
                           params=options,
                           files=" ".join(str(p) for p in gold + gate + [harness]),
                           joins="\n".join(joins),
                           copies="\n".join(str(p) for p in gate))


def run_task(proof, params, gold, gate, work, task):
    config = work / f"{task}.sby"
    config.write_text(sby_config(proof, params, gold, gate, task, work))
    start = time.monotonic()
    result = subprocess.run(["sby", "-f", str(config)], cwd=work, capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    (work / f"{task}.log").write_text(result.stdout + result.stderr)
    verdict = verdict_of(work / task)
    if proof["engine"] == SETTLE and verdict == "PASS":
        verdict = settle_bounded(proof, work, task)
    return verdict, time.monotonic() - start


# ----------------------------------------------------------------------------
# Settling proof
# ----------------------------------------------------------------------------
# Where the copies differ only for some clocks after reset, the proof has two
# parts. A bounded run from reset checks the assertions at every clock up to
# clock D, and at clock D every register of the mutated copy against its
# twin in the original. The list of registers comes from the harness netlist,
# and a register without a twin fails the run. The bounded run is unrolled
# and swept for equivalent nodes by ABC, and SymbiYosys only writes its model.
# Then equivalence induction on the two level modules, with the reset held
# high, shows that every signal equal in one clock stays equal in the next.
# Together they cover every clock after reset, and a later reset returns both
# copies to a state that the bounded run starts from. Two controls must be
# refuted: the row's control edit in the bounded run, and an edit of the
# mutated copy outside reset in the induction.
FLOP_PREFIX = ("$dff", "$adff", "$sdff", "$aldff")


def settle_list(proof, params, gold, gate, work):
    """Writes the register comparisons at clock D. Returns (verdict, detail)."""
    harness = HERE / proof["harness"]
    lines = read_lines(harness.stem, params, gold + gate + [harness], harness=True) + [
        "opt_clean",
        "write_json settle.json",
    ]
    code, _, _ = run_yosys(work, "settle", lines)
    if code != 0:
        return "ERROR", "the harness netlist was not written"
    module = json.loads((work / "settle.json").read_text())["modules"][harness.stem]
    public = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name", 0):
            continue
        for bit in net["bits"]:
            if isinstance(bit, int):
                public.setdefault(bit, set()).add(name)
    # A register belongs to a copy by the names of its output bits or by
    # its cell name, and every register must belong to one
    names, missing = set(), []
    for cell, data in module["cells"].items():
        if not data["type"].startswith(FLOP_PREFIX):
            continue
        bits = [bit for bit in data["connections"]["Q"] if isinstance(bit, int)]
        known = set().union(*(public.get(bit, set()) for bit in bits))
        if not any(n.startswith(("u_gold.", "u_gate.")) for n in known | {cell}) and \
                "u_gold." not in cell and "u_gate." not in cell:
            if not known or not known <= set(proof["harness_registers"]):
                missing.append(cell)
            continue
        if "u_gate." not in cell and not any(n.startswith("u_gate.") for n in known):
            continue
        for bit in bits:
            twins = [n for n in public.get(bit, ()) if n.startswith("u_gate.")
                     and n.replace("u_gate.", "u_gold.", 1) in module["netnames"]]
            if twins:
                names.add(min(twins))
            else:
                missing.append(cell)
    if missing or not names:
        return "FAIL", f"registers not matched: {' '.join(sorted(set(missing))) or 'none found'}"
    (work / "settle.svh").write_text("".join(
        f"assert ({name.replace('u_gate.', 'u_gold.', 1)} == {name});\n" for name in sorted(names)))
    return "PASS", f"{len(names)} registers compared at clock {proof['depth']}"


def abc(script, work, name):
    start = time.monotonic()
    result = subprocess.run(["yosys-abc", "-c", script], cwd=work, capture_output=True,
                            text=True, env=dict(os.environ, TMPDIR="/tmp"))
    text = result.stdout + result.stderr
    (work / f"{name}.log").write_text(text)
    return text, time.monotonic() - start


def settle_bounded(proof, work, task):
    """Sweeps the unrolled model. PASS when every assertion output is
    constant, FAIL on a trace, ERROR otherwise."""
    model = work / task / "model" / "design_aiger.aig"
    if not model.exists():
        return "ERROR"
    text, _ = abc(f"read_aiger {model}; fold; strash; frames -F {proof['depth'] + 1} -i; "
                  "strash; iprove", work, f"{task}_unrolled")
    if re.search(r"^UNSATISFIABLE", text, re.M):
        return "PASS"
    if re.search(r"^SATISFIABLE", text, re.M):
        return "FAIL"
    return "ERROR"


def settle_induction(proof, params, gold, gate, work, name):
    """Equivalence induction of the level modules with the reset held high."""
    wrapper = HERE / proof["held"]
    level = proof["level"]
    # The wrapper of the mutated copy is the same file with its modules renamed
    gate_wrapper = work / "src" / "gate" / wrapper.name
    text = wrapper.read_text()
    for module in (f"{level}_held", level):
        text = re.sub(rf"\b{module}\b", module + SUFFIX, text)
    gate_wrapper.write_text(text)
    lines = [
        "plugin -i slang",
        f"read_slang --top {level}_held {param_args(params, False)} "
        + " ".join(str(path) for path in gold + [wrapper]),
        "design -stash gold",
        f"read_slang --top {level}_held{SUFFIX} {param_args(params, False)} "
        + " ".join(str(path) for path in gold + gate + [gate_wrapper]),
        f"design -copy-from gold -as {level}_held {level}_held",
        "proc",
        "async2sync",
        "opt -full",
        f"equiv_make {level}_held {level}_held{SUFFIX} equiv",
        "hierarchy -top equiv",
        "equiv_simple",
        "equiv_struct",
        "equiv_induct -seq 1",
        "equiv_status",
    ]
    code, log, seconds = run_yosys(work, name, lines)
    counts = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", log)
    if code != 0 or "End of script" not in log or not counts:
        return "ERROR", seconds, "yosys failed"
    proven, unproven = int(counts.group(1)), int(counts.group(2))
    detail = f"{proven} signals proved, {unproven} unproved"
    return ("PASS" if unproven == 0 and proven > 0 else "FAIL"), seconds, detail


def verdict_of(task_dir):
    """The status that sby wrote, or ERROR without one.

    A bounded control run has no induction engine, so a refutation is a
    plain FAIL and any solver or tool error stays an ERROR.
    """
    status = task_dir / "status"
    return status.read_text().split()[0] if status.exists() else "ERROR"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("build")
    parser.add_argument("--no-control", action="store_true", help="skip the control run")
    args = parser.parse_args()

    with TABLE.open() as f:
        rows = [r for r in csv.DictReader(f, delimiter="\t") if r["id"] == args.mutant]
    if len(rows) != 1 or args.mutant not in PROOFS:
        print(f"{args.mutant}: not one row in the table with a sequential proof")
        return 1
    row, proof = rows[0], PROOFS[args.mutant]

    status = 0
    for params in proof["params"]:
        label = ",".join(f"{k}={v}" for k, v in params.items()) or "defaults"
        folder = "_".join(f"{k}{v}" for k, v in params.items()) or "defaults"
        runs = [("mutant", False, "PASS")]
        if not args.no_control:
            runs.append(("control", True, "FAIL"))
        if proof["engine"] == SETTLE and not args.no_control:
            runs.append(("held_control", False, "FAIL"))
        if proof["method"] == "load":
            runs.insert(0, ("query", False, "PASS"))
            if not args.no_control:
                runs.append(("query_control", False, "FAIL"))
        for name, with_control, wanted in runs:
            work = pathlib.Path(args.build).resolve() / "seq" / args.mutant / folder / name
            gold, gate = write_copies(row, proof, work / "src", with_control,
                                      name == "query_control", name == "held_control")
            if name.startswith("query"):
                verdict, seconds, detail = load_query(proof, params, gold, gate, work)
                print(f"{args.mutant} {label} {name}: {verdict} in {seconds:.1f} s ({detail})")
                if verdict != wanted:
                    print(f"    see {work / 'query.log'}")
                    status = 1
                continue
            if proof["method"] == "cone" and not with_control:
                verdict, seconds, detail = cone_check(proof, params, gold, gate, work)
                print(f"{args.mutant} {label} cone: {verdict} in {seconds:.1f} s ({detail})")
                if verdict != "PASS":
                    print(f"    see {work / 'cone.log'}")
                    status = 1
                    continue
            if proof["method"] == "whole" and proof.get("free") and name == "mutant":
                verdict, seconds = free_check(proof, params, gold, gate, work)
                print(f"{args.mutant} {label} free: {verdict} in {seconds:.1f} s "
                      f"({' '.join(proof['free'])} outside the fan-out of "
                      f"{' '.join(proof['source'])})")
                if verdict != "PASS":
                    print(f"    see {work / 'free.log'}")
                    status = 1
                    continue
            if proof["engine"] == SETTLE and name != "control":
                verdict, seconds, detail = settle_induction(proof, params, gold, gate, work,
                                                            name + "_induction")
                print(f"{args.mutant} {label} {name} induction: {verdict} in {seconds:.1f} s "
                      f"({detail}, reset held high)")
                if verdict != wanted:
                    print(f"    see {work / (name + '_induction.log')}")
                    status = 1
                if name == "held_control":
                    continue
            if proof["engine"] == SETTLE:
                verdict, detail = settle_list(proof, params, gold, gate, work)
                if verdict != "PASS":
                    print(f"{args.mutant} {label} {name} registers: {verdict} ({detail})")
                    status = 1
                    continue
            task = "control" if with_control else "prove"
            verdict, seconds = run_task(proof, params, gold, gate, work, task)
            if proof["engine"] == SETTLE:
                how = (f"{detail}, every clock up to it unrolled from reset and swept, "
                       f"{proof['depth'] + 1} clocks")
            elif with_control:
                how = f"smtbmc yices, bounded to {proof['control_depth']}"
            elif proof["engine"].startswith("abc"):
                how = f"{proof['engine']}, unbounded"
            else:
                how = f"{proof['engine']}, k-induction depth {proof['depth']}"
            print(f"{args.mutant} {label} {name}: {verdict} in {seconds:.1f} s ({how})")
            if verdict != wanted:
                print(f"    see {work / (task + '.log')}")
                status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
