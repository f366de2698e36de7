#!/usr/bin/env python3
import argparse
import re
import sys

PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(\[\d+:\d+\]\s+)?([A-Za-z_][\w$]*)\s*;")


def read_headers(text, names):
    headers = {}
    for name in names:
        start = re.search(rf"^module {name}\(", text, re.M)
        if not start:
            sys.exit(f"shells.py: module {name} is not in the netlist")
        ports = []
        for line in text[start.end():].splitlines()[1:]:
            match = PORT_DECL.match(line)
            if match:
                ports.append((match.group(1), (match.group(2) or "").strip(), match.group(3)))
            elif line.strip().startswith(("wire", "assign")) or re.match(r"^\s+\w+ \S+ \(", line):
                break
        if not ports:
            sys.exit(f"shells.py: no ports found for module {name}")
        headers[name] = ports
    return headers


def shell(name, ports, params):
    lines = [f"module {name} #("]
    lines += [f"    parameter integer {key} = {value}," for key, value in params[:-1]]
    key, value = params[-1]
    lines += [f"    parameter integer {key} = {value}", ") ("]
    decls = [f"    {direction} wire {width + ' ' if width else ''}{port}" for direction, width, port in ports]
    lines += [decl + "," for decl in decls[:-1]] + [decls[-1], ");", ""]
    lines += ["  /* verilator lint_off UNUSEDPARAM */", '  `include "pn_params.vh"',
              "  /* verilator lint_on UNUSEDPARAM */", ""]
    checks = " || ".join(f"{key} != {value}" for key, value in params)
    lines += ["  initial begin", f"    if ({checks})",
              f'      $fatal(1, "{name}: the netlist was built for {" ".join(f"{k}={v}" for k, v in params)}");',
              "  end", ""]
    lines += [f"  {name}_gates u_gates ("]
    conns = [f"      .{port}({port})" for _, _, port in ports]
    lines += [conn + "," for conn in conns[:-1]] + [conns[-1], "  );", "", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(
        description="Wrap the kept modules of a gate netlist in shells that carry the RTL parameters.")
    parser.add_argument("netlist")
    parser.add_argument("out_netlist")
    parser.add_argument("out_shells")
    parser.add_argument("--module", action="append", required=True)
    parser.add_argument("--param", action="append", required=True, help="NAME=VALUE")
    args = parser.parse_args()

    params = [tuple(p.split("=", 1)) for p in args.param]
    with open(args.netlist) as handle:
        text = handle.read()
    headers = read_headers(text, args.module)

    # Only the definitions are renamed, so that instances reach the shells.
    for name in args.module:
        text, count = re.subn(rf"^module {name}\(", f"module {name}_gates(", text, flags=re.M)
        if count != 1:
            sys.exit(f"shells.py: {count} definitions of {name}")
    with open(args.out_netlist, "w") as handle:
        handle.write(text)
    with open(args.out_shells, "w") as handle:
        for name in args.module:
            handle.write(shell(name, headers[name], params))


if __name__ == "__main__":
    main()
