#!/usr/bin/env python3
"""Fails when any master response input reaches a master request output without a flop."""

import json
import sys


def main():
    netlist = json.load(open(sys.argv[1]))
    top = next(m for m in netlist["modules"].values() if m.get("attributes", {}).get("top"))
    ports = top["ports"]
    sources = set(ports["m_rsp_i"]["bits"])
    sinks = set(ports["m_req_o"]["bits"])
    fanout = {}
    flops = 0
    for cell in top["cells"].values():
        if "DFF" in cell["type"] or "dff" in cell["type"] or "LATCH" in cell["type"]:
            flops += 1
            continue
        ins = []
        outs = []
        for pin, bits in cell["connections"].items():
            if cell["port_directions"][pin] == "input":
                ins.extend(bits)
            else:
                outs.extend(bits)
        for bit in ins:
            fanout.setdefault(bit, []).extend(outs)
    seen = set(sources)
    todo = list(sources)
    while todo:
        bit = todo.pop()
        for nxt in fanout.get(bit, []):
            if nxt not in seen:
                seen.add(nxt)
                todo.append(nxt)
    reached = sorted(b for b in sinks if b in seen and isinstance(b, int))
    if flops == 0:
        print("port paths: netlist has no flops, check cannot run")
        return 1
    print(f"port paths: {len(reached)} m_req_o bits reached from m_rsp_i through logic ({flops} flops)")
    return 1 if reached else 0


if __name__ == "__main__":
    sys.exit(main())
