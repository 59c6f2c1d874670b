#!/usr/bin/env python3

import sys

PORTS = ["rst_ni", "axil_req_i", "axil_rsp_o", "irq_o", "s_llr_i", "s_llr_ready_o", "m_out_o",
         "m_out_ready_i", "s_enc_i", "s_enc_ready_o", "m_enc_o", "m_enc_ready_i"]


def read(path):
    rows = []
    with open(path) as trace:
        for number, line in enumerate(trace, 1):
            fields = line.split()
            if len(fields) != len(PORTS) + 1 or not fields[0].isdigit():
                sys.exit(f"trace_diff.py: {path} line {number} unparsed")
            rows.append(fields)
    if not rows:
        sys.exit(f"trace_diff.py: {path} is empty")
    return rows


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: trace_diff.py RTL_TRACE NETLIST_TRACE")
    rtl = read(sys.argv[1])
    netlist = read(sys.argv[2])

    for rtl_row, netlist_row in zip(rtl, netlist):
        if rtl_row == netlist_row:
            continue
        ports = [PORTS[index] for index in range(len(PORTS))
                 if rtl_row[index + 1] != netlist_row[index + 1]]
        print(f"trace: first difference in cycle {rtl_row[0]} ({netlist_row[0]} on the netlist), "
              f"ports {' '.join(ports)}")
        for index in range(len(PORTS)):
            if rtl_row[index + 1] != netlist_row[index + 1]:
                print(f"trace:   {PORTS[index]} rtl     {rtl_row[index + 1]}")
                print(f"trace:   {PORTS[index]} netlist {netlist_row[index + 1]}")
        return 1
    if len(rtl) != len(netlist):
        print(f"trace: {len(rtl)} cycles on the RTL and {len(netlist)} on the netlist, "
              "identical up to the shorter")
        return 1
    print(f"trace: {len(rtl)} cycles identical")
    return 0


if __name__ == "__main__":
    sys.exit(main())
