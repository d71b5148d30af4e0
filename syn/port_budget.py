#!/usr/bin/env python3
import json
import sys
import threading
import traceback

# UNITS RUN ALONE
UNITS = {
    "kmc_axi_port_split", "kmc_axi_port_rob", "kmc_axi_port_wbuf", "kmc_arb",
    "kmc_cmdq", "kmc_cmdq_hit", "kmc_cmdq_age", "kmc_cmdq_rd_cam", "kmc_cmdq_wr_cam",
    "kmc_cmdq_count", "kmc_cmdq_hazard", "kmc_cmdq_issue", "kmc_sched", "kmc_sched_queue",
    "kmc_sched_summary", "kmc_sched_bypass", "kmc_sched_close", "kmc_sched_refresh",
    "kmc_sched_row", "kmc_sched_direction", "kmc_bank", "kmc_dp_read", "kmc_dp_write",
    "kmc_ecc", "kmc_ref", "kmc_pwr", "kmc_init", "kmc_csr",
}

FLOPS = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe",
         "$aldff", "$aldffe", "$dffsr", "$dffsre", "$ff"}


def base(name):
    return name.split("$")[0]


def path(name):
    return name.split("$", 1)[1] if "$" in name else name


class Design:
    def __init__(self, modules):
        self.modules = modules
        self.parent = {}
        for name, module in modules.items():
            for cell_name, cell in module["cells"].items():
                if cell["type"] in modules and not self.is_blackbox(cell["type"]):
                    self.parent[cell["type"]] = (name, cell_name)
        self.drivers = {}
        self.memo = {}

    def is_blackbox(self, name):
        return name in self.modules and self.modules[name].get("attributes", {}).get("blackbox")

    def driver_index(self, name):
        if name not in self.drivers:
            index = {}
            module = self.modules[name]
            for port, info in module["ports"].items():
                if info["direction"] == "input":
                    for position, bit in enumerate(info["bits"]):
                        index[bit] = ("port", port, position)
            for cell_name, cell in module["cells"].items():
                for port, bits in cell["connections"].items():
                    if cell.get("port_directions", {}).get(port) == "output":
                        for position, bit in enumerate(bits):
                            index[bit] = ("cell", cell_name, port, position)
            self.drivers[name] = index
        return self.drivers[name]

    def sources(self, name, bit, receiver):
        """Sources of one bit seen from a receiver instance, and the wrappers whose logic lies between."""
        if isinstance(bit, str):
            return frozenset(), frozenset()
        key = (name, bit, receiver)
        if key in self.memo:
            return self.memo[key]
        self.memo[key] = (frozenset(), frozenset())
        driver = self.driver_index(name).get(bit)
        found, glue = frozenset(), frozenset()
        if driver is None:
            pass
        elif driver[0] == "port":
            if name not in self.parent:
                found = frozenset({("external", driver[1])})
            else:
                parent, cell_name = self.parent[name]
                parent_bit = self.modules[parent]["cells"][cell_name]["connections"][driver[1]][driver[2]]
                found, glue = self.sources(parent, parent_bit, receiver)
        else:
            cell = self.modules[name]["cells"][driver[1]]
            kind = cell["type"]
            if self.is_blackbox(kind):
                found = frozenset({("macro", base(kind))})
            elif kind in self.modules:
                inside = path(kind)
                if base(kind) in UNITS and not receiver.startswith(inside + "."):
                    found = frozenset({("unit", base(kind), driver[2])})
                else:
                    inner_bit = self.modules[kind]["ports"][driver[2]]["bits"][driver[3]]
                    found, glue = self.sources(kind, inner_bit, receiver)
            elif kind in FLOPS or (kind == "$memrd_v2" and "1" in str(cell["parameters"].get("CLK_ENABLE", ""))):
                found = frozenset({("flop", name)})
            else:
                glue = frozenset({base(name)})
                for port, bits in cell["connections"].items():
                    if cell["port_directions"].get(port) == "input":
                        for input_bit in bits:
                            more, wrappers = self.sources(name, input_bit, receiver)
                            found |= more
                            glue |= wrappers
        self.memo[key] = (found, glue)
        return found, glue

    def output_class(self, name, bit):
        """flop, macro or logic for the driver of one output bit inside its own unit."""
        while True:
            if isinstance(bit, str):
                return None
            driver = self.driver_index(name).get(bit)
            if driver is None:
                return None
            if driver[0] == "port":
                return "logic"
            cell = self.modules[name]["cells"][driver[1]]
            kind = cell["type"]
            if self.is_blackbox(kind):
                return "macro"
            if kind in self.modules:
                name, bit = kind, self.modules[kind]["ports"][driver[2]]["bits"][driver[3]]
                continue
            if kind in FLOPS:
                return "flop"
            return "logic"


def read_budget(file_name):
    rows, glue_rows = {}, {}
    with open(file_name) as budget:
        for line in budget:
            if line.startswith("#") or not line.strip():
                continue
            module, port, driver, receiver, reason = line.rstrip("\n").split("\t")
            if driver == "glue":
                glue_rows[(module, port)] = reason
                continue
            if int(driver) + int(receiver) > 100:
                sys.exit(f"port_budget: {module} {port} shares add up past the cycle")
            if not reason.strip():
                sys.exit(f"port_budget: {module} {port} has no reason")
            rows[(module, port)] = (int(driver), int(receiver))
    return rows, glue_rows


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: port_budget.py HIERARCHY.json BUDGET.tsv UNIT SHARES.tcl")
    hierarchy, budget_file, unit, output = sys.argv[1:5]
    design = Design(json.load(open(hierarchy))["modules"])
    budget, glue_rows = read_budget(budget_file)
    flop, macro, external, glue_row, unlisted_row = (
        budget[("*", kind)] for kind in ("flop", "macro", "external", "glue", "unlisted"))
    external_share, glue_extra = external[0], glue_row[0]
    instances = [name for name in design.modules if base(name) == unit and "$" in name]

    # DRIVER SHARE OF EVERY UNIT OUTPUT
    shares = {}
    unlisted = []

    def driver_share(module_name, port):
        key = (base(module_name), port)
        if key not in shares:
            if key in budget:
                shares[key] = budget[key]
            else:
                bits = design.modules[module_name]["ports"][port]["bits"]
                classes = {design.output_class(module_name, bit) for bit in bits} - {None}
                if classes <= {"flop"}:
                    shares[key] = flop
                elif classes <= {"flop", "macro"}:
                    shares[key] = macro
                else:
                    shares[key] = unlisted_row
                    unlisted.append(key)
        return shares[key]

    def share_of(source):
        if source[0] == "unit":
            owner = next(name for name in design.modules if base(name) == source[1] and "$" in name)
            return driver_share(owner, source[2])[0]
        if source[0] == "macro":
            return macro[0]
        if source[0] == "flop":
            return flop[0]
        return external_share

    inputs, outputs, wrappers = {}, {}, {}
    for instance in instances:
        receiver = path(instance)
        for port, info in design.modules[instance]["ports"].items():
            if port in ("clk", "rst_n"):
                continue
            if info["direction"] == "output":
                outputs[port] = driver_share(instance, port)[1]
                continue
            parent, cell_name = design.parent[instance]
            found, glue = frozenset(), frozenset()
            for bit in design.modules[parent]["cells"][cell_name]["connections"][port]:
                more, through = design.sources(parent, bit, receiver)
                found |= more
                glue |= through
            if glue:
                wrappers.setdefault(port, set()).update(glue)
            if (unit, port) in budget:
                arrival = budget[(unit, port)][0]
                how = "table"
            elif not found:
                arrival, how = external_share, "constant"
            else:
                arrival = max(share_of(source) for source in found)
                how = "glue" if glue else "direct"
                if glue:
                    arrival += glue_extra
            if arrival > inputs.get(port, (-1,))[0]:
                inputs[port] = (arrival, how, sorted(found))

    # GENERATED SDC
    with open(output, "w") as sdc:
        sdc.write("set kmc_input_share [dict create]\nset kmc_output_share [dict create]\n")
        for port, (arrival, how, found) in sorted(inputs.items()):
            names = " ".join(sorted({"%s.%s" % (s[1], s[2]) if s[0] == "unit" else s[0] for s in found}))[:200]
            sdc.write(f"dict set kmc_input_share {port} {arrival / 100:.2f} ;# {how} {names}\n")
        for port, rest in sorted(outputs.items()):
            sdc.write(f"dict set kmc_output_share {port} {rest / 100:.2f}\n")
    # Inputs behind wrapper logic are named in the table, so a change of the
    # RTL that adds or removes such logic is reported here.
    for port in sorted(set(wrappers) - {p for m, p in glue_rows if m == unit}):
        through = " and ".join(sorted(wrappers[port]))
        print(f"port_budget: {unit}.{port} is driven through {through} and has no glue row")
    for port in sorted({p for m, p in glue_rows if m == unit} - set(wrappers)):
        print(f"port_budget: {unit}.{port} has a glue row but no wrapper logic before it")
    for module, port in sorted(set(unlisted)):
        print(f"port_budget: no row for the combinational output {module}.{port}, it takes {unlisted_row[0]}%")


def run(outcome):
    try:
        main()
    except SystemExit as stop:
        outcome.append(stop.code)
    except BaseException:
        traceback.print_exc()
        outcome.append(1)


if __name__ == "__main__":
    # Glue cones are traced by recursion, deeper than the default stack allows
    sys.setrecursionlimit(200000)
    threading.stack_size(512 * 1024 * 1024)
    outcome = []
    worker = threading.Thread(target=run, args=(outcome,))
    worker.start()
    worker.join()
    sys.exit(outcome[0] if outcome else 0)
