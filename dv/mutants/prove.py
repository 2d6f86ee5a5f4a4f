#!/usr/bin/env python3
# Mutant equivalence proof

import argparse
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run import ROOT, AmbiguousLine, apply, copy_tree, read_table  # noqa: E402

HERE = Path(__file__).resolve().parent

# Each proof keeps the instances below bvx_top that it needs and turns every other unit and
# every RAM array into a black box. Gold and mutant then share each black box, and the proof
# must show that its inputs are equal in every cycle, so a difference that reaches one is never
# hidden. The read register of every RAM stays in the kept logic.
PROOFS = {
    "m33": {
        "keep": ["u_reg"],
    },
    # The extra captures and read strobes of the mutant come in access and idle cycles, so the
    # registers they load differ there and are left unmatched. The phase and address decodes
    # and the registers of the protocol assumption are left unmatched too, so that the
    # induction computes them from the APB pins instead of taking them as free cut points.
    # The top-level ports, the black-box inputs and all other state must still match.
    "m31": {
        "keep": ["u_reg", "u_ero.u_stats"],
        "assume": "apb_protocol.sv",
        "unmatched": [
            "u_reg.u_apb_protocol.setup_before", "u_reg.u_apb_protocol.setup_address",
            "u_reg.u_apb_protocol.setup_write", "u_reg.map_selected", "u_reg.stats_selected",
            "u_reg.source_selected", "u_reg.stats_transmit", "u_reg.setup_phase", "u_reg.access_phase",
            "u_reg.read_data", "u_reg.map_read", "u_reg.map_read_data", "u_reg.map_read_word",
            "u_reg.stats_entry", "u_reg.stats_read_entry", "u_reg.stats_counter", "u_reg.stats_word",
            "u_reg.source_stats.read", "u_reg.source_stats.data",
            "u_reg.u_port_map_readback.read", "u_reg.u_port_map_readback.read_data",
            "u_reg.u_port_map_readback.array_data",
            "u_reg.u_receive_stats.read", "u_reg.u_receive_stats.read_data",
            "u_reg.u_receive_stats.u_readback.read", "u_reg.u_receive_stats.u_readback.read_data",
            "u_reg.u_receive_stats.u_readback.array_data",
            "u_reg.u_transmit_stats.read", "u_reg.u_transmit_stats.read_data",
            "u_reg.u_transmit_stats.u_readback.read", "u_reg.u_transmit_stats.u_readback.read_data",
            "u_reg.u_transmit_stats.u_readback.array_data",
            "u_ero.source_stats.read", "u_ero.source_stats.data",
            "u_ero.u_stats.read_port.read", "u_ero.u_stats.read_port.data", "u_ero.u_stats.read_event",
            "u_ero.u_stats.read_totals", "u_ero.u_stats.u_readback.read",
            "u_ero.u_stats.u_readback.read_data", "u_ero.u_stats.u_readback.array_data",
        ],
        "depth": 3,
    },
    # The buffer manager of the full configuration does not elaborate in the memory of the
    # build machine. The mutated loop runs over lanes times classes, which no configuration
    # changes, so the reduced one gives the same proof. Its own logic holds the loop, so the
    # engines below it become black boxes too, since mapping the arrays of the cell buffer
    # to flops alone takes more than 6 GB.
    "m44": {
        "keep": ["u_ibm"],
        "config": "reduced",
        "blackbox": ["bvx_ibm_alloc", "bvx_ibm_cells", "bvx_ibm_discard", "bvx_ibm_enqueue", "bvx_ibm_dequeue"],
    },
    # Every link instance shares the mutated transmit module, and its loop runs over the bytes
    # of one 128-bit link beat, which no configuration changes
    "m17": {
        "keep": ["g_link*"],
        "config": "reduced",
    },
}


# File list of each configuration
LISTINGS = {"full": "rtl/bvx_top.f", "reduced": "rtl/bvx_top_reduced.f"}


# List the design files, with the ideal RAM model in place of the wrapper
def expand(tree, listing):
    entries = []
    for entry in (tree / listing).read_text().split("\n"):
        entry = entry.strip()
        if entry.startswith("-f "):
            entries += expand(tree, entry[3:].strip())
        elif entry.startswith("+"):
            entries.append(entry)
        elif entry == "rtl/common/bvx_ram_1r1w.sv":
            entries.append(str(HERE / "ram_model.sv"))
        elif entry:
            entries.append(str(tree / entry))
    return entries


# Module selection of every module at or below an instance path
def below(path):
    return f"*$bvx_top.{path} *$bvx_top.{path}.* %u"


def side_script(tree, name, proof, work):
    listing = work / f"{name}.f"
    files = expand(tree, LISTINGS[proof.get("config", "full")])
    if proof.get("assume"):
        files.append(str(HERE / proof["assume"]))
    listing.write_text("\n".join(files) + "\n")
    keep = proof["keep"]
    opened = sorted({".".join(path.split(".")[:depth]) for path in keep
                     for depth in range(1, path.count(".") + 1)})
    units = " ".join(["*$bvx_top.*"] + [f"{below(path)} %d" for path in keep]
                     + [f"*$bvx_top.{path} %d" for path in opened])

    # Move the own logic of a unit that is opened only for a child into a black box as well
    glue = ""
    for index, path in enumerate(opened):
        children = {kept.split(".")[path.count(".") + 1] for kept in keep if kept.startswith(path + ".")}
        cells = " ".join([f"*$bvx_top.{path}/c:*"] + [f"*$bvx_top.{path}/c:{child} %d" for child in children])
        glue += f"submod -name bvx_proof_glue{index} {cells}\nblackbox bvx_proof_glue{index}\n"
    macros = "".join(f"blackbox {module}$*\n" for module in proof.get("blackbox", []))
    return (f"read_slang -f {listing} --top bvx_top --best-effort-hierarchy\n"
            f"hierarchy -top bvx_top\n"
            f"blackbox {units}\n"
            f"blackbox bvx_ram_array$*\n"
            f"{macros}"
            f"hierarchy -top bvx_top\n"
            f"proc\n"
            f"memory\n"
            f"chformal -lower\n"
            f"{glue}"
            f"flatten\n"
            f"opt_clean\n"
            f"rename bvx_top {name}\n"
            f"tee -o {work / name}.blackboxes select -list =A:blackbox\n"
            f"write_rtlil {work / name}.il\n"
            f"select {name}\n"
            f"write_rtlil -selected {work / name}_top.il\n")


# Widen a list of unmatched signals to every name that the flat netlists connect to one of them
# whole, because equiv_make pairs a signal under any of its names
def aliases(work, names):
    groups = {}

    def find(name):
        while groups.get(name, name) != name:
            name = groups[name]
        return name

    for side in ("gold_top.il", "gate_top.il"):
        for left, right in re.findall(r"^  connect \\(\S+) \\(\S+)$", (work / side).read_text(), re.MULTILINE):
            groups[find(left)] = find(right)
    roots = {find(name) for name in names}
    return set(names) | {name for name in groups if find(name) in roots}


def run_yosys(script, log):
    start = time.time()
    with log.with_suffix(".err").open("w") as errors:
        result = subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script)],
                                stdout=subprocess.DEVNULL, stderr=errors)
    return result.returncode, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--build", default="build")
    parser.add_argument("--keep", default="", help="space-separated instance paths, instead of the row's own")
    parser.add_argument("--reuse", action="store_true", help="keep both elaborated sides from the last run")
    parser.add_argument("--config", choices=sorted(LISTINGS), help="configuration, instead of the row's own")
    args = parser.parse_args()

    rows = [row for row in read_table() if row["id"] == args.id]
    if not rows:
        print(f"prove: no row {args.id}")
        return 1
    row = rows[0]
    proof = dict(PROOFS.get(args.id, {"keep": [f"u_{row['unit']}"]}))
    if args.keep:
        proof["keep"] = args.keep.split()
    if args.config:
        proof["config"] = args.config
    work = Path(args.build).resolve() / "mutants" / "prove" / row["id"]
    work.mkdir(parents=True, exist_ok=True)

    # Build the mutated tree
    gate = work / "tree"
    copy_tree(gate)
    try:
        line = apply(row, gate)
    except AmbiguousLine as problem:
        print(f"prove: {problem}")
        return 1
    if line is None:
        print(f"prove: {row['id']} line is gone")
        return 1
    print(f"prove: {row['id']} {row['file']}:{line}, keeping {' '.join(proof['keep'])}"
          f" of the {proof.get('config', 'full')} configuration", flush=True)

    # Elaborate product and mutant side by side
    if args.reuse and (work / "gold.il").exists() and (work / "gate_top.il").exists():
        print("prove: reusing both elaborated sides", flush=True)
    else:
        for name, tree in (("gold", ROOT), ("gate", gate)):
            (work / f"{name}.ys").write_text(side_script(tree, name, proof, work))
        with ThreadPoolExecutor(2) as pool:
            results = list(pool.map(lambda name: run_yosys(work / f"{name}.ys", work / f"{name}.log"),
                                    ("gold", "gate")))
        for name, (status, seconds) in zip(("gold", "gate"), results):
            print(f"prove: {name} elaborated in {seconds:.0f} s, status {status}", flush=True)
            if status != 0:
                print(f"prove: see {work / name}.log")
                return 1

    # Pair every signal of the same name and prove what a single step proves. Structural merging
    # must run forward only, because a backward sweep pairs the unmatched signals again. Yosys
    # ignores -fwd, so every cell type of both sides is named forward-only instead.
    (work / "unmatched.txt").write_text("\n".join(sorted(aliases(work, proof.get("unmatched", [])))) + "\n")
    depth = proof.get("depth", 2)
    cell_types = set()
    for name in ("gold.il", "gate_top.il"):
        cell_types |= set(re.findall(r"^\s*cell (\S+) ", (work / name).read_text(), re.MULTILINE))
    forward_only = " ".join(f"-fwonly {cell_type}" for cell_type in sorted(cell_types))
    for stale in ("simple.txt", "simple.il", "status.txt", "unproven.sel"):
        (work / stale).unlink(missing_ok=True)
    (work / "simple.ys").write_text(
        f"read_rtlil {work}/gold.il\n"
        f"read_rtlil {work}/gate_top.il\n"
        f"equiv_make -blacklist {work}/unmatched.txt gold gate equiv\n"
        f"hierarchy -top equiv\n"
        f"equiv_struct -icells -fwd {forward_only}\n"
        f"equiv_simple\n"
        f"tee -q -o {work}/simple.txt equiv_status\n"
        f"write_rtlil {work}/simple.il\n")
    print("prove: pairing and proving single steps", flush=True)
    status, seconds = run_yosys(work / "simple.ys", work / "simple.log")
    summary = (work / "simple.txt").read_text() if (work / "simple.txt").exists() else ""
    found = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", summary)
    if status != 0 or not found:
        print(f"prove: Yosys ended with status {status} before the summary, see {work}/simple.log")
        print(f"prove: {row['id']} not proved equivalent")
        return 1
    print(f"prove: {found.group(1)} pairs proven in one step, {found.group(2)} left, {seconds:.0f} s", flush=True)

    # Prove the pairs left by induction over the logic between them and the proven pairs,
    # which stand as shared cut points, together with every assumption and its inputs
    unproven = re.findall(r"Unproven \$equiv (\S+):", summary)
    if unproven:
        (work / "unproven.sel").write_text("".join(f"equiv/{name}\n" for name in unproven))
        (work / "equiv.ys").write_text(
            f"read_rtlil {work}/simple.il\n"
            f"hierarchy -top equiv\n"
            f"select -read {work}/unproven.sel\n"
            f"select -set cone % %ci1 %ci*:-$equiv\n"
            f"select -set assumed t:$assume %ci*:-$equiv\n"
            f"select -clear\n"
            f"equiv_induct -set-assumes -ignore-unknown-cells -seq {depth} @cone @assumed %u\n"
            f"tee -o {work}/status.txt equiv_status\n"
            f"equiv_status -assert\n")
        print(f"prove: induction over {depth} steps", flush=True)
        status, seconds = run_yosys(work / "equiv.ys", work / "equiv.log")
        summary = (work / "status.txt").read_text() if (work / "status.txt").exists() else ""
        found = re.search(r"Of those cells (\d+) are proven and (\d+) are unproven", summary)
        if not found:
            print(f"prove: Yosys ended with status {status} before the summary, see {work}/equiv.log")
            print(f"prove: {row['id']} not proved equivalent")
            return 1
        print(f"prove: {found.group(1)} pairs proven, {found.group(2)} unproven, {seconds:.0f} s")
    for text in summary.splitlines()[:20]:
        if "Unproven" in text:
            print(f"prove: {text.strip()}")
    proved = found.group(2) == "0"
    print(f"prove: {row['id']} {'equivalent' if proved else 'not proved equivalent'}")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
