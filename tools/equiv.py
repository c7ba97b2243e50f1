#!/usr/bin/env python3
"""Equivalence of one synthesized or routed netlist with its RTL (gatesyn ref, eqcheck).

Modules named by --box that synthesis kept are proved alone first, one job for each
module of the netlist against the RTL with that place's parameters, and the unit is
then proved with them as black boxes."""

import argparse
import concurrent.futures
import json
import os
import re
import shutil
import subprocess
import sys
import time

# Findings after which an x of the reference may take any value in the netlist
DONT_CARE_KINDS = ("x", "undriven", "full_case", "parallel_case")

MODULE = re.compile(r"^module\s+([\w$]+)\s*\((.*?)^endmodule\b[^\n]*\n?", re.M | re.S)
INSTANCE = re.compile(r"^(\s*)([A-Za-z_][\w$]*)(\s+)(\\\S+|[A-Za-z_][\w$]*)(\s*\()", re.M)
BOX_NOTE = re.compile(r"^//\s*([\w$]+):\s*([\w$]+)\s*#\((.*)\)\s*$", re.M)
PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")


def parse_arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", default="", help="folder of synthesize -stages, if any")
    parser.add_argument("--out", required=True, help="run folder")
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--ignore-cell", action="append", default=[], help="fill and tap cells")
    parser.add_argument("--budget", type=int, default=1800, help="wall clock limit, seconds")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--memory-gb", type=int, default=0, help="memory limit, 0 for none")
    parser.add_argument("--reset", action="append", default=[],
                        help="NAME=LEVEL, the level that holds the reset, for the key reset")
    parser.add_argument("--reset-cycles", type=int, default=0, help="ticks the reset is held")
    parser.add_argument("--golden-x", choices=("auto", "free", "dont_care"), default="auto",
                        help="auto: dont_care where the findings name an x")
    parser.add_argument("--box", action="append", default=[],
                        help="kept module, proved alone and a black box in the unit's proof")
    parser.add_argument("--box-budget", type=int, default=300,
                        help="wall clock limit of each kept module's proof, seconds")
    parser.add_argument("sources", nargs="+", help="file lists (.f) and files of the RTL")
    return parser.parse_args()


def source_words(sources):
    words = []
    for source in sources:
        if source.endswith(".f"):
            words += ["-f", source]
        else:
            words.append(source)
    return words


def read_findings(path):
    kinds = {}
    if not os.path.exists(path):
        return kinds
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith(("#", "generated-by")):
                kinds.setdefault(fields[0], []).append(" ".join(fields[1:]))
    return kinds


def write_reference(args, top, folder, log_path, boxes=(), parameters=()):
    """gatesyn ref of one top into folder/ref.v; None when it is written, else the reason."""
    command = ["gatesyn", "ref", "--top", top, "--ignore-assertions"]
    for lib in args.lib:
        command += ["--lib", lib]
    for box in boxes:
        command += ["--blackbox", box]
    if boxes:
        command.append("--boxes-by-parameters")
    for parameter in parameters:
        command += ["-G", parameter]
    command += ["-o", os.path.join(folder, "ref.v"),
                "--findings", os.path.join(folder, "findings.txt")]
    command += source_words(args.sources)
    with open(log_path, "w") as log:
        status = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    if status != 0:
        return "the reference was not written (%s)" % log_path
    findings = read_findings(os.path.join(folder, "findings.txt"))
    if "stop" in findings:
        return "reference stopped: %s" % findings["stop"][0]
    return None


def port_declarations(text, top, direction):
    """Names and declarations of one direction's ports of the module top."""
    start = re.search(r"^\s*module\s+%s\b" % re.escape(top), text, re.M)
    if not start:
        return {}
    end = text.find("endmodule", start.end())
    body = text[start.end():end]
    ports = {}
    for match in re.finditer(r"^\s*%s\s+(wire\s+)?(\[[^\]]+\]\s*)?([\w$]+)\s*;" % direction,
                             body, re.M):
        ports[match.group(3)] = "  %s %s%s;" % (direction, match.group(2) or "", match.group(3))
    return ports


def restore_inputs(netlist_path, reference_path, top):
    """Inputs and input bits of the RTL that the router dropped as unconnected, put back
    unconnected, so that the ports match; the RTL must then not depend on them."""
    with open(reference_path) as handle:
        wanted = port_declarations(handle.read(), top, "input")
    with open(netlist_path) as handle:
        text = handle.read()
    present = port_declarations(text, top, "input")
    narrowed = [name for name in wanted if name in present and
                present[name].split() != wanted[name].split()]
    for name in narrowed:
        text = re.sub(r"^\s*input\s+(wire\s+)?(\[[^\]]+\]\s*)?%s\s*;" % re.escape(name),
                      lambda match: wanted[name], text, count=1, flags=re.M)
    missing = [name for name in wanted if name not in present]
    if missing:
        header = re.search(r"^\s*module\s+%s\s*\(" % re.escape(top), text, re.M)
        close = text.find(");", header.end())
        text = (text[:header.end()] + " ".join(name + "," for name in missing) + "\n    " +
                text[header.end():close + 2] + "\n" +
                "\n".join(wanted[name] for name in missing) + text[close + 2:])
    if missing or narrowed:
        with open(netlist_path, "w") as handle:
            handle.write(text)
    return missing + ["%s (bits)" % name for name in narrowed]


# Kept modules
#
# Synthesis names a kept module by its parameters and place (afl_mul__4127618e,
# afl_mul__4127618e$1), and the reference names its boxes otherwise
# (afl_mul__da170f018439c746), with the parameters in a comment of ref.v.boxes.
# The two are matched through the instance names, which both keep.

def kept_name(name, boxes):
    return any(name == box or name.startswith((box + "__", box + "$")) for box in boxes)


def instance_name(name):
    return name[1:] if name.startswith("\\") else name


def top_body(text, top):
    for match in MODULE.finditer(text):
        if match.group(1) == top:
            return match.group(0)
    return ""


def kept_instances(text, top, boxes):
    """Instance name to module name, for the instances of kept modules in the top."""
    found = {}
    for match in INSTANCE.finditer(top_body(text, top)):
        if kept_name(match.group(2), boxes):
            found[instance_name(match.group(4))] = match.group(2)
    return found


def read_box_notes(path):
    """Box name to (module, [NAME=VALUE]) from the comments of ref.v.boxes."""
    notes = {}
    with open(path) as handle:
        for match in BOX_NOTE.finditer(handle.read()):
            notes[match.group(1)] = (match.group(2), ["%s=%s" % item for item in
                                                      PARAMETER.findall(match.group(3))])
    return notes


def plain_value(value):
    """1'b0 as 0 and 32'h00000010 as 16, for the report."""
    match = re.match(r"^\d*'s?([bodh])([0-9a-fA-F_]+)$", value)
    if not match:
        return value
    return str(int(match.group(2).replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(1)]))


def plain_parameters(parameters):
    return ", ".join("%s=%s" % (name, plain_value(value)) for name, value in
                     (item.split("=", 1) for item in parameters))


def match_modules(net_places, ref_places, notes):
    """Netlist module to its box, or the reasons why the places do not pair."""
    problems = []
    dropped = sorted(set(ref_places) - set(net_places))
    extra = sorted(set(net_places) - set(ref_places))
    if dropped:
        problems.append("%d places of the RTL have no kept module in the netlist, such as %s" %
                        (len(dropped), dropped[0]))
    if extra:
        problems.append("%d kept modules of the netlist have no place in the RTL, such as %s" %
                        (len(extra), extra[0]))
    boxes_of = {}
    for place, module in net_places.items():
        if place in ref_places:
            boxes_of.setdefault(module, set()).add(ref_places[place])
    pairs = {}
    for module, boxes in sorted(boxes_of.items()):
        if len(boxes) != 1:
            problems.append("%s stands for several parameter sets: %s" % (module, ", ".join(sorted(boxes))))
        elif next(iter(boxes)) not in notes:
            problems.append("ref.v.boxes gives no parameters for %s" % next(iter(boxes)))
        else:
            pairs[module] = next(iter(boxes))
    return pairs, problems


def module_ports(text):
    header = text[:text.find(");")]
    return set(re.findall(r"[\w$]+", header[header.find("(") + 1:]))


def strip_kept(text, top, pairs):
    """The netlist with the kept modules' bodies taken out and their instances naming the
    reference's boxes, whose ports ref.v.boxes declares."""
    text = MODULE.sub(lambda match: "" if match.group(1) in pairs else match.group(0), text)
    start = re.search(r"^module\s+%s\s*\(" % re.escape(top), text, re.M)
    head, body = text[:start.start()], text[start.start():]
    body = INSTANCE.sub(lambda match: match.group(0) if match.group(2) not in pairs else
                        match.group(1) + pairs[match.group(2)] + match.group(3) +
                        match.group(4) + match.group(5), body)
    return head + body


# Jobs

def quoted(items):
    return "[" + ", ".join("'%s'" % item for item in items) + "]"


def write_job(path, settings):
    lines = []
    for key, value in settings:
        if isinstance(value, list) and value and isinstance(value[0], list):
            lines.append("%s:" % key)
            lines += ["  - %s" % quoted(item) for item in value]
        elif isinstance(value, list):
            lines.append("%s: %s" % (key, quoted(value)))
        else:
            lines.append("%s: %s" % (key, value))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def run_job(folder):
    """eqcheck in folder; exit status, verdict, report and wall clock."""
    start = time.time()
    with open(os.path.join(folder, "run.log"), "w") as log:
        status = subprocess.call(["eqcheck", "--config", "job.yaml"], cwd=folder,
                                 stdout=log, stderr=subprocess.STDOUT)
    wall = time.time() - start
    report = {}
    report_path = os.path.join(folder, "report.json")
    if os.path.exists(report_path):
        with open(report_path) as handle:
            report = json.load(handle)
    return status, report.get("verdict", "none"), report, wall


def verdict_text(status, verdict, wall, budget):
    if status == 2:
        return "NO ANSWER (exit 2) in %.0f s, limit %d s" % (wall, budget)
    return "%s (exit %d) in %.0f s" % (verdict, status, wall)


def peak_gb(report):
    peak = report.get("resources", {}).get("peak_rss_mb")
    return "" if peak is None else ", peak %.1f GB" % (peak / 1024.0)


def prove_module(args, folder, module, text, reference, rtl_module):
    """One kept module of the netlist against the RTL with its parameters."""
    inputs = os.path.join(folder, "in")
    os.makedirs(inputs)
    shutil.copyfile(reference, os.path.join(inputs, "ref.v"))
    with open(os.path.join(inputs, "netlist.v"), "w") as handle:
        handle.write(text)
    settings = [
        ("input_paths", [["in/ref.v"], ["in/netlist.v"]]),
        ("verilog_design1_top", "'%s'" % rtl_module),
        ("verilog_design2_top", "'%s'" % module),
        ("liberty_files", [os.path.abspath(lib) for lib in args.lib]),
        ("mode", "replace"),
        ("golden_x", "free"),
        ("coarse_cells", "true"),
    ]
    if "clk" in module_ports(text):
        settings.append(("clock", ["clk"]))
    settings += [
        ("budget_wall_s", args.box_budget),
        ("threads", 1),
        ("report_json", "report.json"),
        ("log_file", "eqcheck.log"),
    ]
    if args.memory_gb:
        settings.append(("budget_rss_gb", args.memory_gb))
    write_job(os.path.join(folder, "job.yaml"), settings)
    return run_job(folder)


def prove_kept_modules(args, out, netlist_text, pairs, notes, places):
    """Each kept module alone, args.threads at a time; lines for the report, and whether
    all were proved."""
    folder = os.path.join(out, "modules")
    os.makedirs(folder)
    references = {}
    lines = []
    for box in sorted(set(pairs.values())):
        module, parameters = notes[box]
        box_folder = os.path.join(folder, box)
        os.makedirs(box_folder)
        problem = write_reference(args, module, box_folder, os.path.join(box_folder, "ref.log"),
                                  parameters=parameters)
        if problem:
            lines.append("%s #(%s): %s" % (module, plain_parameters(parameters), problem))
        else:
            references[box] = os.path.join(box_folder, "ref.v")
    texts = {match.group(1): match.group(0) for match in MODULE.finditer(netlist_text)}
    jobs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.threads)) as pool:
        for index, (module, box) in enumerate(sorted(pairs.items())):
            if box in references:
                job_folder = os.path.join(folder, box, "%03d" % index)
                jobs[pool.submit(prove_module, args, job_folder, module, texts[module],
                                 references[box], notes[box][0])] = module
        results = {jobs[future]: future.result() for future in concurrent.futures.as_completed(jobs)}
    all_proved = len(references) == len(set(pairs.values()))
    counts = {}
    for module in sorted(results):
        counts[module] = sum(1 for place_module in places.values() if place_module == module)
    for box in sorted(references):
        module, parameters = notes[box]
        members = sorted(name for name in results if pairs[name] == box)
        proved = [name for name in members if results[name][0] == 0 and results[name][1] == "EQUIVALENT"]
        longest = max(results[name][3] for name in members)
        peak = max(results[name][2].get("resources", {}).get("peak_rss_mb", 0) for name in members)
        lines.append("%s #(%s): %d of %d kept modules proved (%d places), longest %.0f s, peak %.1f GB" %
                     (module, plain_parameters(parameters), len(proved), len(members),
                      sum(counts[name] for name in members), longest, peak / 1024.0))
        for name in members:
            status, verdict, report, wall = results[name]
            if name not in proved:
                all_proved = False
                lines.append("  %s: %s" % (name, verdict_text(status, verdict, wall, args.box_budget)))
    with open(os.path.join(folder, "summary.txt"), "w") as handle:
        for name in sorted(results):
            status, verdict, report, wall = results[name]
            handle.write("%s %s %d places: %s%s\n" % (name, pairs[name], counts[name],
                                                     verdict_text(status, verdict, wall, args.box_budget),
                                                     peak_gb(report)))
    return lines, all_proved


def main():
    args = parse_arguments()
    out = os.path.realpath(args.out)
    inputs = os.path.join(out, "in")
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(inputs)
    lines = []

    def finish(line, passed):
        lines.append(line)
        with open(os.path.join(out, "summary.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        print(line)
        return 0 if passed else 1

    # Reference: the RTL as one flat module of word-level cells, kept modules as boxes
    problem = write_reference(args, args.top, inputs, os.path.join(out, "ref.log"), boxes=args.box)
    if problem:
        return finish("equiv %s: %s" % (args.top, problem), False)
    findings = read_findings(os.path.join(inputs, "findings.txt"))
    open_kinds = [kind for kind in DONT_CARE_KINDS if kind in findings]
    golden_x = args.golden_x
    if golden_x == "auto":
        golden_x = "dont_care" if open_kinds else "free"

    # Inputs one folder below the run folder, as real files
    with open(os.path.join(inputs, "ref.v")) as handle:
        reference_text = handle.read()
    with open(args.netlist) as handle:
        netlist_text = handle.read()
    ref_places = kept_instances(reference_text, args.top, args.box)
    net_places = kept_instances(netlist_text, args.top, args.box)
    pairs = {}
    if ref_places:
        notes = read_box_notes(os.path.join(inputs, "ref.v.boxes"))
        pairs, problems = match_modules(net_places, ref_places, notes)
        if problems:
            return finish("equiv %s: kept modules do not pair: %s" % (args.top, "; ".join(problems)),
                          False)
        module_lines, all_proved = prove_kept_modules(args, out, netlist_text, pairs, notes,
                                                      net_places)
        for line in module_lines:
            line = "equiv %s: %s" % (args.top, line) if not line.startswith("  ") else line
            lines.append(line)
            print(line, flush=True)
        if not all_proved:
            return finish("equiv %s: not every kept module was proved, so the unit was not run" %
                          args.top, False)
        netlist_text = strip_kept(netlist_text, args.top, pairs)
    with open(os.path.join(inputs, "netlist.v"), "w") as handle:
        handle.write(netlist_text)
    restored = restore_inputs(os.path.join(inputs, "netlist.v"), os.path.join(inputs, "ref.v"),
                              args.top)
    has_stages = bool(args.stages) and os.path.isdir(args.stages)
    if has_stages:
        shutil.copytree(args.stages, os.path.join(inputs, "stages"))

    settings = [
        ("input_paths", [["in/ref.v", "in/ref.v.boxes"], ["in/netlist.v", "in/ref.v.boxes"]]),
        ("verilog_design1_top", "'%s'" % args.top),
        ("verilog_design2_top", "'%s'" % args.top),
        ("liberty_files", [os.path.abspath(lib) for lib in args.lib]),
        ("mode", "replace"),
        ("golden_x", golden_x),
        ("coarse_cells", "true"),
        ("clock", ["clk"]),
        ("budget_wall_s", args.budget),
        ("threads", args.threads),
        ("report_json", "report.json"),
        ("log_file", "eqcheck.log"),
    ]
    if args.memory_gb:
        settings.append(("budget_rss_gb", args.memory_gb))
    if args.reset:
        settings.append(("reset", "{%s}" % ", ".join(item.replace("=", ": ") for item in args.reset)))
        if args.reset_cycles:
            settings.append(("reset_cycles", args.reset_cycles))
    if has_stages:
        settings.append(("hints", ["in/stages"]))
    if args.ignore_cell:
        settings.append(("ignored_cells", list(args.ignore_cell)))
    write_job(os.path.join(out, "job.yaml"), settings)

    # Proof of the unit
    status, verdict, report, wall = run_job(out)
    detail = ""
    if report:
        counted = report.get("counted", {})
        stores = counted.get("stores", ["?", "?"])
        detail = "%s outputs, registers %s in the RTL and %s in the netlist" % (
            counted.get("outputs_compared", "?"), stores[0], stores[1])
        if pairs:
            detail += ", %d boxes (%s pins)" % (len(net_places), counted.get("box_pins_compared", "?"))
        detail += peak_gb(report)
        if report.get("why"):
            detail += ", " + report["why"]
    passed = status == 0 and verdict == "EQUIVALENT"
    notes = []
    if not has_stages:
        notes.append("no stages")
    if args.reset:
        notes.append("reset " + ", ".join(args.reset) +
                     (" for %d ticks" % args.reset_cycles if args.reset_cycles else ""))
    if restored:
        notes.append("unconnected inputs put back: " + ", ".join(restored))
    if golden_x == "dont_care":
        notes.append("golden_x dont_care for " + (", ".join(open_kinds) or "the run"))
    line = "equiv %s: %s, %s" % (args.top, verdict_text(status, verdict, wall, args.budget), detail)
    if notes:
        line += " [%s]" % "; ".join(notes)
    return finish(line, passed)


if __name__ == "__main__":
    sys.exit(main())
