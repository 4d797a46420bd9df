#!/usr/bin/env python3
"""Write the reset X check testbench for a cht_mshr netlist."""
import re
import sys

# inputs that are known in the slice after reset, the rest carry unknown payload
KNOWN = {
    "i_clk", "i_rst_n", "i_walking", "i_compare_valid", "i_decide_valid", "i_fill_issue",
    "i_replay_issue", "i_m_arready", "i_fill_done_valid", "i_fb_release_valid", "i_wb_set_valid",
    "i_wb_clr_valid", "i_wb_line_valid", "i_r_free", "i_b_free", "i_dq_free", "i_tag_issue",
}
# the early decision's valid bit is the top bit of dec_t
VALID_TOP = {"i_decide_pre"}
CHECKED = [
    "o_fill_valid", "o_replay_valid", "o_m_arvalid", "o_rsv_r", "o_rsv_b", "o_dq_rsv", "o_mcmd_valid",
    "o_release_valid",
]


def ports(netlist):
    text = open(netlist).read()
    start = text.index("module cht_mshr(")
    body = text[start:text.index("endmodule", start)]
    found = {}
    for kind, width, name in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?\\?([\w.\[\]]+)\s*;",
                                        body, re.M):
        bits = 1
        if width:
            high, low = re.match(r"\[(\d+):(\d+)\]", width.strip()).groups()
            bits = abs(int(high) - int(low)) + 1
        found[name] = (kind, bits)
    return found


def main():
    netlist, out = sys.argv[1], sys.argv[2]
    found = ports(netlist)
    missing = [p for p in CHECKED + sorted(KNOWN | VALID_TOP) if p not in found]
    if missing:
        sys.exit("netlist lacks ports: " + " ".join(missing))
    lines = ["`timescale 1ns / 1ps", "module tb_xcheck;"]
    for name, (kind, bits) in found.items():
        lines.append("  %s [%d:0] %s;" % ("reg" if kind == "input" else "wire", bits - 1, name))
    lines.append("  integer cycle;")
    lines.append("  integer errors;")
    lines.append("  cht_mshr dut (")
    lines.append(",\n".join("      .%s(%s)" % (n, n) for n in found))
    lines.append("  );")
    lines.append("  always #1 i_clk = ~i_clk;")
    lines.append("  initial begin")
    lines.append("    i_clk = 1'b0;")
    lines.append("    errors = 0;")
    for name, (kind, bits) in found.items():
        if kind != "input" or name == "i_clk":
            continue
        if name in VALID_TOP:
            lines.append("    %s = {1'b0, {%d{1'bx}}};" % (name, bits - 1))
        elif name == "i_m_arready":
            lines.append("    %s = 1'b1;" % name)
        elif name in ("i_r_free", "i_b_free", "i_dq_free"):
            lines.append("    %s = {%d{1'b1}};" % (name, bits))
        elif name in KNOWN:
            lines.append("    %s = '0;" % name)
        else:
            lines.append("    %s = {%d{1'bx}};" % (name, bits))
    lines.append("    for (cycle = 0; cycle < 40; cycle = cycle + 1) begin")
    lines.append("      @(negedge i_clk);")
    lines.append("      if (cycle >= 8) begin")
    for name in CHECKED:
        lines.append("        if (^%s === 1'bx) begin" % name)
        lines.append("          $display(\"FAIL cycle %%0d: %s unknown\", cycle);" % name)
        lines.append("          errors = errors + 1;")
        lines.append("        end")
    lines.append("      end")
    lines.append("      if (cycle == 3) i_rst_n = 1'b1;")
    lines.append("    end")
    lines.append("    if (errors == 0) $display(\"PASS\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    open(out, "w").write("\n".join(lines) + "\n")


main()
