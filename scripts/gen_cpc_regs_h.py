#!/usr/bin/env python3
# Cascade calibration engine register header generator

import re
import sys

from gen_regs_h import check_fields, definer, evaluate, field_mask, \
    read_package, reset_words, run, snake

# A fill literal such as '1 takes the width of its declaration
FILL = re.compile(r"localparam\s+logic\s*\[([^:\]]+)-\s*1\s*:\s*0\s*\]\s*"
                  r"(\w+)\s*=\s*'([01])\s*;")

# Fields of each register, from the register map of the cascade calibration
# engine: (register, field, lsb, msb, package width or None). A width may be
# an expression of package constants, and must equal msb - lsb + 1.
FIELDS = [
    ("CpcRegId", "value", 0, 31, "CpcDataW"),
    ("CpcRegCtrl", "start", 0, 0, None),
    ("CpcRegCtrl", "cont", 1, 1, None),
    ("CpcRegCtrl", "tx_applied", 2, 2, None),
    ("CpcRegCtrl", "clear", 8, 8, None),
    ("CpcRegCtrl", "cnt_clear", 9, 9, None),
    ("CpcRegStatus", "state", 0, 1, None),
    ("CpcRegStatus", "armed", 2, 2, None),
    ("CpcRegStatus", "record_valid", 3, 3, None),
    ("CpcRegStatus", "pending", 4, 4, None),
    ("CpcRegStatus", "open", 5, 5, None),
    ("CpcRegStatus", "rejects", 8, 11, "CpcRejectsW"),
    ("CpcRegFlags", "all", 0, 10, "CpcNumFlags"),
    ("CpcRegIrqEn", "all", 0, 10, "CpcNumFlags"),
    ("CpcRegMask", "tx", 0, 15, "CpcTx"),
    ("CpcRegMask", "rx", 16, 31, "CpcRx"),
    ("CpcRegRun", "ref_tx", 0, 3, "CpcTxIdxW"),
    ("CpcRegRun", "ref_rx", 4, 7, "CpcRxIdxW"),
    ("CpcRegRun", "chirps", 8, 12, "CpcChirpsW"),
    ("CpcRegRun", "mu", 16, 18, "CpcMuW"),
    ("CpcRegRun", "tx_sign", 20, 20, None),
    ("CpcRegRun", "win_en", 21, 21, None),
    ("CpcRegMeas", "skip", 0, 11, "CpcSkipW"),
    ("CpcRegMeas", "len", 16, 28, "CpcLenW"),
    ("CpcRegFreq", "value", 0, 31, "CpcNcoW"),
    ("CpcRegWinStep", "value", 0, 31, "CpcNcoW"),
    ("CpcRegClip", "value", 0, 15, "CpcClipW"),
    ("CpcRegMagMin", "value", 0, 31, "CpcMagMinW"),
    ("CpcRegResidMax", "value", 0, 16, "CpcLimitW"),
    ("CpcRegMotionMax", "value", 0, 16, "CpcLimitW"),
    ("CpcRegStep", "max_step", 0, 16, "CpcLimitW"),
    ("CpcRegStep", "max_rejects", 24, 27, "CpcRejectsW"),
    ("CpcRegFault", "tx", 0, 15, "CpcTx"),
    ("CpcRegFault", "rx", 16, 31, "CpcRx"),
    ("CpcRegChipFault", "all", 0, 3, "CpcChips"),
    ("CpcRegAcquired", "tx", 0, 15, "CpcTx"),
    ("CpcRegAcquired", "rx", 16, 31, "CpcRx"),
    ("CpcRegResid", "value", 0, 17, "CpcPhaseW"),
    ("CpcRegMotion", "value", 0, 17, "CpcPhaseW"),
    ("CpcRegMotion", "has", 31, 31, None),
    ("CpcRegCntRuns", "accepted", 0, 15, "CpcCountW"),
    ("CpcRegCntRuns", "rejected", 16, 31, "CpcCountW"),
    ("CpcRegCntFails", "failed", 0, 15, "CpcCountW"),
    ("CpcRegCntFails", "incomplete", 16, 31, "CpcCountW"),
    ("CpcRegCntWindows", "counted", 0, 15, "CpcCountW"),
    ("CpcRegCntWindows", "ignored", 16, 31, "CpcCountW"),
    ("CpcRegCntDrops", "windows", 0, 15, "CpcCountW"),
    ("CpcRegCntDrops", "overrun", 16, 31, "CpcCountW"),
    ("CpcRegCodes", "code0", 0, 7, "CpcCodeW"),
    ("CpcRegCodes", "code1", 8, 15, "CpcCodeW"),
    ("CpcRegCodes", "code2", 16, 23, "CpcCodeW"),
    ("CpcRegCodes", "code3", 24, 31, "CpcCodeW"),
    ("CpcRegRecord", "code0", 0, 7, "CpcCodeW"),
    ("CpcRegRecord", "code1", 8, 15, "CpcCodeW"),
    ("CpcRegRecord", "code2", 16, 23, "CpcCodeW"),
    ("CpcRegRecord", "code3", 24, 31, "CpcCodeW"),
    ("CpcWinFiltTx", "value", 0, 25, "CpcFiltW"),
    ("CpcWinFiltRx", "value", 0, 25, "CpcFiltW"),
    ("CpcWinEstTx", "value", 0, 17, "CpcPhaseW"),
    ("CpcWinEstTx", "has", 31, 31, None),
    ("CpcWinEstRx", "value", 0, 17, "CpcPhaseW"),
    ("CpcWinEstRx", "has", 31, 31, None),
    ("CpcWinRef", "value", 0, 17, "CpcPhaseW"),
    ("CpcWinResult", "phase", 0, 17, "CpcPhaseW"),
    ("CpcWinResult", "clip", 30, 30, None),
    ("CpcWinResult", "valid", 31, 31, None),
    ("CpcWinResult1", "mag", 0, 16, "CpcMagW"),
    ("CpcWinResult1", "exp", 24, 29, "CpcExpW"),
]

# Reset values held by the package, field by field
RESET_FROM_PKG = {
    "CpcRegId": [("value", "CpcIdValue")],
    "CpcRegMask": [("tx", "CpcTxMaskReset"), ("rx", "CpcRxMaskReset")],
    "CpcRegRun": [("chirps", "CpcChirpsReset"), ("mu", "CpcMuReset")],
    "CpcRegMeas": [("skip", "CpcSkipReset"), ("len", "CpcLenReset")],
    "CpcRegWinStep": [("value", "CpcWinStepReset")],
    "CpcRegClip": [("value", "CpcClipReset")],
    "CpcRegMagMin": [("value", "CpcMagMinReset")],
    "CpcRegResidMax": [("value", "CpcResidMaxReset")],
    "CpcRegMotionMax": [("value", "CpcMotionMaxReset")],
    "CpcRegStep": [("max_step", "CpcMaxStepReset"),
                   ("max_rejects", "CpcMaxRejectsReset")],
}

# Single-bit fields that reset to one, which the package does not name
RESET_SET = {
    "CpcRegRun": ["win_en"],
}

# Word windows of the map: (package offset, macro, argument, stride, count)
WINDOWS = [
    ("CpcRegCodes", "CPC_CODES", "w", 4, "CpcCodeWords"),
    ("CpcRegRecord", "CPC_RECORD", "w", 4, "CpcCodeWords"),
    ("CpcWinFiltTx", "CPC_FILT_TX", "t", 4, "CpcTx"),
    ("CpcWinFiltRx", "CPC_FILT_RX", "r", 4, "CpcRx"),
    ("CpcWinEstTx", "CPC_EST_TX", "t", 4, "CpcTx"),
    ("CpcWinEstRx", "CPC_EST_RX", "r", 4, "CpcRx"),
    ("CpcWinRef", "CPC_REF", "c", 4, "CpcChannels"),
    ("CpcWinResult", "CPC_RESULT", "c", 8, "CpcChannels"),
]

# Range limits that a write must keep
LIMITS = [
    ("CPC_RUN_CHIRPS_MIN", "1"),
    ("CPC_RUN_CHIRPS_MAX", "CpcChirpsMax"),
    ("CPC_MEAS_LEN_MIN", "CpcLenMin"),
    ("CPC_MEAS_LEN_MAX", "CpcLenMax"),
]


def register_name(register):
    """Turn CpcRegCntRuns into CNT_RUNS and CpcWinFiltTx into FILT_TX."""
    return snake(register[6:])


def field_prefix(register):
    if register == "CpcWinResult1":
        return "CPC_RESULT_W1"
    if register == "CpcWinResult":
        return "CPC_RESULT_W0"
    return f"CPC_{register_name(register)}"


def read_fills(path, values):
    """Add the constants that the package sets with a fill literal."""
    with open(path) as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    for width, name, bit in FILL.findall(text):
        bits = evaluate(width, values)
        if bits is None:
            raise ValueError(f"width of {name} is not a package constant")
        values[name] = (1 << bits) - 1 if bit == "1" else 0


def build(package_path):
    values, enums = read_package(package_path)
    read_fills(package_path, values)

    # Check the field table against the package
    registers = sorted((v, k) for k, v in values.items()
                       if re.fullmatch(r"CpcReg[A-Z]\w*", k))
    known = {k for _, k in registers} | {w[0] for w in WINDOWS} | {
        "CpcWinResult1"}
    check_fields(FIELDS, values, registers, known)
    flags = enums["imf_cpc_flag_e"]
    if len(flags) != values["CpcNumFlags"] or \
            any(value >= values["CpcNumFlags"] for _, value in flags):
        raise ValueError("imf_cpc_flag_e does not fit CpcNumFlags")
    windowed = {w[0] for w in WINDOWS}

    lines = []
    define = definer(lines)

    lines += [
        "/* Imphal-FMCW cascade calibration engine register map */",
        "/* Generated by scripts/gen_cpc_regs_h.py from rtl/imf_cpc_pkg.sv",
        "   and the field list of that script. Do not edit: run make regs-h.",
        "*/",
        "",
        "#ifndef IMF_CPC_REGS_H",
        "#define IMF_CPC_REGS_H",
        "",
        "/* Register offsets */",
    ]
    for offset, register in registers:
        if register not in windowed:
            define(f"CPC_{register_name(register)}", f"0x{offset:03X}u")

    # Word windows
    lines += ["", "/* Codes, tracking state, reference table and results */"]
    for register, macro, argument, stride, count in WINDOWS:
        define(f"{macro}({argument})",
               f"(0x{values[register]:03X}u + {stride}u * "
               f"(unsigned)({argument}))")
        define(f"{macro}_WORDS", f"{values[count]}u")
    define("CPC_RESULT_W1(c)", "(CPC_RESULT(c) + 4u)")
    define("CPC_CHANNEL(t, r)",
           f"({values['CpcRx']}u * (unsigned)(t) + (unsigned)(r))")
    define("CPC_NUM_TX", f"{values['CpcTx']}u")
    define("CPC_NUM_RX", f"{values['CpcRx']}u")
    define("CPC_NUM_CHIPS", f"{values['CpcChips']}u")
    define("CPC_PHASE_BITS", f"{values['CpcPhaseW']}u")
    define("CPC_FILT_FRAC_BITS", f"{values['CpcFiltFracW']}u")

    # Fields
    lines += ["", "/* Fields: shift and mask in place */"]
    for register, name, lsb, msb, _ in FIELDS:
        prefix = f"{field_prefix(register)}_{name.upper()}"
        define(f"{prefix}_SHIFT", f"{lsb}u")
        define(f"{prefix}_MASK", f"0x{field_mask(lsb, msb):08X}u")

    # Ranges that a write must keep
    lines += ["", "/* Field limits, a write outside them fails */"]
    for name, expression in LIMITS:
        value = values[expression] if expression in values \
            else int(expression)
        define(name, f"{value}u")

    # Run states and flags
    lines += ["", "/* STATUS.state values */"]
    for name, value in enums["imf_cpc_state_e"]:
        define(f"CPC_STATE_{snake(name[3:])}", f"{value}u")
    lines += ["", "/* Sticky flags, bit positions in FLAGS and IRQ_EN */"]
    for name, value in flags:
        define(f"CPC_FLAG_{snake(name[7:])}", f"{value}u")

    # Reset values
    lines += ["", "/* Reset values of registers that do not reset to zero */"]
    resets = reset_words(FIELDS, values, RESET_FROM_PKG, RESET_SET)
    for register in sorted(resets, key=lambda r: values[r]):
        if resets[register]:
            define(f"CPC_{register_name(register)}_RESET",
                   f"0x{resets[register]:08X}u")

    lines += ["", "#endif", ""]
    return "\n".join(lines)


def main():
    return run(build, "CPC_RESULT_W1(255) + CPC_REF(CPC_CHANNEL(15, 15)) "
               "+ CPC_RUN_CHIRPS_MASK + CPC_FLAG_APPLIED",
               "Write the C register header of the cascade calibration "
               "engine")


if __name__ == "__main__":
    sys.exit(main())
