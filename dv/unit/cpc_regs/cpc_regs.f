+incdir+${IMF_ROOT}/rtl
${IMF_ROOT}/rtl/imf_cpc_pkg.sv
${IMF_ROOT}/rtl/imf_cpc_regs.sv
${IMF_ROOT}/dv/unit/cpc_regs/imf_cpc_regs_tb.sv
