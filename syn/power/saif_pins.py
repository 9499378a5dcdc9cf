#!/usr/bin/env python3
import argparse
import re
import sys

NET_LINE = re.compile(r"^\((\S+) \(T0 (\d+)\) \(T1 (\d+)\) \(TX (\d+)\) \(TC (\d+)\)\)\s*$")
HEADER = re.compile(r"^\((TIMESCALE|DURATION) ([^)]*)\)\s*$")
CELL_START = re.compile(r"^  ([A-Za-z]\w*) (\\\S+|[A-Za-z_]\w*)\s+\($")
PIN_LINE = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
TOKEN = re.compile(r"\\(\S+)|([A-Za-z_][\w$]*(?:\[\d+\])?)|(\d+'[bh][0-9a-fA-Fx]+)|([{},])|\s+")


def unescape(name):
    return re.sub(r"\\(.)", r"\1", name)


def read_activity(path):
    """{net: (T0, T1, TX, TC)} of the scope's nets, with the timescale and duration."""
    nets = {}
    header = {}
    with open(path) as handle:
        for line in handle:
            match = NET_LINE.match(line)
            if match:
                nets[unescape(match.group(1))] = match.group(2, 3, 4, 5)
                continue
            match = HEADER.match(line)
            if match:
                header[match.group(1)] = match.group(2).strip()
    if "DURATION" not in header or not nets:
        raise RuntimeError("%s holds no activity" % path)
    return nets, header


def expression_nets(text):
    """Nets of a pin connection, most significant bit first; None for a constant."""
    nets = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            raise ValueError("cannot read the connection %r" % text)
        position = match.end()
        if match.group(1):
            nets.append(match.group(1))
        elif match.group(2):
            nets.append(match.group(2))
        elif match.group(3):
            nets.extend([None] * int(match.group(3).split("'")[0]))
    return nets


def cells(path):
    """(instance, {pin bit: net}) of every cell of the netlist, one pin a line."""
    with open(path) as handle:
        name = None
        pins = {}
        for line in handle:
            if name is None:
                match = CELL_START.match(line)
                if match:
                    name = match.group(2)[1:] if match.group(2).startswith("\\") else match.group(2)
                    pins = {}
                continue
            if line.startswith("  );"):
                yield name, pins
                name = None
                continue
            match = PIN_LINE.match(line)
            if not match:
                raise ValueError("cannot read %r in cell %s" % (line.strip(), name))
            pin, text = match.groups()
            bits = expression_nets(text)
            if text.lstrip().startswith("{"):
                for offset, net in enumerate(bits):
                    pins["%s[%d]" % (pin, len(bits) - 1 - offset)] = net
            elif len(bits) == 1:
                pins[pin] = bits[0]
            else:
                raise ValueError("cannot read %r in cell %s" % (line.strip(), name))


def saif_name(name):
    """A cell name as the timing tool holds it: brackets of escaped names are escaped."""
    return name.replace("[", "\\[").replace("]", "\\]")


def write_pin_activity(nets, header, netlist, scope, path):
    """Writes the pin activity; returns the connected nets that have none.

    The simulator writes one entry a net of the netlist's top module, while
    report_power looks activity up by cell pin. Every pin is given the activity
    of its net, and the top's nets stay, so that the ports keep theirs.
    """
    missing = set()
    with open(path, "w") as out:
        out.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(DIVIDER / )\n')
        out.write("(TIMESCALE %s)\n(DURATION %s)\n" % (header["TIMESCALE"], header["DURATION"]))
        levels = scope.split("/")
        for level in levels:
            out.write("(INSTANCE %s\n" % level)

        # the top's own nets, of which the ports are found
        out.write("(NET\n")
        for net, (t0, t1, tx, tc) in nets.items():
            out.write("(%s (T0 %s) (T1 %s) (TX %s) (TC %s))\n" % (saif_name(net), t0, t1, tx, tc))
        out.write(")\n")

        for instance, pins in cells(netlist):
            rows = []
            for pin, net in pins.items():
                if net is None:
                    continue
                if net not in nets:
                    missing.add(net)
                    continue
                t0, t1, tx, tc = nets[net]
                rows.append("(%s (T0 %s) (T1 %s) (TX %s) (TC %s))" % (pin, t0, t1, tx, tc))
            if rows:
                out.write("(INSTANCE %s\n(NET\n%s\n)\n)\n" % (saif_name(instance), "\n".join(rows)))
        out.write(")\n" * len(levels))
        out.write(")\n")
    return missing


def main():
    parser = argparse.ArgumentParser(description="Net activity of a flat netlist onto its cell pins")
    parser.add_argument("--saif", required=True, help="activity of the top module's nets")
    parser.add_argument("--netlist", required=True, help="flat netlist")
    parser.add_argument("--scope", required=True, help="instance path of the netlist, a/b")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    nets, header = read_activity(args.saif)
    missing = write_pin_activity(nets, header, args.netlist, args.scope, args.out)
    if missing:
        print("saif_pins: %d connected nets have no activity, such as %s"
              % (len(missing), ", ".join(sorted(missing)[:5])))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
