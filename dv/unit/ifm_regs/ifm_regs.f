+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_ifm_pkg.sv
${IMF_ROOT}/rtl/imf_ifm_regs.sv
${IMF_ROOT}/dv/unit/ifm_regs/imf_ifm_regs_tb.sv
