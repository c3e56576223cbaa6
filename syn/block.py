# ============================================================================
# block.py : block netlist assembled from the layout runs
# ============================================================================
# Run by yosys -y. A run that cuts instances out becomes a wrapper, which
# restores the nets that syn/pnr/evert.tcl left to the level above.
import fnmatch
import functools
import hashlib
import os
import re
import sys

from pyosys import libyosys as ys

PLATFORM = "asap7"


def fail(message):
    print("block: " + message)
    sys.exit(1)


def read_runs(root, names):
    runs = {}
    for run in names:
        text = open(os.path.join(root, "syn", "pnr", run + ".mk")).read()
        fields = dict(re.findall(r"^export\s+(\w+)\s*=[ \t]*(.*)$", text, re.M))
        if "DESIGN_NAME" not in fields:
            fail("no DESIGN_NAME in syn/pnr/%s.mk" % run)
        runs[run] = {"design": fields["DESIGN_NAME"].strip(),
                     "evert": fields.get("SIR_PNR_EVERT", "").split(),
                     "instance": fields.get("SIR_PNR_INSTANCE", "").split()}
    return runs


@functools.lru_cache(maxsize=None)
def netlist_ports(path):
    """Ports of the first module of a netlist, read up to its first instance."""
    ports = {}
    with open(path) as netlist:
        for text in netlist:
            found = re.match(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;", text)
            if found:
                width = abs(int(found.group(2)) - int(found.group(3))) + 1 if found.group(2) else 1
                ports[found.group(4).lstrip("\\")] = (found.group(1), width)
            elif text.startswith("endmodule") or (ports and re.match(r"^\s*[^\s(]+\s+[^\s(]+\s*\($", text)):
                break
    return ports


def clean(name):
    return re.sub(r"[\[\].]", "_", name)


def plain(id_string):
    return id_string.str().lstrip("\\")


class Assembly:
    def __init__(self, design, runs, home):
        self.design = design
        self.runs = runs
        self.home = home
        self.by_design = {}
        for run, config in runs.items():
            self.by_design.setdefault(config["design"], []).append(run)
        self.errors = []
        self.missing = []
        self.used = []
        self.instances = []
        self.wrapped = {}
        self.wrappers = []
        self.types = {}
        self.digests = {}

    def result(self, run, name):
        return os.path.join(self.home, run, "results", PLATFORM, run, "base", name)

    def base_name(self, module):
        name = module.get_string_attribute(ys.IdString("\\hdlname")) or plain(module.name)
        return re.sub(r"\$.*$", "", name.split(" ")[-1])

    def run_of(self, module, path):
        """The run of a module, picked by instance path where several share it."""
        base = self.base_name(module)
        found = self.by_design.get(base, [])
        if len(found) > 1:
            found = [run for run in found if any(fnmatch.fnmatchcase(path, pattern)
                                                 for pattern in self.runs[run]["instance"])]
        if len(found) != 1:
            self.errors.append("%s (%s) is laid out by %s" % (path, base, ", ".join(found) or "no run"))
            return None
        return found[0]

    def child(self, cell, path):
        """Retypes a cut instance to its run's module or wrapper."""
        module = self.design.module(cell.type)
        if module is None:
            self.errors.append("%s has no module %s" % (path, plain(cell.type)))
            return
        run = self.run_of(module, path)
        if run is None:
            return
        # A run laid out once must stand for identical instances. The frontend
        # names and orders its cells differently in another elaboration, so
        # the run's own top is not compared.
        digest = self.digest(module)
        first = self.types.setdefault(run, (digest, path))
        if first[0] != digest:
            self.errors.append("%s differs from %s, which run %s stands for" % (path, first[1], run))
            return
        if run not in self.used:
            self.used.append(run)
            for name in ("6_final.v", "6_final.spef"):
                if not os.path.isfile(self.result(run, name)):
                    self.missing.append("%s (%s)" % (run, name))
        if self.runs[run]["evert"]:
            if cell.type.str() not in self.wrapped:
                self.wrapped[cell.type.str()] = self.wrap(module, run, path)
            cell.type = ys.IdString(self.wrapped[cell.type.str()])
            self.instances.append((path + "/u_pnr", run))
        else:
            netlist = self.result(run, "6_final.v")
            if os.path.isfile(netlist):
                self.check_ports(cell, netlist, path, run)
            cell.type = ys.IdString("\\" + self.runs[run]["design"])
            self.instances.append((path, run))
        for key in list(cell.parameters.keys()):
            cell.unsetParam(key)

    def digest(self, module):
        """Hash of a module's elaborated contents, child modules included."""
        key = module.name.str()
        if key not in self.digests:
            text = module.to_rtlil_str()
            text = text[re.search(r"^module \S+$", text, re.M).end():]
            for name, cell in module.cells_.items():
                child = self.design.module(cell.type)
                if child is not None:
                    text = text.replace(cell.type.str() + " ", self.digest(child) + " ")
            # names made up by the frontend are numbered across the design
            names = {}
            text = re.sub(r"\$\S*\$\S*", lambda m: names.setdefault(m.group(0), "$%d" % len(names)), text)
            self.digests[key] = hashlib.sha1(text.encode()).hexdigest()
        return self.digests[key]

    def check_ports(self, cell, netlist, path, run):
        """Pins of an instance against the ports of its run's netlist."""
        ports = netlist_ports(netlist)
        pins = {plain(port): signal.size() for port, signal in cell.connections().items()}
        for name in sorted(set(ports) | set(pins)):
            if name not in ports or name not in pins or ports[name][1] != pins[name]:
                self.errors.append("%s: pin %s has %s bits, port of run %s %s" % (
                    path, name, pins.get(name, "no"), run, ports[name][1] if name in ports else "none"))

    def cut_cells(self, module, patterns):
        cells = []
        for name, cell in list(module.cells_.items()):
            if patterns is None or any(fnmatch.fnmatchcase(plain(name), p) for p in patterns):
                cells.append(cell)
        return cells

    def descend(self, module, path, cells):
        """Renames and retypes the cut instances of one module."""
        for cell in cells:
            name = clean(plain(cell.name))
            if name != plain(cell.name):
                module.rename(cell, ys.IdString("\\" + name))
            if cell.type.str().startswith("$"):
                self.errors.append("%s/%s is logic of no run (%s)" % (path, name, cell.type.str()))
                continue
            self.child(cell, path + "/" + name)

    def wrap(self, module, run, path):
        """Turns a module whose run cuts instances out into a wrapper."""
        config = self.runs[run]
        cut = self.cut_cells(module, config["evert"])
        if not cut:
            self.errors.append("%s: run %s cuts nothing out of %s" % (path, run, plain(module.name)))
        pins = {}
        for cell in cut:
            for port, signal in cell.connections().items():
                pins[clean(plain(cell.name) + "__" + plain(port))] = signal
            name = clean(plain(cell.name))
            if name != plain(cell.name):
                module.rename(cell, ys.IdString("\\" + name))

        wrapper = "%s__block" % run
        self.design.rename(module, ys.IdString("\\" + wrapper))
        self.wrappers.append(wrapper)

        # own logic of the run, which its netlist replaces
        own = "%s/c:* %s/p:* %s/m:* %%u %%u" % ((wrapper,) * 3)
        for cell in cut:
            own += " %s/c:%s %%d" % (wrapper, plain(cell.name))
        ys.run_pass("delete " + own, self.design)

        # Only nets wired straight from inputs, cut outputs or constants stay.
        # The others were driven by the run's own logic, and its ports drive
        # them now.
        sources = set()
        for cell in cut:
            child = self.design.module(cell.type)
            for port, signal in cell.connections().items():
                if child is not None and child.wire(port).port_output:
                    sources.update((b.wire.name.str(), b.offset) for b in signal.bits() if b.wire)
        kept = []
        for left, right in module.connections():
            if all(b.wire is None or b.wire.port_input or (b.wire.name.str(), b.offset) in sources
                   for b in right.bits()):
                kept.append((left, right))
        module.new_connections(kept)
        netlist = self.result(run, "6_final.v")
        if os.path.isfile(netlist):
            own = module.addCell(ys.IdString("\\u_pnr"), ys.IdString("\\" + config["design"]))
            for port, (direction, width) in netlist_ports(netlist).items():
                wire = module.wire(ys.IdString("\\" + port))
                if port in pins:
                    signal = pins[port]
                elif wire is not None and wire.port_id > 0:
                    signal = ys.SigSpec(wire)
                else:
                    self.errors.append("%s: port %s of run %s matches no pin" % (path, port, run))
                    continue
                if signal.size() != width:
                    self.errors.append("%s: port %s of run %s has %d bits, the pin %d"
                                       % (path, port, run, width, signal.size()))
                    continue
                own.setPort(ys.IdString("\\" + port), signal)
        self.descend(module, path, cut)
        return "\\" + wrapper


def main():
    root = os.environ["SIR_ROOT"]
    home = os.environ["SIR_PNR_HOME"]
    top = os.environ.get("SIR_BLOCK_TOP", "sir_demod")
    output = os.environ["SIR_BLOCK_DIR"]
    runs = read_runs(root, os.environ["SIR_PNR_RUNS"].split())

    design = ys.Design()
    macros = ""
    for lib in os.environ["SIR_MACRO_LIBS"].split():
        ys.run_pass("read_liberty -lib " + lib, design)
        macros += " --blackboxed-module " + os.path.basename(lib).split(".")[0]
    ys.run_pass("read_slang -D SYNTHESIS -D SIR_ASAP7_MACROS --keep-hierarchy --compat=vcs "
                "--ignore-assertions --top %s -I %s/rtl/common %s %s"
                % (top, root, macros, os.environ["SIR_RTL_FILES"]), design)
    ys.run_pass("hierarchy -check -top " + top, design)
    ys.run_pass("opt_clean -purge", design)

    assembly = Assembly(design, runs, home)
    top_module = design.module(ys.IdString("\\" + top))
    if top in assembly.by_design:
        # a top laid out by one run is that run's netlist alone
        holder = design.addModule(ys.IdString("\\sir_block_holder"))
        cell = holder.addCell(ys.IdString("\\u_top"), top_module.name)
        for name in top_module.ports:
            port = top_module.wire(name)
            cell.setPort(name, ys.SigSpec(holder.addWire(name, port.width)))
        assembly.child(cell, "")
        assembly.instances = [(p.lstrip("/"), r) for p, r in assembly.instances]
        top_name = plain(cell.type)
    else:
        assembly.descend(top_module, "", assembly.cut_cells(top_module, None))
        assembly.instances = [(p.lstrip("/"), r) for p, r in assembly.instances]
        assembly.wrappers.append(top)
        top_name = top

    for error in assembly.errors:
        print("block: " + error)
    for missing in assembly.missing:
        print("block: missing result of run " + missing)
    if assembly.errors or assembly.missing:
        fail("%d assembly errors, %d missing results" % (len(assembly.errors), len(assembly.missing)))

    # ------------------------------------------------------------------------
    # Outputs
    # ------------------------------------------------------------------------
    os.makedirs(output, exist_ok=True)
    wrappers = os.path.join(output, "wrappers.v")
    if assembly.wrappers:
        ys.run_pass("select -none", design)
        ys.run_pass("select %s" % " ".join(assembly.wrappers), design)
        ys.run_pass("opt_clean -purge", design)
        ys.run_pass("write_verilog -noattr -noexpr -nohex -nodec -selected " + wrappers, design)
    else:
        open(wrappers, "w").close()
    with open(os.path.join(output, "block.tcl"), "w") as listing:
        listing.write("set block_top %s\n" % top_name)
        listing.write("set block_netlists [list %s %s]\n" % (
            " ".join(assembly.result(r, "6_final.v") for r in assembly.used), wrappers))
        listing.write("set block_parasitics [list \\\n")
        for path, run in assembly.instances:
            listing.write("  {{%s} %s} \\\n" % (path, assembly.result(run, "6_final.spef")))
        listing.write("]\n")
    print("block: %s from %d runs, %d instances, %d wrappers"
          % (top_name, len(assembly.used), len(assembly.instances), len(assembly.wrappers)))


main()
