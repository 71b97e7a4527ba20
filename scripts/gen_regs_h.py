#!/usr/bin/env python3
# Register header generator

import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile

# Fields of each register, from the register map of the interface
# specification: (register, field, lsb, msb, package width or None).
# Every package width named here must equal msb - lsb + 1.
FIELDS = [
    ("RegId", "value", 0, 31, None),
    ("RegCtrl", "arm", 0, 0, None),
    ("RegCtrl", "sync_src", 1, 1, None),
    ("RegCtrl", "commit", 2, 2, None),
    ("RegCtrl", "trigger", 3, 3, None),
    ("RegStatus", "armed", 0, 0, None),
    ("RegStatus", "waiting", 1, 1, None),
    ("RegStatus", "lead_busy", 2, 2, None),
    ("RegStatus", "out_busy", 3, 3, None),
    ("RegStatus", "commit_pending", 4, 4, None),
    ("RegStatus", "config_valid", 5, 5, None),
    ("RegStatus", "cal_busy", 6, 6, None),
    ("RegFlags", "all", 0, 7, "NumFlags"),
    ("RegIrqEn", "all", 0, 7, "NumFlags"),
    ("RegFrameRange", "first", 0, 7, "ChirpIdxW"),
    ("RegFrameRange", "last", 8, 15, "ChirpIdxW"),
    ("RegFrameLoops", "loops", 0, 15, "LoopW"),
    ("RegFrameCount", "count", 0, 15, "LoopW"),
    ("RegFrameCtr", "value", 0, 31, "CountW"),
    ("RegChirpCtr", "value", 0, 31, "CountW"),
    ("RegPark", "fcw", 0, 30, "StartW"),
    ("RegMashCtrl", "dither_en", 0, 0, None),
    ("RegMashSeed", "seed", 0, 22, "LfsrW"),
    ("RegModLimits", "min", 0, 7, "ModW"),
    ("RegModLimits", "max", 8, 15, "ModW"),
    ("RegCalCtrl", "en", 0, 0, None),
    ("RegCalCtrl", "freeze", 1, 1, None),
    ("RegCalCtrl", "profile", 4, 6, "ProfileW"),
    ("RegCalCtrl", "mu", 8, 11, "CalMuW"),
    ("RegCalCtrl", "chirps", 16, 23, "CalChirpW"),
    ("RegCalAdvance", "advance", 0, 5, "AdvanceW"),
    ("RegCalScale", "scale", 0, 15, "CalScaleW"),
    ("RegCalBeatNom", "beat_nom", 0, 31, "BeatNomW"),
    ("RegCalConvThr", "thr", 0, 17, "CalRmsW"),
    ("RegCalMinSamples", "count", 0, 15, "LenW"),
    ("RegCalStatus", "busy", 0, 0, None),
    ("RegCalStatus", "prev_valid", 1, 1, None),
    ("RegCalStatus", "stopped", 2, 2, None),
    ("RegCalStatus", "result", 4, 5, None),
    ("RegCalRms", "rms", 0, 17, "CalRmsW"),
    ("RegCalMean", "mean", 0, 31, "CalMeanW"),
    ("RegCalPasses", "passes", 0, 15, None),
    ("RegMonCfg", "min_mag", 0, 15, "MinMagW"),
    ("RegMonCfg", "max_gap", 16, 23, "MaxGapW"),
    ("RegMonLatency", "cycles", 0, 7, "MonLatW"),
    ("RegMonLatency", "fraction", 8, 11, "MonLatFracW"),
    ("RegPdSwap", "mask", 0, 7, "NumProfiles"),
    ("RegPdStatus", "sel", 0, 7, "NumProfiles"),
    ("RegPdStatus", "pend", 8, 15, "NumProfiles"),
    ("ProfStart", "fcw", 0, 30, "StartW"),
    ("ProfSlope", "slope", 0, 31, "SlopeW"),
    ("ProfTiming", "idle", 0, 15, "LenW"),
    ("ProfTiming", "ramp", 16, 31, "LenW"),
    ("ProfReturn", "len", 0, 15, "LenW"),
    ("ProfRetStep", "step", 0, 31, "RetStepW"),
    ("ProfAdc", "start", 0, 15, "LenW"),
    ("ProfAdc", "len", 16, 31, "LenW"),
    ("ProfTx", "mask", 0, 15, "NumTx"),
    ("ProfTx", "pd_en", 16, 16, None),
    ("ProfPdStep", "step", 0, 31, "PdStepW"),
    ("Chirp0", "offset", 0, 15, "OffsetW"),
    ("Chirp0", "jitter", 16, 23, "JitterW"),
    ("Chirp0", "pcode", 24, 31, "PcodeIdxW"),
    ("Chirp1", "profile", 0, 2, "ProfileW"),
    ("Chirp1", "tx_sel", 4, 7, "TxIdxW"),
    ("Chirp1", "tx_sel_en", 8, 8, None),
    ("Pdtab", "entry", 0, 17, "PdW"),
]

# Reset values that the package does not hold, from the register map
RESET_FIXED = {
    "RegFrameLoops": 1,
    "RegFrameCount": 1,
    "RegCalMinSamples": 64,
}
RESET_FIELDS = {
    "RegCalCtrl": {"mu": 4, "chirps": 8},
    "RegMonCfg": {"min_mag": 512, "max_gap": 8},
}

# Registers of the package with a reset value held there
RESET_FROM_PKG = {
    "RegId": [("value", "IdValue")],
    "RegPark": [("fcw", "ParkReset")],
    "RegMashSeed": [("seed", "SeedReset")],
    "RegModLimits": [("min", "ModMinReset"), ("max", "ModMaxReset")],
}

LITERAL = re.compile(r"^(\d*)'([sS]?)([hHdDbBoO])([0-9a-fA-F_xXzZ]+)$")
LOCALPARAM = re.compile(
    r"localparam\s+(?:int\s+unsigned|int|logic\s*(?:\[[^\]]*\])?)\s+"
    r"(\w+)\s*=\s*([^;]+);")
ENUM = re.compile(r"typedef\s+enum\s+logic\s*\[[^\]]*\]\s*\{([^}]*)\}\s*"
                  r"(\w+)\s*;", re.S)


def snake(name):
    """Turn RegFrameRange into FRAME_RANGE."""
    return re.sub(r"(?<=[a-z0-9])(?=[A-Z])", "_", name).upper()


def evaluate(text, values):
    """Evaluate a constant expression of the package, or return None."""
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        total = 0
        for part in text[1:-1].split(","):
            match = LITERAL.match(part.strip())
            if not match or not match.group(1):
                return None
            width = int(match.group(1))
            total = (total << width) | evaluate(part, values)
        return total
    match = LITERAL.match(text)
    if match:
        base = {"h": 16, "d": 10, "b": 2, "o": 8}[match.group(3).lower()]
        return int(match.group(4).replace("_", ""), base)
    expression = re.sub(r"\$clog2\(", "clog2(", text)
    if not re.fullmatch(r"[\w\s\+\-\*/\(\)]+", expression):
        return None
    # Divide as the package's unsigned integers do
    expression = expression.replace("/", "//")

    def clog2(value):
        return max(0, (value - 1).bit_length())

    try:
        return eval(expression, {"__builtins__": {}, "clog2": clog2},
                    dict(values))
    except Exception:
        return None


def read_package(path):
    """Return constants and enums of the package."""
    with open(path) as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    values = {}
    for name, expression in LOCALPARAM.findall(text):
        value = evaluate(expression, values)
        if value is not None:
            values[name] = value
    enums = {}
    for body, type_name in ENUM.findall(text):
        members = []
        for item in body.split(","):
            name, _, value = item.partition("=")
            members.append((name.strip(), evaluate(value, values)))
        enums[type_name] = members
    return values, enums


def field_mask(lsb, msb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def check_fields(fields, values, registers, known):
    """Check a field table against the package: every register known, every
    register of the package listed, widths equal to the package's, and no
    two fields of a register overlapping. The width of a field may be a
    package constant or an expression of them."""
    errors = []
    for register, name, lsb, msb, width_name in fields:
        if register not in known:
            errors.append(f"{register} is not in the package")
        if width_name is not None:
            width = evaluate(width_name, values)
            if width != msb - lsb + 1:
                errors.append(f"{register}.{name} is {msb - lsb + 1} bits, "
                              f"package {width_name} = {width}")
    for _, register in registers:
        if not any(f[0] == register for f in fields):
            errors.append(f"{register} has no field list")
    by_register = {}
    for register, name, lsb, msb, _ in fields:
        taken = by_register.setdefault(register, 0)
        if taken & field_mask(lsb, msb):
            errors.append(f"{register}.{name} overlaps another field")
        by_register[register] = taken | field_mask(lsb, msb)
    if errors:
        raise ValueError("\n".join(errors))


def reset_words(fields, values, from_pkg, set_bits=None):
    """Compose the reset value of each register from package constants,
    field by field, and from single-bit fields that reset to one. A constant
    that does not fit its field is an error."""
    def field(register, name):
        return next((f[2], f[3]) for f in fields
                    if f[0] == register and f[1] == name)

    resets = {}
    for register, parts in from_pkg.items():
        value = 0
        for name, constant in parts:
            lsb, msb = field(register, name)
            if values[constant] >> (msb - lsb + 1):
                raise ValueError(f"{constant} does not fit "
                                 f"{register}.{name}")
            value |= values[constant] << lsb
        resets[register] = value
    for register, names in (set_bits or {}).items():
        for name in names:
            resets[register] = resets.get(register, 0) | \
                (1 << field(register, name)[0])
    return resets


def definer(lines):
    """Return a function that appends one aligned #define to lines."""
    def define(name, value, comment=""):
        text = f"#define {name:<34s} {value}"
        lines.append(f"{text}  /* {comment} */" if comment else text)
    return define


def build(package_path):
    values, enums = read_package(package_path)

    # Check the field table against the package
    registers = sorted((v, k) for k, v in values.items()
                       if re.fullmatch(r"Reg[A-Z]\w*", k))
    known = {k for _, k in registers} | {
        k for k in values if re.fullmatch(r"Prof[A-Z]\w*", k)} | {
        "Chirp0", "Chirp1", "Pdtab"}
    check_fields(FIELDS, values, registers, known)

    lines = []
    define = definer(lines)

    lines += [
        "/* Imphal-FMCW register map */",
        "/* Generated by scripts/gen_regs_h.py from rtl/imf_pkg.sv and the",
        "   field list of that script. Do not edit: run make regs-h. */",
        "",
        "#ifndef IMF_REGS_H",
        "#define IMF_REGS_H",
        "",
        "/* Register offsets */",
    ]
    for offset, register in registers:
        define(f"IMF_{snake(register[3:])}", f"0x{offset:04X}u")

    # Windows and strides
    lines += ["", "/* Profile, chirp, phase-code and table windows */"]
    define("IMF_PROFILE(p)",
           f"(0x{values['WinProfShadow']:04X}u + "
           f"{values['ProfStride']}u * (unsigned)(p))")
    define("IMF_ACTIVE(p)",
           f"(0x{values['WinProfActive']:04X}u + "
           f"{values['ProfStride']}u * (unsigned)(p))")
    define("IMF_CHIRP(j, w)",
           f"(0x{values['WinChirp']:04X}u + {values['ChirpStride']}u * "
           f"(unsigned)(j) + 4u * (unsigned)(w))")
    define("IMF_PCODE(j, w)",
           f"(0x{values['WinPcode']:04X}u + {values['PcodeStride']}u * "
           f"(unsigned)(j) + 4u * (unsigned)(w))")
    depth = values["PdRamDepth"]
    entries = values["PdEntries"]
    define("IMF_PDTAB(b, p, i)",
           f"(0x{values['WinPd']:04X}u + 4u * ({depth}u * (unsigned)(b) + "
           f"{entries}u * (unsigned)(p) + (unsigned)(i)))")
    define("IMF_NUM_PROFILES", f"{values['NumProfiles']}u")
    define("IMF_NUM_CHIRPS", f"{values['NumChirps']}u")
    define("IMF_NUM_PCODES", f"{values['NumPcodes']}u")
    define("IMF_NUM_TX", f"{values['NumTx']}u")
    define("IMF_PD_ENTRIES", f"{entries}u")
    define("IMF_PCODE_PHASE_BITS", f"{values['PhaseW']}u")

    lines += ["", "/* Profile word offsets */"]
    for offset, name in sorted((v, k) for k, v in values.items()
                               if re.fullmatch(r"Prof[A-Z]\w*", k)
                               and k != "ProfStride" and k != "ProfileW"):
        define(f"IMF_PROF_{snake(name[4:])}", f"0x{offset:02X}u")

    # Fields
    lines += ["", "/* Fields: shift and mask in place */"]
    for register, name, lsb, msb, _ in FIELDS:
        if register.startswith("Reg"):
            prefix = f"IMF_{snake(register[3:])}_{name.upper()}"
        elif register.startswith("Prof"):
            prefix = f"IMF_PROF_{snake(register[4:])}_{name.upper()}"
        elif register.startswith("Chirp"):
            prefix = f"IMF_CHIRP_W{register[-1]}_{name.upper()}"
        else:
            prefix = f"IMF_PDTAB_{name.upper()}"
        define(f"{prefix}_SHIFT", f"{lsb}u")
        define(f"{prefix}_MASK", f"0x{field_mask(lsb, msb):08X}u")

    # Flags
    lines += ["", "/* Sticky flags, bit positions in FLAGS and IRQ_EN */"]
    for name, value in enums["imf_flag_e"]:
        define(f"IMF_FLAG_{snake(name[4:])}", f"{value}u")

    # Calibration results
    lines += ["", "/* CAL_STATUS result values */"]
    for name, value in enums["imf_cal_result_e"]:
        define(f"IMF_CAL_RESULT_{snake(name[6:])}", f"{value}u")

    # Reset values
    lines += ["", "/* Reset values of registers that do not reset to zero */"]
    resets = {}
    for register, parts in RESET_FROM_PKG.items():
        for name, constant in parts:
            lsb = next(f[2] for f in FIELDS if f[0] == register
                       and f[1] == name)
            resets[register] = resets.get(register, 0) | \
                (values[constant] << lsb)
    for register, value in RESET_FIXED.items():
        resets[register] = value
    for register, parts in RESET_FIELDS.items():
        for name, value in parts.items():
            lsb = next(f[2] for f in FIELDS if f[0] == register
                       and f[1] == name)
            resets[register] = resets.get(register, 0) | (value << lsb)
    for register in sorted(resets, key=lambda r: values[r]):
        define(f"IMF_{snake(register[3:])}_RESET",
               f"0x{resets[register]:08X}u")

    lines += ["", "#endif", ""]
    return "\n".join(lines)


def compile_check(text, probe):
    """Compile the header alone with the C compiler, with probe as one
    expression that uses its macros."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    if not compiler:
        print("no C compiler to check the header")
        return False
    with tempfile.TemporaryDirectory() as folder:
        source = os.path.join(folder, "check.c")
        with open(source, "w") as handle:
            handle.write(f"{text}\nunsigned imf_check = {probe};\n")
        result = subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra",
                                 "-Werror", "-fsyntax-only", source])
    return result.returncode == 0


def run(build_header, probe, description):
    """Build a header from the package, then write it or compare it."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--pkg", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--check", action="store_true",
                        help="compare with the header instead of writing it")
    args = parser.parse_args()

    print(f"regs: reading {args.pkg}")
    try:
        text = build_header(args.pkg)
    except (ValueError, KeyError) as error:
        print(f"regs: package and field list disagree:\n{error}")
        return 1
    if not compile_check(text, probe):
        print("regs: the header does not compile")
        return 1

    if args.check:
        if not os.path.isfile(args.out):
            print(f"regs: {args.out} is missing")
            return 1
        with open(args.out) as handle:
            if handle.read() != text:
                print(f"regs: {args.out} is out of date, run make regs-h")
                return 1
        print(f"regs: {args.out} matches the package")
        return 0
    with open(args.out, "w") as handle:
        handle.write(text)
    print(f"regs: wrote {args.out}")
    return 0


def main():
    return run(build, "IMF_PDTAB(1, 7, 255) + IMF_CTRL_ARM_MASK",
               "Write the C register header")


if __name__ == "__main__":
    sys.exit(main())
