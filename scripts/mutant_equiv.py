#!/usr/bin/env python3
"""Prove a mutant equivalent to the original RTL by induction over one clock step."""

# Both copies of the enclosing module are flattened and every flip-flop is cut
# into a present-state input and a next-state output. The original and the
# mutant share the inputs and every present state except the mutated
# flip-flops, which start in a stated relation. The check proves that the
# outputs and next states are then equal again and the mutated flip-flops
# still keep their relation. Both copies leave the same initial state, where
# the relation holds, so the step carries it over every later cycle and the
# proof is complete. Reset is a free input of the step, so a reset at any time
# is covered. RAM wrappers are cut out and their read data shared, which is
# sound because both copies must also drive the same RAM inputs. Where the
# mutated logic drives no output and no next state, the two copies are equal
# once unread logic is removed, and that alone is the proof.
#
# A relation may also bound the shared state with an invariant that holds
# once the reset input has been sampled low at a clock edge, where every run
# starts. A unit that relies on the top's reset synchronizer is proved behind
# a copy of it, and a fault that leaves one unit only to be dropped by the
# next is proved over both units, joined by port name as the top joins them.
# Where the proof needs a rule the interface sets for the inputs, such as the
# shortest reset, the rule is an assumption of the step over the present
# state and the shared inputs.

import argparse
import json
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mutants  # noqa: E402

ROOT = mutants.ROOT
RAMS = ("rtl/common/bz_ram_sp.v", "rtl/common/bz_ram_dp.v")
# A unit whose proof needs its reset as the top delivers it, or units proved
# together, are proved inside this generated module
WRAPPER = "bz_proof_wrapper"

# Per mutant: enclosing module, its file lists, the mutated flip-flops and the
# relation they keep. In the relation, G(NAME) is a flip-flop of the original
# and M(NAME) its twin in the mutant. The relation must hold for equal states
# that keep its invariant part, if it has one. With reset_sync the unit sits
# behind the top's reset synchronizer. With units, several units are joined
# by port name, and a net in hidden is left out of the compared outputs,
# which the top (within) must allow by joining those two units alone. An
# environment rule names the gold copy's flip-flops with G and the shared
# inputs with I.
# The bare flip-flop of a register with an asynchronous reset gets a derived
# name (chan_cnt_q_$mux_Y_B), because the reset multiplexer now drives the
# register's own name. Look it up in the gold netlist of the proof.
# Bare flip-flops of the antennas unit's beat control stages 0 to 9
ANT_BC = (["u_bz_pc_ant.ant_rec_zero_q_$sdff_D_Q", "u_bz_pc_ant.ant_bc_q[0]_$sdff_D_Q",
           "u_bz_pc_ant.ant_bc_q[2]_$mux_Y_B"] +
          [f"u_bz_pc_ant.ant_bc_q[{stage - 1}]_$sdff_D_Q" for stage in range(3, 9)] +
          ["u_bz_pc_ant.ant_bc_q[9]_$mux_Y_B"])
PROOFS = {
    "M05": {
        "top": "bz_chan",
        "lists": ["rtl/common/files.f", "rtl/chan/files.f"],
        "free": ["chan_cnt_q_$mux_Y_B"],
        # The count is reloaded on the first beat of a packet, before LOAD
        "relation": "G(chan_cnt_q_$mux_Y_B) == M(chan_cnt_q_$mux_Y_B) || "
                    "(G(chan_cnt_q_$mux_Y_B) == 14'd0 && M(chan_cnt_q_$mux_Y_B) == 14'h3fff && "
                    "G(chan_state_d_$sdff_D_Q) != 3'd2)",
    },
    "M22": {
        "top": "bz_xform",
        "lists": ["rtl/common/files.f", "rtl/xform/files.f"],
        "free": [f"u_{way}.g_stage[{stage}].g_to_post.u_post.xf_post_first_{step}_$mux_Y_B"
                 for way in ("idft", "dft") for stage in (1, 3, 5) for step in ("t1", "t2", "t3", "t4", "t5")] +
                ["u_dft.g_stage[7].g_to_post.u_post.xf_post_first_t1_$mux_Y_B"] +
                [f"u_{way}.g_stage[{stage}].u_sdf.xf_sdf_rot_s1_$mux_Y_B"
                 for way, stage in (("idft", 2), ("idft", 4), ("idft", 6), ("dft", 7))],
        # A first flag without a valid word is never taken up. It moves down
        # the post stage every cycle, and the last DFT post stage copies its
        # input flag every cycle. The next delay-line stage takes only its
        # rotate flag from it, which is used with a butterfly alone.
        "relation": " && ".join(
            [f"(G(u_{way}.g_stage[{stage}].g_to_post.u_post.xf_post_first_{step}_$mux_Y_B) == "
             f"M(u_{way}.g_stage[{stage}].g_to_post.u_post.xf_post_first_{step}_$mux_Y_B) || "
             f"!G(u_{way}.g_stage[{stage}].g_to_post.u_post.xf_post_valid_{step}_$mux_Y_B))"
             for way in ("idft", "dft") for stage in (1, 3, 5) for step in ("t1", "t2", "t3", "t4", "t5")] +
            ["(G(u_dft.g_stage[7].g_to_post.u_post.xf_post_first_t1_$mux_Y_B) == "
             "M(u_dft.g_stage[7].g_to_post.u_post.xf_post_first_t1_$mux_Y_B) || "
             "!G(u_dft.g_stage[7].g_to_post.u_post.xf_post_valid_t1_$mux_Y_B))"] +
            [f"(G(u_{way}.g_stage[{stage}].u_sdf.xf_sdf_rot_s1_$mux_Y_B) == "
             f"M(u_{way}.g_stage[{stage}].u_sdf.xf_sdf_rot_s1_$mux_Y_B) || "
             f"!G(u_{way}.g_stage[{stage}].u_sdf.xf_sdf_bf_s1_$mux_Y_B))"
             for way, stage in (("idft", 2), ("idft", 4), ("idft", 6), ("dft", 7))]),
    },
    "M24": {
        "top": "bz_xform",
        "lists": ["rtl/common/files.f", "rtl/xform/files.f"],
        "free": [f"u_{way}.g_stage[{stage}].g_to_post.u_post.xf_post_pt_{step}_$mux_Y_B"
                 for way in ("idft", "dft") for stage in (1, 3, 5) for step in ("t4", "t5")] +
                ["u_dft.g_stage[7].g_to_post.u_post.xf_post_pt_t1_$mux_Y_B"],
        # A pass tag without a valid word is never taken up. The tag moves on
        # from t4 to t5 every cycle, and the last DFT post stage copies its
        # input tag every cycle, so these tags are related too.
        "relation": " && ".join(
            f"(G(u_{way}.g_stage[{stage}].g_to_post.u_post.xf_post_pt_{step}_$mux_Y_B) == "
            f"M(u_{way}.g_stage[{stage}].g_to_post.u_post.xf_post_pt_{step}_$mux_Y_B) || "
            f"!G(u_{way}.g_stage[{stage}].g_to_post.u_post.xf_post_valid_{step}_$mux_Y_B))"
            for way in ("idft", "dft") for stage in (1, 3, 5) for step in ("t4", "t5")) +
            " && (G(u_dft.g_stage[7].g_to_post.u_post.xf_post_pt_t1_$mux_Y_B) == "
            "M(u_dft.g_stage[7].g_to_post.u_post.xf_post_pt_t1_$mux_Y_B) || "
            "!G(u_dft.g_stage[7].g_to_post.u_post.xf_post_valid_t1_$mux_Y_B))",
    },
    "M27": {
        "top": "bz_demap_dim",
        "lists": ["rtl/common/files.f", "rtl/demap/files.f"],
        "free": ["dm_lam_left_big_s7"],
        # An amount of exactly the output width saturates either way
        "relation": "G(dm_lam_left_big_s7) == M(dm_lam_left_big_s7) || "
                    "(G(dm_lam_left_amt_s7) == 10'd20 && G(dm_lam_left_big_s7) && !M(dm_lam_left_big_s7))",
    },
    "P18": {
        "top": "bz_pc_pow_beta",
        "lists": ["rtl/precoder.f"],
        "free": ["beta_wait_q_$mux_Y_B"],
        # The wait flag is read in B_XP alone and cleared on the way there,
        # when B_SCAN moves to B_MERGE
        "relation": "G(beta_wait_q_$mux_Y_B) == M(beta_wait_q_$mux_Y_B) || "
                    "G(beta_state_q_$mux_Y_B) == 3'd0 || G(beta_state_q_$mux_Y_B) == 3'd1",
    },
    "P25": {
        "top": "bz_pc_sym_dp",
        "lists": ["rtl/precoder.f"],
        "free": ["dp_conj_s1_$mux_Y_B", "dp_neg_re_lo_s2_$mux_Y_B", "dp_neg_re_hi_s2_$mux_Y_B",
                 "dp_neg_im_lo_s2_$mux_Y_B", "dp_neg_im_hi_s2_$mux_Y_B"],
        # The two copies differ in a lane's conjugate flag only on the
        # diagonal, whose A entry has a zero imaginary part. The flag then
        # meets zero products ii and ir, and x + (0 ^ n) + n is x either way.
        # The product registers take the names dp_ii and dp_ir of the sums'
        # side, their other aliases drive nothing.
        # The low and high halves of a negate flag are loaded together, so
        # they agree from the first clock edge on.
        "relation": " && ".join(
            [f"(((G(dp_conj_s1_$mux_Y_B) ^ M(dp_conj_s1_$mux_Y_B)) & 8'd{1 << lane}) == 8'd0 || "
             f"(G(g_prod[{lane}].u_cmul.u_ii.mul_a_q) == 0 && G(g_prod[{lane}].u_cmul.u_ir.mul_a_q) == 0))"
             for lane in range(8)] +
            [f"(((G({flag}) ^ M({flag})) & 8'd{1 << lane}) == 8'd0 || "
             f"(G(dp_ii[{lane}]) == 0 && G(dp_ir[{lane}]) == 0))"
             for flag in ("dp_neg_re_lo_s2_$mux_Y_B", "dp_neg_re_hi_s2_$mux_Y_B", "dp_neg_im_lo_s2_$mux_Y_B",
                         "dp_neg_im_hi_s2_$mux_Y_B")
             for lane in range(8)] +
            [f"{side}(dp_neg_{part}_lo_s2_$mux_Y_B) == {side}(dp_neg_{part}_hi_s2_$mux_Y_B)"
             for side in ("G", "M") for part in ("re", "im")]),
    },
    "P12": {
        "top": "bz_pc_inv_eng",
        "lists": ["rtl/precoder.f"],
        "reset_sync": True,
        # The bare flip-flops of s2_valid and s3_valid are named after the
        # stage they feed. unit_rst_n is the synchronizer's output flop, the
        # one the unit's reset multiplexers read, and rst_meta_q its first.
        "free": ["u_unit.s1_valid_$sdff_D_Q", "u_unit.s2_valid_$sdff_D_Q"],
        # rst_n is held low for two clock edges or more, so once the first
        # flop has taken a low from a high output, the next sample is low too
        "environment": "!G(unit_rst_n) || G(u_rst_sync.rst_meta_q) || !I(rst_n)",
        # A reset step empties the issue word, so s1_post is POST_NONE after
        # it, and s2_post after the second. The unit's reset lasts two steps
        # or more, so the mutated s2_valid moves on into s3_valid only when
        # s2_post is POST_NONE or the reset returns at once, and s3_valid then
        # raises no s4_last. The synchronizer shows its last reset step
        # (output low, first flop high) only after another reset step. That
        # part holds from the first edge with the reset input low, which
        # leaves the first flop low.
        "relation": "(G(unit_rst_n) || !G(u_rst_sync.rst_meta_q) || G(u_unit.s1_post_$mux_Y_B) == 3'd0) && "
                    "(G(u_unit.s1_valid_$sdff_D_Q) == M(u_unit.s1_valid_$sdff_D_Q) || "
                    "(!G(u_unit.s1_valid_$sdff_D_Q) && M(u_unit.s1_valid_$sdff_D_Q) && "
                    "G(u_unit.s1_post_$mux_Y_B) == 3'd0 && "
                    "(G(u_unit.s1_post_$sdff_D_Q) == 3'd0 || !G(unit_rst_n) || !G(u_rst_sync.rst_meta_q)))) && "
                    "(G(u_unit.s2_valid_$sdff_D_Q) == M(u_unit.s2_valid_$sdff_D_Q) || "
                    "(!G(u_unit.s2_valid_$sdff_D_Q) && M(u_unit.s2_valid_$sdff_D_Q) && "
                    "(G(u_unit.s3_post_$mux_Y_B) == 3'd0 || !G(unit_rst_n))))",
    },
    "P24": {
        "top": "bz_pc_sym",
        "lists": ["rtl/precoder.f"],
        "units": ["bz_pc_sym", "bz_pc_ant"],
        "hidden": ["sym_u_block"],
        "within": "rtl/pc/bz_pc_top.v",
        # The bare flip-flops of the state and of the beat valids are named
        # after the logic they feed. Those of the beat control stages are
        # named after their own source, so ANT_BC gives each stage's name.
        "free": ["u_bz_pc_sym.sym_cur_blk_q_$mux_Y_B"] +
                [f"u_bz_pc_sym.u_cq.mem_q[{entry}]" for entry in range(4)] +
                ["u_bz_pc_ant.ant_rec_blk_q_$mux_Y_B"] +
                [ANT_BC[stage] for stage in range(10)],
        # The block index differs only until the first accepted block, and
        # only in what a release marker carries: SYM_DATA (3) and SYM_PAD (4)
        # are entered through an accept, which loads the index. A control
        # FIFO entry differs only in its block field and has its release bit
        # (22) set. The antennas unit's record differs only while it holds a
        # marker or nothing, and a control stage only without a beat
        # (ant_bv_q, bit per stage), so the output FIFO takes equal words.
        "relation": " && ".join(
            ["(G(u_bz_pc_sym.sym_cur_blk_q_$mux_Y_B) == M(u_bz_pc_sym.sym_cur_blk_q_$mux_Y_B) || "
             "(G(u_bz_pc_sym.sym_state_d_$sdff_D_Q) != 3'd3 && G(u_bz_pc_sym.sym_state_d_$sdff_D_Q) != 3'd4))"] +
            [f"((G(u_bz_pc_sym.u_cq.mem_q[{entry}]) ^ M(u_bz_pc_sym.u_cq.mem_q[{entry}])) & ~23'h078000) == 23'd0 && "
             f"(G(u_bz_pc_sym.u_cq.mem_q[{entry}]) == M(u_bz_pc_sym.u_cq.mem_q[{entry}]) || "
             f"G(u_bz_pc_sym.u_cq.mem_q[{entry}])[22])" for entry in range(4)] +
            ["(G(u_bz_pc_ant.ant_rec_blk_q_$mux_Y_B) == M(u_bz_pc_ant.ant_rec_blk_q_$mux_Y_B) || "
             "G(u_bz_pc_ant.ant_rec_rel_q_$mux_Y_B) || !G(u_bz_pc_ant.ant_rec_valid_q_$mux_Y_B))"] +
            [f"((G({ANT_BC[stage]}) ^ M({ANT_BC[stage]})) & ~18'h00f00) == 18'd0 && "
             f"(G({ANT_BC[stage]}) == M({ANT_BC[stage]}) || "
             f"!G(u_bz_pc_ant.ant_beat_$sdff_D_Q)[{stage}])" for stage in range(10)]),
    },
    "M19": {
        "top": "bz_solver",
        "lists": ["rtl/common/files.f", "rtl/solver/files.f"],
        # The slot is constant in both copies, so no flip-flop is free
        "free": [],
        "relation": "1'b1",
        # The solver's generate loops take the default reader over ten minutes
        "reader": "slang",
    },
}


def file_list(path):
    incdirs, files = [], []
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("+incdir+"):
                incdirs.append(line[len("+incdir+"):])
            elif line.startswith("-f "):
                more_inc, more_files = file_list(line[3:].strip())
                incdirs += more_inc
                files += more_files
            else:
                files.append(line)
    return incdirs, files


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name) else "\\" + name + " "


def unit_ports(tree, reads, unit, out):
    # A unit's ports, from a pass over its own sources
    script = "\n".join(reads + [f"hierarchy -top {unit}", "proc", f"write_json {out}.json"])
    with open(out + ".ys", "w") as handle:
        handle.write(script + "\n")
    with open(out + ".log", "w") as log:
        if subprocess.run(["yosys", "-q", "-s", out + ".ys"], cwd=tree, stdout=log,
                          stderr=subprocess.STDOUT).returncode != 0:
            return None
    with open(out + ".json") as handle:
        ports = json.load(handle)["modules"][unit]["ports"]
    return {name: (info["direction"], len(info["bits"])) for name, info in ports.items()}


def hidden_ok(proof):
    # A net left out of the compared outputs must join exactly the two units
    # of the proof in the top: its declaration and two port connections
    if not proof.get("hidden"):
        return True
    with open(os.path.join(ROOT, proof["within"])) as handle:
        text = re.sub(r"//.*", "", handle.read())
    for net in proof.get("hidden", []):
        if len(re.findall(r"(?<![.\w])" + re.escape(net) + r"\b", text)) != 3 or \
                len(re.findall(r"\(\s*" + re.escape(net) + r"\s*\)", text)) != 2:
            print(f"{net} is not a net between two units alone in {proof['within']}")
            return False
    return True


def make_wrapper(tree, reads, proof, out):
    # One unit behind the top's reset synchronizer (instance u_unit), or
    # several units joined by port name as in the top (instances u_NAME).
    # A net one unit drives and another reads stays an output, and so is
    # compared, unless it is listed as hidden.
    units = proof.get("units", [proof["top"]])
    ports = {}
    for unit in units:
        found = unit_ports(tree, reads, unit, f"{out}.{unit}.ports")
        if found is None:
            return None
        ports[unit] = found
    driven = {name: width for unit in units for name, (way, width) in ports[unit].items() if way == "output"}
    read = {name: width for unit in units for name, (way, width) in ports[unit].items() if way == "input"}
    outer = []
    for name, width in list(driven.items()) + list(read.items()):
        way = "output" if name in driven else "input"
        if name in proof.get("hidden", []) or any(name == n for n, _, _ in outer):
            continue
        outer.append((name, way, width))
    inside = {name: width for name, width in driven.items()}
    lines = ["module " + WRAPPER + " (", ",\n".join("    " + name for name, _, _ in outer), ");"]
    lines += [f"  {way} wire [{width - 1}:0] {name};" for name, way, width in outer]
    lines += [f"  wire [{width - 1}:0] {name};" for name, width in inside.items()
              if name in proof.get("hidden", [])]
    reset = "rst_n"
    if proof.get("reset_sync"):
        reset = "unit_rst_n"
        lines += [
            "  wire unit_rst_n;",
            "  bz_rst_sync u_rst_sync (",
            "      .clk       (clk),",
            "      .rst_n     (rst_n),",
            "      .rst_sync_n(unit_rst_n)",
            "  );",
        ]
    for unit in units:
        instance = "u_unit" if len(units) == 1 else "u_" + unit
        lines.append(f"  {unit} {instance} (")
        lines.append(",\n".join(f"      .{name}({reset if name == 'rst_n' else name})" for name in ports[unit]))
        lines.append("  );")
    lines.append("endmodule")
    with open(os.path.join(tree, "proof_wrapper.v"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    more = ["read_verilog -sv proof_wrapper.v"]
    if proof.get("reset_sync") and not any(read.endswith(" rtl/common/bz_rst_sync.v") for read in reads):
        more.insert(0, "read_verilog -sv rtl/common/bz_rst_sync.v")
    return more


def prepare(side, tree, proof, out):
    incdirs = ["rtl/include"]
    files = []
    for path in proof["lists"]:
        more_inc, more_files = file_list(path)
        incdirs += more_inc
        files += more_files
    # Relative paths, so that names derived from them match in both copies
    flags = " ".join("-I" + d for d in dict.fromkeys(incdirs))
    reads = []
    if proof.get("reader") == "slang":
        # slang flattens as it reads, so the unit must hold no RAM wrapper
        sources = " ".join(path for path in dict.fromkeys(files) if path not in RAMS)
        reads.append(f"read_slang {flags} --top {proof['top']} {sources}")
    else:
        for path in dict.fromkeys(files):
            lib = "-lib " if path in RAMS else ""
            reads.append(f"read_verilog -sv {lib}{flags} {path}")
    top = proof["top"]
    if proof.get("reset_sync") or proof.get("units"):
        wrapper = make_wrapper(tree, reads, proof, out)
        if wrapper is None:
            return None
        reads += wrapper
        top = WRAPPER
    # Brackets of generate names would read as character classes
    keep = " ".join("w:" + re.sub(r"[\[\]]", "?", escape(name).strip()) for name in proof["free"])
    script = "\n".join(reads + [
        f"hierarchy -top {top}",
        "proc",
        "flatten",
        "opt_clean",
        "memory -nomap",
        "memory_map",
        "opt_clean",
        f"expose -evert {top}/t:*bz_ram_*",
        "async2sync",
        # the reset mux takes the register's name, so name the bare flip-flop after it
        "autoname",
        f"select -assert-min 1 {keep}" if keep else "",
        "dffunmap",
        f"expose -evert-dff {top}/t:$dff",
        # function variables of clocked blocks leave undriven copies behind
        "setundef -undriven -zero",
        "opt_clean",
        f"rename {top} {side}",
        f"write_rtlil {out}.il",
        f"write_json {out}.json",
        # the same copy under one name, without what drives no output or next state
        f"rename {side} unit",
        "opt_clean -purge",
        f"write_rtlil {out}.clean.il",
    ])
    with open(out + ".ys", "w") as handle:
        handle.write(script + "\n")
    log = open(out + ".log", "w")
    return subprocess.Popen(["yosys", "-q", "-s", out + ".ys"], cwd=tree, stdout=log,
                            stderr=subprocess.STDOUT)


def ports(path, name):
    with open(path) as handle:
        module = json.load(handle)["modules"][name]
    return {port: (info["direction"], len(info["bits"])) for port, info in module["ports"].items()}


def relation(text, free, state):
    def name(side, wire):
        if state == "q" and wire not in free:
            return escape(wire + ".q")
        return escape(f"{side}_{wire}.{state}")
    text = re.sub(r"G\(([\w$.\[\]]+)\)", lambda match: name("g", match.group(1)), text)
    return re.sub(r"M\(([\w$.\[\]]+)\)", lambda match: name("m", match.group(1)), text)


def miter(proof, gold, gate):
    if gold != gate:
        raise SystemExit("the two copies differ in their ports")
    free = set(proof["free"])
    # A name of the relation that is no flip-flop of the copies would be a
    # free wire of the miter, so every name must be a state port
    environment = proof.get("environment", "1'b1")
    for name in re.findall(r"[GM]\(([\w$.\[\]]+)\)", proof["relation"] + environment):
        if name + ".q" not in gold:
            raise SystemExit(f"{name} in the relation is no flip-flop of {proof['top']}")
    shared = [n for n, (way, _) in sorted(gold.items())
              if way == "input" and n[:-2] not in free]
    for name in re.findall(r"I\(([\w$.\[\]]+)\)", environment):
        if name not in shared:
            raise SystemExit(f"{name} in the environment is no shared input of {proof['top']}")
    environment = re.sub(r"I\(([\w$.\[\]]+)\)", lambda match: escape(match.group(1)), environment)
    split = [n for n, (way, _) in sorted(gold.items()) if way == "input" and n not in shared]
    outputs = [n for n, (way, _) in sorted(gold.items()) if way == "output" and not n.endswith(".c")]
    ports = [f"    input wire [{gold[n][1] - 1}:0] {escape(n)}" for n in shared]
    ports += [f"    input wire [{gold[n][1] - 1}:0] {escape(p + n)}" for n in split for p in ("g_", "m_")]
    lines = ["module miter (", ",\n".join(ports), ");"]
    for name in outputs:
        for prefix in ("g_", "m_"):
            lines.append(f"  wire [{gold[name][1] - 1}:0] {escape(prefix + name)};")
    for side, prefix in (("gold", "g_"), ("gate", "m_")):
        connections = [f".{escape(n)}({escape(n)})" for n in shared]
        connections += [f".{escape(n)}({escape(prefix + n)})" for n in split]
        connections += [f".{escape(n)}({escape(prefix + n)})" for n in outputs]
        lines.append(f"  {side} u_{side} (\n    " + ",\n    ".join(connections) + "\n  );")
    same = [f"({escape('g_' + n)} == {escape('m_' + n)})" for n in outputs if n[:-2] not in free]
    lines += [
        "",
        "  always @* begin",
        f"    assume ({relation(proof['relation'], free, 'q')});",
        f"    assume ({relation(environment, free, 'q')});",
        "    assert (" + " && ".join(same) + ");",
        f"    assert ({relation(proof['relation'], free, 'd')});",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def prove(mutant_id, build, timeout):
    # The id's letter names the block whose table holds the row
    for block, info in mutants.BLOCKS.items():
        if mutant_id.startswith(info["id"]):
            mutants.select_block(block)
    rows = {row["id"]: row for row in mutants.load()}
    if mutant_id not in PROOFS or mutant_id not in rows:
        print(f"{mutant_id}: no proof set up")
        return 1
    proof = PROOFS[mutant_id]
    if not hidden_ok(proof):
        return 1
    work = os.path.join(ROOT, build, "equiv", mutant_id)
    if os.path.exists(work):
        shutil.rmtree(work)
    trees = {}
    for side in ("gold", "gate"):
        trees[side] = os.path.join(work, side)
        os.makedirs(trees[side])
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(trees[side], "rtl"))
    if not mutants.apply(rows[mutant_id], trees["gate"]):
        print(f"{mutant_id}: line changed since the draw")
        return 1

    # The two copies build side by side, on two cores
    jobs = {side: prepare(side, trees[side], proof, os.path.join(work, side))
            for side in ("gold", "gate")}
    for side in ("gold", "gate"):
        if jobs[side] is None or jobs[side].wait() != 0:
            print(f"{mutant_id}: the {side} copy does not build, see {work}/{side}.log")
            return 1
    # A mutant whose change drives nothing leaves the cleaned copies identical
    with open(os.path.join(work, "gold.clean.il")) as gold_file, \
            open(os.path.join(work, "gate.clean.il")) as gate_file:
        if gold_file.read() == gate_file.read():
            print(f"{mutant_id} {proof['top']}: PASS (identical once unread logic is removed)")
            return 0

    # Wires that merely alias a mutated flip-flop get their own ports too
    with open(os.path.join(work, "gold.il")) as handle:
        text = handle.read()
    for name in list(proof["free"]):
        source = re.search(r"^\s*connect " + re.escape("\\" + name + ".d") + r" (.+)$", text, re.M)
        if not source:
            continue
        alias = re.compile(r"^\s*connect (\S+)\.d " + re.escape(source.group(1)) + r"$", re.M)
        proof["free"] += [match.group(1).lstrip("\\") for match in alias.finditer(text)
                          if match.group(1).lstrip("\\") != name]

    gold = ports(os.path.join(work, "gold.json"), "gold")
    gate = ports(os.path.join(work, "gate.json"), "gate")
    with open(os.path.join(work, "miter.sv"), "w") as handle:
        handle.write(miter(proof, gold, gate))

    with open(os.path.join(work, "step.ys"), "w") as handle:
        handle.write("\n".join([
            "read_rtlil gold.il",
            "read_rtlil gate.il",
            "read_verilog -formal -sv miter.sv",
            "hierarchy -top miter",
            "proc",
            "flatten",
            "chformal -lower",
            "opt -full",
            "select -assert-none t:$dff t:$adff t:$dffe t:$adffe t:$mem_v2",
            "sat -prove-asserts -set-assumes -verify",
            "",
        ]))
    with open(os.path.join(work, "step.log"), "w") as log:
        result = subprocess.run(["timeout", str(timeout), "yosys", "-q", "-s", "step.ys"], cwd=work,
                                stdout=log, stderr=subprocess.STDOUT)
    verdict = "PASS" if result.returncode == 0 else ("TIMEOUT" if result.returncode == 124 else "FAIL")
    print(f"{mutant_id} {proof['top']}: {verdict}")
    return 0 if verdict == "PASS" else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    failed = 0
    for mutant_id in args.ids:
        failed += prove(mutant_id, args.build, args.timeout)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
