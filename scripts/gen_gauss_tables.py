#!/usr/bin/env python3
# =============================================================================
# gen_gauss_tables.py : writes the Box-Muller radius and cosine tables
# =============================================================================
"""Write rtl/common/prt_gauss_rom.sv from the formulas of the Noise unit
specification, section 3. Run from the repository root."""

import math
import subprocess
import sys

U_BITS = 16
MANT_BITS = 5
OCTAVES = U_BITS + 1
RADIUS_ENTRIES = OCTAVES << MANT_BITS
RADIUS_FRAC = 13
COS_ENTRIES = 256
COS_FRAC = 15


def round_half_up(value):
    return math.floor(value + 0.5)


def radius_index(u1):
    zeros = U_BITS - u1.bit_length()
    shifted = (u1 << zeros) & ((1 << U_BITS) - 1)
    mant = (shifted >> (U_BITS - 1 - MANT_BITS)) & ((1 << MANT_BITS) - 1)
    return (zeros << MANT_BITS) | mant


def radius_table():
    sums = [0.0] * RADIUS_ENTRIES
    counts = [0] * RADIUS_ENTRIES
    for u1 in range(1 << U_BITS):
        index = radius_index(u1)
        sums[index] += -2.0 * math.log((u1 + 0.5) / (1 << U_BITS))
        counts[index] += 1
    table = []
    for index in range(RADIUS_ENTRIES):
        if counts[index] == 0:
            table.append(0)
        else:
            mean = sums[index] / counts[index]
            table.append(round_half_up(math.sqrt(mean) * (1 << RADIUS_FRAC)))
    return table


def cos_table():
    return [
        round_half_up((1 << COS_FRAC) * math.cos(2.0 * math.pi * (i + 0.5) / 1024.0))
        for i in range(COS_ENTRIES)
    ]


def case_lines(table, addr_w, data_w):
    width = len(f"{addr_w}'d{len(table) - 1}:") + 1
    lines = []
    for index, value in enumerate(table):
        label = f"{addr_w}'d{index}:".ljust(width)
        lines.append(f"      {label}value = {data_w}'d{value};")
    return lines


def main():
    radius = radius_table()
    cosine = cos_table()
    out = []
    out.append("// " + "=" * 77)
    out.append("// prt_gauss_rom.sv : Box-Muller tables, from scripts/gen_gauss_tables.py")
    out.append("// " + "=" * 77)
    out.append("")
    out.append("module prt_gauss_rom (")
    out.append("    input  logic [ 9:0] i_radius_index,")
    out.append("    input  logic [ 7:0] i_cos_index_a,")
    out.append("    input  logic [ 7:0] i_cos_index_b,")
    out.append("    output logic [15:0] o_radius,")
    out.append("    output logic [15:0] o_cos_a,")
    out.append("    output logic [15:0] o_cos_b")
    out.append(");")
    out.append("")
    out.append("  // " + "=" * 75)
    out.append("  // Radius, round(2^13 * rms radius of the bin)")
    out.append("  // " + "=" * 75)
    out.append("")
    out.append("  function automatic logic [15:0] radius(logic [9:0] index);")
    out.append("    logic [15:0] value;")
    out.append("    case (index)")
    out.extend(case_lines(radius, 10, 16))
    out.append("      default: value = 16'd0;")
    out.append("    endcase")
    out.append("    return value;")
    out.append("  endfunction")
    out.append("")
    out.append("  // " + "=" * 75)
    out.append("  // Cosine, round(2^15 * cos(2 pi (i + 0.5) / 1024))")
    out.append("  // " + "=" * 75)
    out.append("")
    out.append("  function automatic logic [15:0] cosine(logic [7:0] index);")
    out.append("    logic [15:0] value;")
    out.append("    case (index)")
    out.extend(case_lines(cosine, 8, 16))
    out.append("      default: value = 16'd0;")
    out.append("    endcase")
    out.append("    return value;")
    out.append("  endfunction")
    out.append("")
    out.append("  assign o_radius = radius(i_radius_index);")
    out.append("  assign o_cos_a  = cosine(i_cos_index_a);")
    out.append("  assign o_cos_b  = cosine(i_cos_index_b);")
    out.append("")
    out.append("endmodule")
    path = sys.argv[1] if len(sys.argv) > 1 else "rtl/common/prt_gauss_rom.sv"
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(out) + "\n")
    subprocess.run(["verible-verilog-format", "--inplace", path], check=True)

    # Summary for the specification
    second = 0.0
    for u1 in range(1 << U_BITS):
        second += radius[radius_index(u1)] ** 2
    second /= 1 << U_BITS
    cos_power = sum(c * c for c in cosine) / COS_ENTRIES
    print(f"radius max {max(radius)}, E[R^2] {second / (1 << 2 * RADIUS_FRAC):.6f}")
    print(f"cos max {max(cosine)}, E[c^2] {cos_power / (1 << 2 * COS_FRAC):.6f}")


if __name__ == "__main__":
    main()
