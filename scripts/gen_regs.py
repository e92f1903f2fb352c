#!/usr/bin/env python3
# =============================================================================
# gen_regs.py : register map table and C header writer
# =============================================================================
"""Writes the C header of one block from its register table below, or
prints the table as reStructuredText with --rst for the block's interface
specification.  --block selects tq_pfc (the default), tq_jetmet or
tq_pvfind."""
import pathlib
import sys

ID_VALUE = 0x54515046
LATENCY = 133
VERSION_MAJOR = 1
VERSION_MINOR = 0
VERSION_VALUE = VERSION_MAJOR << 8 | VERSION_MINOR
RES_N = 16
CDF_N = 17
PORTS = ["TRK0", "TRK1", "TRK2", "HAD0", "HAD1", "EM0", "EM1", "MU"]

# -----------------------------------------------------------------------------
# Status counters, in counter index order (the ERR bit of a counter has the
# same index)
# -----------------------------------------------------------------------------
COUNTERS = [
    ("DROP_TRK", "Tracks dropped from full lists"),
    ("DROP_HAD", "Hadronic clusters dropped from full lists"),
    ("DROP_EM", "EM clusters dropped from full lists"),
    ("DROP_MU", "Muons dropped from full lists"),
    ("OUT_TRUNC", "Core candidates ranked past the output slots"),
    ("VTX_MISS", "Events without a stored vertex word"),
    ("VTX_LATE", "Vertex words after their window"),
    ("VTX_UNMATCHED", "Vertex words matching no open slot"),
    ("VTX_DUP", "Second vertex words for one event"),
    ("OOS", "Objects outside the sector"),
] + [(f"ALIGN_{p}", f"Alignment errors on port {i}") for i, p in enumerate(PORTS)] \
  + [(f"PROTO_{p}", f"Protocol errors on port {i}") for i, p in enumerate(PORTS)]

COUNT_BASE = 0x200

# -----------------------------------------------------------------------------
# Registers: name, offset, access, reset, description, fields
# A field is (name, lsb, width, reset, description).
# Access: RO read only, RW read/write, ST staging (refused while COMMIT is
# set), W1C write one to clear.
# -----------------------------------------------------------------------------
REGISTERS = [
    ("ID", 0x000, "RO", ID_VALUE, "Block identification", [
        ("ID", 0, 32, ID_VALUE, "ASCII TQPF")]),
    ("LATENCY", 0x004, "RO", LATENCY, "Input header to output header, cycles", [
        ("L", 0, 32, LATENCY, "Latency L")]),
    ("CTRL", 0x008, "RW", 0, "Commit and commands", [
        ("COMMIT", 0, 1, 0, "Staging copy pending, cleared by the snapshot"),
        ("RESYNC", 1, 1, 0, "Write 1 to clear the datapath and re-align, reads 0"),
        ("CLEAR", 2, 1, 0, "Write 1 to clear every counter and ERR bit, reads 0")]),
    ("REF_PORT", 0x00C, "RW", 0, "Alignment reference port", [
        ("PORT", 0, 3, 0, "Port index used at the next alignment")]),
    ("STATE", 0x010, "RO", 0, "Frame state", [
        ("EPOCH", 0, 1, 0, "Epoch of the newest event"),
        ("ALIGNED", 1, 1, 0, "Block aligned")]),
    ("EVENT", 0x014, "RO", 0, "Newest event number", [
        ("EVENT", 0, 32, 0, "Event number, 0 at the aligning event")]),
    ("ORBIT", 0x018, "RO", 0, "Orbit number of the newest event", [
        ("ORBIT", 0, 32, 0, "Orbit starts since the aligning event")]),
    ("ERR", 0x01C, "W1C", 0, "Sticky status bits", [
        (name, index, 1, 0, f"Counter {name} has counted") for index, (name, _) in enumerate(COUNTERS)]),
    ("VERSION", 0x020, "RO", VERSION_VALUE, "Release number", [
        ("MAJOR", 8, 8, VERSION_MAJOR, "Major release"),
        ("MINOR", 0, 8, VERSION_MINOR, "Minor release")]),
    ("PHI_CTR", 0x100, "ST", 0, "Sector phi centre P", [
        ("PHI_CTR", 0, 11, 0, "Signed, pi/720")]),
    ("CONE_LINK", 0x104, "ST", 0x00080C18, "Link cone radii", [
        ("R_HAD", 0, 7, 24, "Hadronic cone"),
        ("R_EM", 8, 7, 12, "EM cone"),
        ("R_MU", 16, 7, 8, "Muon cone")]),
    ("CONE_PUPPI", 0x108, "ST", 0x00004002, "PUPPI cone radii", [
        ("R_PMIN", 0, 7, 2, "Inner radius, at least 1"),
        ("R_PMAX", 8, 7, 64, "Outer radius")]),
    ("Z0_WIN", 0x10C, "ST", 20, "Vertex window", [
        ("Z0_WIN", 0, 10, 20, "Track z0 units")]),
    ("Z0_DEF", 0x110, "ST", 0, "Default vertex z0", [
        ("Z0_DEF", 0, 10, 0, "Signed, track z0 units")]),
    ("EM_THR", 0x114, "ST", 8, "Photon threshold", [
        ("EM_THR", 0, 14, 8, "0.25 GeV")]),
    ("ETA_FWD", 0x118, "ST", 500, "Forward boundary on the eta magnitude", [
        ("ETA_FWD", 0, 11, 500, "pi/720")]),
    ("C_MED", 0x11C, "ST", 0x040, "Central PUPPI median", [
        ("MED", 0, 12, 0x040, "Signed, 6 fractional bits")]),
    ("C_IRMS", 0x120, "ST", 32, "Central PUPPI inverse RMS", [
        ("IRMS", 0, 8, 32, "6 fractional bits")]),
    ("C_PTCUT", 0x124, "ST", 4, "Central PUPPI pT cut", [
        ("PTCUT", 0, 14, 4, "0.25 GeV")]),
    ("F_MED", 0x128, "ST", 0x040, "Forward PUPPI median", [
        ("MED", 0, 12, 0x040, "Signed, 6 fractional bits")]),
    ("F_IRMS", 0x12C, "ST", 32, "Forward PUPPI inverse RMS", [
        ("IRMS", 0, 8, 32, "6 fractional bits")]),
    ("F_PTCUT", 0x130, "ST", 8, "Forward PUPPI pT cut", [
        ("PTCUT", 0, 14, 8, "0.25 GeV")]),
    ("ORBIT_LEN", 0x134, "ST", 594, "Orbit length in events", [
        ("ORBIT_LEN", 0, 10, 594, "At least 4")]),
]

# register arrays: name, base, count, access, width, description, field
# meaning (None for a full-word entry)
ARRAYS = [
    ("RES", 0x140, RES_N, "ST", 12, "Resolution LUT entry i, reset 8 + 10 i", "0.25 GeV"),
    ("CDF", 0x180, CDF_N, "ST", 8, "Chi-square CDF entry i, reset from the CDF table", "w/256"),
    ("COUNT", COUNT_BASE, len(COUNTERS), "W1C", 32, "Status counter i, write 1 to bit 0 to clear",
     None),
]


# =============================================================================
# tq_jetmet register table, in the same layout
# =============================================================================
JM_ID_VALUE = 0x54514A4D
JM_LATENCY = 150
JM_VERSION_MAJOR = 1
JM_VERSION_MINOR = 0
JM_VERSION_VALUE = JM_VERSION_MAJOR << 8 | JM_VERSION_MINOR
JM_STREAMS = ["PF0", "PF1", "PF2"]

JM_COUNTERS = [(f"ALIGN_{s}", f"Events with an alignment error on s_{s.lower()}")
               for s in JM_STREAMS] \
    + [(f"PROTO_{s}", f"Protocol errors on s_{s.lower()}") for s in JM_STREAMS] \
    + [("JET_TRUNC", "Events with JET_TRUNC"),
       ("JET_SAT", "Events with JET_SAT"),
       ("MET_SAT", "Events with MET_SAT")]

JM_COUNT_BASE = 0x200

JM_REGISTERS = [
    ("ID", 0x000, "RO", JM_ID_VALUE, "Block identification", [
        ("ID", 0, 32, JM_ID_VALUE, "ASCII TQJM")]),
    ("LATENCY", 0x004, "RO", JM_LATENCY, "Input header to output header, cycles", [
        ("L", 0, 32, JM_LATENCY, "Latency L_J")]),
    ("CTRL", 0x008, "RW", 0, "Commit and commands", [
        ("COMMIT", 0, 1, 0, "Staging copy pending, cleared by the snapshot"),
        ("RESYNC", 1, 1, 0, "Write 1 to clear the datapath and re-align, reads 0"),
        ("CLEAR", 2, 1, 0, "Write 1 to clear every counter and ERR bit, reads 0")]),
    ("STATE", 0x010, "RO", 0, "Frame state", [
        ("EPOCH", 0, 1, 0, "Epoch of the newest event"),
        ("ALIGNED", 1, 1, 0, "Block aligned")]),
    ("EVENT", 0x014, "RO", 0, "Newest event number", [
        ("EVENT", 0, 32, 0, "Event number, 0 at the aligning event")]),
    ("ORBIT", 0x018, "RO", 0, "Orbit number of the newest event", [
        ("ORBIT", 0, 32, 0, "Orbit starts since the aligning event")]),
    ("ERR", 0x01C, "W1C", 0, "Sticky status bits", [
        (name, index, 1, 0, f"Counter {name} has counted")
        for index, (name, _) in enumerate(JM_COUNTERS)]),
    ("VERSION", 0x020, "RO", JM_VERSION_VALUE, "Release", [
        ("MAJOR", 8, 8, JM_VERSION_MAJOR, str(JM_VERSION_MAJOR)),
        ("MINOR", 0, 8, JM_VERSION_MINOR, str(JM_VERSION_MINOR))]),
    ("SEED_THR", 0x100, "ST", 20, "Seed threshold", [
        ("SEED_THR", 0, 14, 20, "0.25 GeV")]),
    ("CONE_R", 0x104, "ST", 92, "Cone radius", [
        ("R", 0, 8, 92, "pi/720, at most 127")]),
    ("JET_THR", 0x108, "ST", 60, "Jet threshold", [
        ("JET_THR", 0, 16, 60, "0.25 GeV")]),
    ("ETA_MAX", 0x10C, "ST", 550, "Largest contributing eta magnitude", [
        ("ETA_MAX", 0, 12, 550, "pi/720")]),
    ("ORBIT_LEN", 0x110, "ST", 594, "Orbit length in events", [
        ("ORBIT_LEN", 0, 10, 594, "At least 4")]),
]

JM_ARRAYS = [
    ("COUNT", JM_COUNT_BASE, len(JM_COUNTERS), "W1C", 32,
     "Status counter i, write 1 to bit 0 to clear", None),
]


# =============================================================================
# tq_pvfind register table, in the same layout
# =============================================================================
PV_ID_VALUE = 0x54515056
PV_LATENCY = 63
PV_VERSION_MAJOR = 1
PV_VERSION_MINOR = 0
PV_VERSION_VALUE = PV_VERSION_MAJOR << 8 | PV_VERSION_MINOR
PV_LINKS = ["TRK0", "TRK1", "TRK2"]

PV_COUNTERS = [(f"ALIGN_{s}", f"Alignment errors on s_{s.lower()}") for s in PV_LINKS] \
    + [(f"PROTO_{s}", f"Protocol errors on s_{s.lower()}") for s in PV_LINKS] \
    + [("NO_VTX", "Events without a vertex word"),
       ("VTX_SENT", "Vertex words sent"),
       ("TRK_SEL", "Selected tracks")]

PV_COUNT_BASE = 0x200

PV_REGISTERS = [
    ("ID", 0x000, "RO", PV_ID_VALUE, "Block identification", [
        ("ID", 0, 32, PV_ID_VALUE, "ASCII TQPV")]),
    ("LATENCY", 0x004, "RO", PV_LATENCY, "Input header to vertex word, cycles", [
        ("L", 0, 32, PV_LATENCY, "Latency L_V of the build")]),
    ("CTRL", 0x008, "RW", 0, "Commit and commands", [
        ("COMMIT", 0, 1, 0, "Staging copy pending, cleared by the snapshot"),
        ("RESYNC", 1, 1, 0, "Write 1 to clear the datapath and re-align, reads 0"),
        ("CLEAR", 2, 1, 0, "Write 1 to clear every counter and ERR bit, reads 0")]),
    ("REF_PORT", 0x00C, "RW", 0, "Alignment reference link", [
        ("PORT", 0, 2, 0, "Link index used at the next alignment, 0 to 2")]),
    ("STATE", 0x010, "RO", 0, "Frame state", [
        ("EPOCH", 0, 1, 0, "Epoch of the newest event"),
        ("ALIGNED", 1, 1, 0, "Block aligned")]),
    ("EVENT", 0x014, "RO", 0, "Newest event number", [
        ("EVENT", 0, 32, 0, "Event number, 0 at the aligning event")]),
    ("ORBIT", 0x018, "RO", 0, "Orbit number of the newest event", [
        ("ORBIT", 0, 32, 0, "Orbit starts since the aligning event")]),
    ("ERR", 0x01C, "W1C", 0, "Sticky status bits", [
        (name, index, 1, 0, f"Counter {name} has counted")
        for index, (name, _) in enumerate(PV_COUNTERS)]),
    ("VERSION", 0x020, "RO", PV_VERSION_VALUE, "Release", [
        ("MAJOR", 8, 8, PV_VERSION_MAJOR, str(PV_VERSION_MAJOR)),
        ("MINOR", 0, 8, PV_VERSION_MINOR, str(PV_VERSION_MINOR))]),
    ("PT_MIN", 0x100, "ST", 8, "Smallest selected track pT", [
        ("PT_MIN", 0, 14, 8, "0.25 GeV")]),
    ("PT_MAX", 0x104, "ST", 512, "Largest track weight", [
        ("PT_MAX", 0, 14, 512, "0.25 GeV")]),
    ("ETA_MAX", 0x108, "ST", 550, "Largest selected eta magnitude", [
        ("ETA_MAX", 0, 12, 550, "pi/720, unsigned")]),
    ("WINDOW", 0x10C, "ST", 3, "Peak window width in bins", [
        ("W", 0, 3, 3, "Bins, 1 to 4")]),
    ("PEAK_MIN", 0x110, "ST", 1, "Smallest peak sum that gives a word", [
        ("PEAK_MIN", 0, 16, 1, "0.25 GeV")]),
    ("ORBIT_LEN", 0x114, "ST", 594, "Orbit length in events", [
        ("ORBIT_LEN", 0, 10, 594, "At least 4")]),
]

PV_ARRAYS = [
    ("COUNT", PV_COUNT_BASE, len(PV_COUNTERS), "W1C", 32,
     "Status counter i, write 1 to bit 0 to clear", None),
]

# block: header name, title, define prefix and tables
BLOCKS = {
    "tq_pfc": dict(header="tq_pfc_regs.h", title="tarqeq-pfc register map", prefix="TQ_PFC",
                   registers=REGISTERS, arrays=ARRAYS, counters=COUNTERS,
                   count_base=COUNT_BASE),
    "tq_jetmet": dict(header="tq_jetmet_regs.h", title="tq_jetmet register map",
                      prefix="TQ_JETMET", registers=JM_REGISTERS, arrays=JM_ARRAYS,
                      counters=JM_COUNTERS, count_base=JM_COUNT_BASE),
    "tq_pvfind": dict(header="tq_pvfind_regs.h", title="tq_pvfind register map",
                      prefix="TQ_PVFIND", registers=PV_REGISTERS, arrays=PV_ARRAYS,
                      counters=PV_COUNTERS, count_base=PV_COUNT_BASE),
}


# =============================================================================
# C header
# =============================================================================
def c_header(block="tq_pfc"):
    table = BLOCKS[block]
    prefix = table["prefix"]
    title = f"/* {table['header']} : {table['title']}"
    out = ["/* " + "=" * 75 + " */",
           title + " " * (79 - 2 - len(title)) + "*/",
           "/* " + "=" * 75 + " */",
           "/* Generated by scripts/gen_regs.py, do not edit. */",
           f"#ifndef {prefix}_REGS_H",
           f"#define {prefix}_REGS_H",
           ""]

    def define(name, value):
        out.append(f"#define {name:<40} {value}")

    out.append("/* registers */")
    for name, offset, _, reset, _, _ in table["registers"]:
        define(f"{prefix}_{name}", f"0x{offset:03X}u")
    for name, base, count, *_ in table["arrays"]:
        define(f"{prefix}_{name}(i)", f"(0x{base:03X}u + 4u * (unsigned)(i))")
        define(f"{prefix}_{name}_N", f"{count}u")
    out.append("")

    out.append("/* fields */")
    for name, _, _, _, _, fields in table["registers"]:
        if len(fields) == 1 and fields[0][1] == 0 and fields[0][2] == 32:
            continue
        for field, lsb, width, _, _ in fields:
            mask = ((1 << width) - 1) << lsb
            define(f"{prefix}_{name}_{field}_SHIFT", f"{lsb}u")
            define(f"{prefix}_{name}_{field}_MASK", f"0x{mask:08X}u")
    for name, _, _, _, width, _, meaning in table["arrays"]:
        if meaning is not None:
            define(f"{prefix}_{name}_{name}_SHIFT", "0u")
            define(f"{prefix}_{name}_{name}_MASK", f"0x{(1 << width) - 1:08X}u")
    out.append("")

    out.append("/* reset values */")
    for name, _, _, reset, _, _ in table["registers"]:
        define(f"{prefix}_{name}_RESET", f"0x{reset:08X}u")
    out.append("")

    out.append("/* status counter index */")
    for index, (name, _) in enumerate(table["counters"]):
        define(f"{prefix}_CNT_{name}", f"{index}u")
    out += ["", "#endif"]
    return "\n".join(out) + "\n"


# =============================================================================
# reStructuredText tables
# =============================================================================
def rst_table(headers, rows):
    widths = [max(len(h), *(len(r[i]) for r in rows)) for i, h in enumerate(headers)]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(headers, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip())
    lines.append(rule)
    return "\n".join(lines)


def rst(block="tq_pfc"):
    table = BLOCKS[block]
    counters = table["counters"]
    rows = [[f"0x{offset:03X}", name, access, f"0x{reset:08X}", desc]
            for name, offset, access, reset, desc, _ in table["registers"]]
    for name, base, count, access, _, desc, _ in table["arrays"]:
        last = base + 4 * (count - 1)
        rows.append([f"0x{base:03X}-0x{last:03X}", f"{name}[i]", access, "", desc])
    text = [rst_table(["Offset", "Register", "Access", "Reset", "Description"], rows), ""]
    rows = []
    for name, _, _, _, _, fields in table["registers"]:
        if name == "ERR":
            rows.append([name, f"{len(counters) - 1}:0", "ERR[i]", "Counter i has counted"])
            continue
        for field, lsb, width, _, desc in fields:
            bits = f"{lsb + width - 1}:{lsb}" if width > 1 else f"{lsb}"
            rows.append([name, bits, field, desc])
    for name, _, _, _, width, _, meaning in table["arrays"]:
        if meaning is not None:
            rows.append([f"{name}[i]", f"{width - 1}:0", name, meaning])
    text += [rst_table(["Register", "Bits", "Field", "Meaning"], rows), ""]
    rows = [[str(i), f"0x{table['count_base'] + 4 * i:03X}", name, desc]
            for i, (name, desc) in enumerate(counters)]
    text += [rst_table(["Index", "Offset", "Counter", "Counts"], rows)]
    return "\n".join(text) + "\n"


def main():
    args = sys.argv[1:]
    block = "tq_pfc"
    if args[:1] == ["--block"]:
        if len(args) < 2 or args[1] not in BLOCKS:
            sys.exit(f"gen_regs.py: --block takes one of {', '.join(BLOCKS)}")
        block = args[1]
        args = args[2:]
    if args and args[0] == "--rst":
        sys.stdout.write(rst(block))
        return
    out = pathlib.Path(args[0] if args else "sw/" + BLOCKS[block]["header"])
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(c_header(block))


if __name__ == "__main__":
    main()
